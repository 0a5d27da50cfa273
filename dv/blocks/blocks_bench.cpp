// Block table testbench core
#include "blocks_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>

#include "Vtb_blocks_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace thb {

namespace {

constexpr unsigned kMaxPrinted = 25;
constexpr unsigned kQuietCycles = 8;

template <typename T>
void put_bits(T& target, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const T mask = static_cast<T>(T{1} << (lsb + bit));
    if ((value >> bit) & 1) {
      target |= mask;
    } else {
      target &= static_cast<T>(~mask);
    }
  }
}

template <std::size_t N>
void put_bits(VlWide<N>& target, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      target[index / 32] |= mask;
    } else {
      target[index / 32] &= ~mask;
    }
  }
}

}  // namespace

const char* state_name(int state) {
  static const char* const names[] = {"free", "open", "closed", "listed", "victim", "bad", "image", "aside"};
  return (state >= 0 && state < 8) ? names[state] : "unknown";
}

const char* op_name(unsigned op) {
  static const char* const names[] = {"programmed", "committed", "invalidate", "close",  "bad",
                                      "erased",     "format",    "format-bad", "recover", "aside"};
  return op < 10 ? names[op] : "bad-op";
}

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------

int TableModel::list_of(uint32_t curpgs, uint32_t maxpgs) {
  if (curpgs == 0) return 0;
  if (curpgs >= maxpgs) return kLists - 1;
  const uint64_t scaled = uint64_t{kLists} * curpgs;
  const uint64_t index = (scaled + maxpgs - 1) / maxpgs;
  return static_cast<int>(std::max<uint64_t>(index, 1) - 1);
}

void TableModel::unlist(uint32_t pbn) {
  Pb& pb = pbs[pbn];
  if (pb.list >= 0) lists[pb.list].erase(pbn);
  pb.list = -1;
}

void TableModel::relist(uint32_t pbn) {
  Pb& pb = pbs[pbn];
  unlist(pbn);
  pb.list = list_of(pb.curpgs, pb.maxpgs);
  lists[pb.list].insert(pbn);
}

void TableModel::apply(const Op& op) {
  Pb& pb = pbs[op.pbn];
  const uint32_t count = op.count & kCountMask;
  switch (op.op) {
    case kProgrammed:
    case kCommitted:
    case kInvalidate:
      // A bad PB counts the LUs it still holds, but never rejoins a list
      if (pb.state != kOpen && pb.state != kClosed && pb.state != kListed && pb.state != kVictim &&
          pb.state != kBadPb)
        return;
      if (op.op == kProgrammed) {
        pb.maxpgs = (pb.maxpgs + count) & kCountMask;
        pb.curpgs = (pb.curpgs + count) & kCountMask;
        pb.pending = (pb.pending + count) & kCountMask;
      } else if (op.op == kCommitted) {
        pb.pending = (pb.pending - count) & kCountMask;
      } else {
        pb.curpgs = (pb.curpgs - count) & kCountMask;
      }
      if (pb.state == kClosed && pb.pending == 0) {
        pb.state = kListed;
        relist(op.pbn);
      } else if (pb.state == kListed) {
        relist(op.pbn);
      }
      return;
    case kClose:
      // A victim parked by GC joins list 1,023, where no victim request looks
      if (pb.state == kVictim) {
        unlist(op.pbn);
        pb.state = kListed;
        pb.list = kLists - 1;
        lists[pb.list].insert(op.pbn);
        return;
      }
      if (pb.state != kOpen) return;
      if (pb.pending == 0) {
        pb.state = kListed;
        relist(op.pbn);
      } else {
        pb.state = kClosed;
      }
      return;
    case kBad:
      if (pb.state == kFree) {
        pool.erase(op.pbn);
        lazy.insert(op.pbn);
      } else if (pb.state == kListed) {
        unlist(op.pbn);
      } else if (pb.state != kOpen && pb.state != kClosed && pb.state != kVictim && pb.state != kImage &&
                 pb.state != kAsidePb) {
        return;
      }
      pb.state = kBadPb;
      return;
    case kAside:
      // An emptied victim waits off every list for a checkpoint
      if (pb.state == kVictim) pb.state = kAsidePb;
      return;
    case kErased:
      if (pb.state != kOpen && pb.state != kClosed && pb.state != kListed && pb.state != kVictim &&
          pb.state != kImage && pb.state != kAsidePb)
        return;
      unlist(op.pbn);
      pb.state = kFree;
      pb.maxpgs = pb.curpgs = pb.pending = 0;
      pool.insert(op.pbn);
      ++pushes;
      return;
    case kFormat:
    case kFormatBad:
      if (op.pbn == 0) {
        pool.clear();
        lazy.clear();
        for (auto& list : lists) list.clear();
        for (auto& other : pbs) other = Pb{};
        serial_count.fill(0);
      }
      pb = Pb{};
      pb.state = (op.op == kFormat) ? kFree : kBadPb;
      if (op.op == kFormat) pool.insert(op.pbn);
      ++pushes;
      return;
    case kRecover: {
      // The counter moves past the serial whatever the PB's state
      const unsigned stream = static_cast<unsigned>(op.serial >> 62);
      const uint64_t next = ((op.serial & kSerialCountMask) + 1) & kSerialCountMask;
      if (stream < kStreams && next > serial_count[stream]) serial_count[stream] = next;
      // A PB already open with this serial keeps its counts
      if (pb.state == kOpen && pb.serial == op.serial) return;
      if (pb.state == kFree) {
        pool.erase(op.pbn);
      } else if (pb.state == kListed) {
        unlist(op.pbn);
      } else if (pb.state != kOpen && pb.state != kClosed && pb.state != kVictim && pb.state != kImage) {
        return;
      }
      pb.state = kOpen;
      pb.maxpgs = pb.curpgs = pb.pending = 0;
      pb.serial = op.serial;
      return;
    }
    default:
      return;
  }
}

void TableModel::grant(uint32_t pbn, unsigned stream) {
  Pb& pb = pbs[pbn];
  pool.erase(pbn);
  if (stream == kCkptWriter) {
    // An image PB keeps its serial and moves no counter
    const uint64_t serial = pb.serial;
    pb = Pb{};
    pb.state = kImage;
    pb.serial = serial;
    return;
  }
  pb = Pb{};
  pb.state = kOpen;
  pb.serial = make_serial(stream, serial_count[stream]);
  serial_count[stream] = (serial_count[stream] + 1) & kSerialCountMask;
}

void TableModel::rebuild(const std::vector<std::array<uint32_t, 8>>& entries,
                         const std::array<uint64_t, kStreams>& serial_next) {
  pool.clear();
  lazy.clear();
  for (auto& list : lists) list.clear();
  for (unsigned stream = 0; stream < kStreams; ++stream) serial_count[stream] = serial_next[stream] & kSerialCountMask;
  for (uint32_t pbn = 0; pbn < pbs.size(); ++pbn) {
    const auto& entry = entries[pbn];
    Pb& pb = pbs[pbn];
    pb = Pb{};
    pb.curpgs = entry[0] & kCountMask;
    pb.maxpgs = (entry[0] >> 16) & kCountMask;
    pb.pending = entry[1] & kCountMask;
    pb.state = static_cast<int>((entry[1] >> 16) & 7);
    pb.serial = (uint64_t{entry[5]} << 32) | entry[2];
    const int bucket = static_cast<int>((entry[1] >> 20) & 0x3ff);
    if (pb.state == kFree || (pb.state == kOpen && pb.maxpgs == 0)) {
      pb.state = kFree;
      pb.curpgs = pb.maxpgs = pb.pending = 0;
      pool.insert(pbn);
      ++pushes;
    } else if (pb.state == kListed) {
      pb.list = bucket;
      lists[bucket].insert(pbn);
    } else if (pb.state == kVictim) {
      // Its counts went on following its LUs after it left its list
      pb.state = kListed;
      pb.list = list_of(pb.curpgs, pb.maxpgs);
      lists[pb.list].insert(pbn);
    } else if (pb.state == kAsidePb) {
      // Emptied before the image was taken: collected again from list 0
      pb.state = kListed;
      pb.list = 0;
      lists[0].insert(pbn);
    } else if (pb.state != kOpen && pb.state != kClosed && pb.state != kImage) {
      pb.state = kBadPb;
    }
  }
}

void TableModel::make_victim(uint32_t pbn) {
  unlist(pbn);
  pbs[pbn].state = kVictim;
}

int TableModel::lowest_list() const {
  for (unsigned list = 0; list + 1 < kLists; ++list) {
    if (!lists[list].empty()) return static_cast<int>(list);
  }
  return -1;
}

// ---------------------------------------------------------------------------
// Harness
// ---------------------------------------------------------------------------

BlocksBench::BlocksBench(const std::string& name, const Options& options, int argc, char** argv)
    : name_(name),
      options_(options),
      context_(new VerilatedContext),
      dram_(options.dram),
      model_(options.pb_count),
      random_state_(options.seed * 0x2545f4914f6cdd1dull + 7) {
  context_->commandArgs(argc, argv);
  trace_ = std::getenv("THB_TRACE") != nullptr;
  context_->fatalOnError(false);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed));
  top_.reset(new Vtb_blocks_top(context_.get()));
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  context_->timeInc(1);
  reset(8);
}

BlocksBench::~BlocksBench() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

uint64_t BlocksBench::random() {
  random_state_ ^= random_state_ << 13;
  random_state_ ^= random_state_ >> 7;
  random_state_ ^= random_state_ << 17;
  return random_state_;
}

bool BlocksBench::chance(double probability) {
  return static_cast<double>(random() % 1000000) < probability * 1000000.0;
}

void BlocksBench::fail(const std::string& text) {
  if (failures_ < static_cast<int>(kMaxPrinted)) {
    std::printf("%s: cycle %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(cycle_), text.c_str());
  }
  ++failures_;
}

int BlocksBench::finish() {
  for (const std::string& error : dram_.errors()) fail("DRAM: " + error);
  if (failures_ == 0) {
    std::printf("PASS %s\n", name_.c_str());
    return 0;
  }
  std::printf("FAIL %s (%d failures)\n", name_.c_str(), failures_);
  return 1;
}

void BlocksBench::push(unsigned source, const Op& op) {
  queues_[source].push_back(op);
  if (op.pbn < model_.pbs.size()) model_.apply(op);
}

bool BlocksBench::sources_idle() const {
  for (const auto& queue : queues_) {
    if (!queue.empty()) return false;
  }
  return true;
}

void BlocksBench::drop_queues() {
  for (auto& queue : queues_) queue.clear();
  presenting_.fill(false);
  want_grant_.fill(false);
  want_victim_ = false;
  harness_valid_ = false;
}

void BlocksBench::drive_inputs() {
  Vtb_blocks_top& top = *top_;
  top.rst_ni = in_reset_ ? 0 : 1;
  top.cfg_block_base_i = options_.block_base;
  top.cfg_pb_count_i = options_.pb_count;
  top.cfg_gc_threshold_i = options_.gc_threshold;
  top.cfg_reserve_i = options_.reserve;
  top.cfg_ckpt_pbs_i = ckpt_pbs;

  top.op_valid_i = 0;
  for (unsigned source = 0; source < kSources; ++source) {
    if (!presenting_[source] && !queues_[source].empty() && !in_reset_) {
      presenting_[source] = chance(options_.valid_rate);
    }
    if (presenting_[source]) {
      const Op& op = queues_[source].front();
      top.op_valid_i |= 1u << source;
      put_bits(top.op_op_i, 4 * source, 4, op.op);
      put_bits(top.op_pbn_i, 30 * source, 30, op.pbn);
      put_bits(top.op_count_i, 14 * source, 14, op.count);
      top.op_serial_i[source] = op.serial;
    }
  }

  top.pb_req_valid_i = 0;
  for (unsigned stream = 0; stream < kStreams; ++stream) {
    if (want_grant_[stream] && !in_reset_) top.pb_req_valid_i |= 1u << stream;
  }
  top.ckpt_req_valid_i = want_grant_[kCkptWriter] && !in_reset_;
  top.ckpt_need_i = ckpt_need;
  top.ckpt_release_i = ckpt_release;
  top.pb_req_repl_i = 0;
  for (unsigned stream = 0; stream < kStreams; ++stream) {
    if (repl[stream]) top.pb_req_repl_i |= 1u << stream;
  }
  top.gc_held_i = gc_held;
  top.gc_units_i = gc_units;
  top.gc_busy_i = gc_busy;
  top.gc_aside_i = gc_aside;
  top.host_low_i = host_low;
  top.victim_req_valid_i = want_victim_ && !in_reset_;
  top.pgs_req_valid_i = want_pgs_ && !in_reset_;
  top.pgs_req_pbn_i = pgs_pbn_;
  top.rebuild_i = rebuild_pulse_ && !in_reset_;
  for (unsigned stream = 0; stream < kStreams; ++stream) top.serial_next_i[stream] = rebuild_serials_[stream];
  top.harness_valid_i = harness_valid_ && !in_reset_;
  top.harness_op_i = harness_op_;
  top.harness_line_i = 0;
  axi_drive(top, slave_);
}

void BlocksBench::take_grant(unsigned stream) {
  Vtb_blocks_top& top = *top_;
  const uint32_t pbn = top.pb_gnt_pbn_o;
  const uint64_t serial = top.pb_gnt_serial_o;
  ++grants;
  if (trace_) {
    std::printf("%llu grant stream %u PB %u serial %llu\n", (unsigned long long)cycle_, stream, pbn,
                (unsigned long long)serial);
  }
  if (pbn >= model_.pbs.size()) {
    fail("grant of PB " + std::to_string(pbn) + " beyond PB_COUNT");
  } else if (stream == kCkptWriter) {
    // From any free PB, whatever the reserve
    check(model_.pool.count(pbn) == 1, "image grant of PB " + std::to_string(pbn) + " which is " +
                                           state_name(model_.pbs[pbn].state) + ", not in the free pool");
    model_.grant(pbn, stream);
  } else if (grant_may_precede_bad && model_.lazy.count(pbn)) {
    const uint64_t expected = make_serial(stream, model_.serial_count[stream]);
    check(serial == expected, "grant serial " + std::to_string(serial) + ", expected " + std::to_string(expected));
    model_.lazy.erase(pbn);
    model_.pool.insert(pbn);
    model_.grant(pbn, stream);
    model_.apply(Op{kBad, pbn, 0});
  } else {
    check(model_.pool.count(pbn) == 1, "grant of PB " + std::to_string(pbn) + " which is " +
                                           state_name(model_.pbs[pbn].state) + ", not in the free pool");
    const uint64_t expected = make_serial(stream, model_.serial_count[stream]);
    check(serial == expected, "grant serial " + std::to_string(serial) + ", expected " + std::to_string(expected));
    // The streams see the pool less the PBs kept for the image
    const uint64_t avail = model_.avail(kept());
    const bool normal_ok = avail + gc_held > options_.reserve && avail >= 2;
    const bool full_ok = stream == kHost && full_seen_ != 0 && !full_grant_used_;
    const bool lend = lendable(model_.pool.size());
    const bool gc_ok = stream == kGcStream && (avail >= 1 || (lend && gc_held == 0));
    const bool full_lend = full_ok && lend && !gc_busy;
    const bool reserve_ok =
        gc_ok || (repl[stream] && avail >= 1) || normal_ok || (full_ok && avail >= 1) || full_lend;
    check(reserve_ok, "stream " + std::to_string(stream) + " granted with " + std::to_string(model_.pool.size()) +
                          " free PBs, " + std::to_string(kept()) + " kept for the image and the spare, GC holding " +
                          std::to_string(gc_held) + " and reserve " + std::to_string(options_.reserve));
    if (full_ok && !normal_ok && !repl[stream]) {
      full_grant_used_ = true;
      ++full_grants;
    }
    if (lend && avail == 0) {
      ++lent_grants;
      lent_at_ = model_.pushes;
    }
    model_.grant(pbn, stream);
  }
  want_grant_[stream] = false;
  if (stream < kStreams) repl[stream] = false;
  last_grant_ = pbn;
  grant_done_ = true;
  if (on_grant) on_grant(stream, pbn);
}

void BlocksBench::take_victim() {
  Vtb_blocks_top& top = *top_;
  Victim result;
  result.found = top.victim_found_o;
  result.pbn = top.victim_pbn_o;
  result.curpgs = top.victim_curpgs_o;
  result.maxpgs = top.victim_maxpgs_o;
  result.serial = top.victim_serial_o;
  result.latency = cycle_ - victim_start_;
  ++victims;
  if (trace_) {
    std::printf("%llu victim found %d PB %u cur %u max %u\n", (unsigned long long)cycle_, result.found, result.pbn,
                result.curpgs, result.maxpgs);
  }
  const int lowest = model_.lowest_list();
  if (victim_exact_) {
    // A head that does not fit what GC can program into is refused. The model
    // keeps no order within a list, so some PB of the list must not fit. The
    // model applies operations when they are queued, so the pool is the
    // design's own, less the PBs kept for the image.
    const uint64_t free_pbs = lendable(top.free_count_o)
                                  ? 1
                                  : (top.free_count_o > kept() ? top.free_count_o - kept() : 0);
    bool unfit = false;
    if (lowest >= 0) {
      for (uint32_t pbn : model_.lists[lowest]) {
        unfit = unfit || model_.pbs[pbn].curpgs > gc_units + 1024 * free_pbs;
      }
    }
    if (!result.found) {
      if (lowest >= 0 && unfit) ++refusals;
      check(lowest < 0 || unfit, "no victim found while list " + std::to_string(lowest) + " holds PBs");
    } else if (result.pbn >= model_.pbs.size()) {
      fail("victim PB " + std::to_string(result.pbn) + " beyond PB_COUNT");
    } else {
      const TableModel::Pb& pb = model_.pbs[result.pbn];
      check(lowest >= 0, "victim PB " + std::to_string(result.pbn) + " found while every list is empty");
      check(result.curpgs <= gc_units + 1024 * free_pbs,
            "victim PB " + std::to_string(result.pbn) + " with curpgs " + std::to_string(result.curpgs) +
                " handed out with gc_units " + std::to_string(gc_units) + " and " +
                std::to_string(free_pbs) + " PBs beyond the image's");
      check(pb.state == kListed && pb.list == lowest,
            "victim PB " + std::to_string(result.pbn) + " is " + state_name(pb.state) + " on list " +
                std::to_string(pb.list) + ", lowest non-empty list is " + std::to_string(lowest));
      check(result.curpgs == pb.curpgs && result.maxpgs == pb.maxpgs && result.serial == pb.serial,
            "victim PB " + std::to_string(result.pbn) + " reported curpgs " + std::to_string(result.curpgs) +
                " maxpgs " + std::to_string(result.maxpgs) + " serial " + std::to_string(result.serial) +
                ", model " + std::to_string(pb.curpgs) + " " + std::to_string(pb.maxpgs) + " " +
                std::to_string(pb.serial));
    }
  } else if (result.found && result.pbn < model_.pbs.size()) {
    // Operations may still be on their way: the PB must be closed with nothing pending
    const TableModel::Pb& pb = model_.pbs[result.pbn];
    check(pb.state == kListed, "victim PB " + std::to_string(result.pbn) + " is " + state_name(pb.state) +
                                   " with " + std::to_string(pb.pending) + " LUs pending");
    check(TableModel::list_of(result.curpgs, result.maxpgs) + 1 < static_cast<int>(kLists),
          "victim PB " + std::to_string(result.pbn) + " taken from list 1023 with curpgs " +
              std::to_string(result.curpgs) + " of " + std::to_string(result.maxpgs));
  }
  if (result.found && result.pbn < model_.pbs.size() && model_.pbs[result.pbn].state == kListed) {
    model_.make_victim(result.pbn);
  }
  want_victim_ = false;
  last_victim_ = result;
  victim_done_ = true;
  if (on_victim) on_victim(result);
}

void BlocksBench::sample_outputs() {
  Vtb_blocks_top& top = *top_;
  if (in_reset_ || cycle_ == reset_end_) {
    if (top.op_ready_o != 0 || top.pb_req_ready_o != 0 || top.victim_req_ready_o != 0) {
      fail(in_reset_ ? "ready during reset" : "ready in the first cycle after reset");
    }
  }
  for (unsigned source = 0; source < kSources; ++source) {
    if (presenting_[source] && ((top.op_ready_o >> source) & 1)) {
      queues_[source].pop_front();
      presenting_[source] = false;
      ++ops_taken;
      last_op_taken_cycle = cycle_;
      last_progress_ = cycle_;
    }
  }
  check((top.pb_gnt_valid_o & ~top.pb_req_valid_i) == 0, "grant without a request");
  check(top.pb_gnt_valid_o == top.pb_req_ready_o, "grant valid differs from request ready");
  for (unsigned stream = 0; stream < kStreams; ++stream) {
    if ((top.pb_gnt_valid_o >> stream) & 1) {
      take_grant(stream);
      last_progress_ = cycle_;
    }
  }
  check(top.ckpt_gnt_valid_o == top.ckpt_req_ready_o, "image grant valid differs from request ready");
  check(!top.ckpt_gnt_valid_o || top.ckpt_req_valid_i, "image grant without a request");
  if (top.ckpt_gnt_valid_o) {
    check(top.pb_gnt_valid_o == 0, "image grant together with a stream grant");
    take_grant(kCkptWriter);
    last_progress_ = cycle_;
  }
  if (top.victim_rsp_valid_o) {
    check(want_victim_, "victim response without a request");
    check(top.victim_req_ready_o, "victim response without the request's ready");
    if (want_victim_) take_victim();
    last_progress_ = cycle_;
  }
  if (top.pgs_req_ready_o) {
    check(top.pgs_req_valid_i, "curpgs ready without a request");
    check(!top.pgs_rsp_valid_o, "curpgs answer in the cycle its request is taken");
    if (want_pgs_) {
      // Taken now: every operation the table took is in, the queued ones are not
      uint32_t expected = model_.pbs[pgs_pbn_].curpgs;
      pgs_exact_ = true;
      for (unsigned source = 0; source < kSources; ++source) {
        for (size_t index = 0; index < queues_[source].size(); ++index) {
          const Op& op = queues_[source][index];
          if (op.pbn != pgs_pbn_) continue;
          if (op.op == kProgrammed) {
            expected -= op.count;
          } else if (op.op == kInvalidate) {
            expected += op.count;
          } else if (op.op != kCommitted) {
            pgs_exact_ = false;
          }
        }
      }
      pgs_expected_ = expected & kCountMask;
      want_pgs_ = false;
      pgs_taken_ = true;
      pgs_taken_cycle_ = cycle_;
    }
  }
  if (top.pgs_rsp_valid_o) {
    check(pgs_taken_, "curpgs answer without a request");
    if (pgs_taken_) {
      check(cycle_ > pgs_taken_cycle_, "curpgs answer not after its request");
      check(!pgs_exact_ || top.pgs_rsp_curpgs_o == pgs_expected_,
            "curpgs of PB " + std::to_string(pgs_pbn_) + " answered " + std::to_string(top.pgs_rsp_curpgs_o) +
                ", expected " + std::to_string(pgs_expected_));
      last_pgs_ = top.pgs_rsp_curpgs_o;
      pgs_latency = cycle_ - pgs_start_;
      ++pgs_answers;
      pgs_taken_ = false;
    }
    last_progress_ = cycle_;
  }
  if (cycle_ == last_op_taken_cycle + 2 && ops_taken != 0) {
    check(!top.blk_idle_o, "idle two cycles after an operation was taken");
  }
  if (top.harness_valid_i && top.harness_ready_o) harness_valid_ = false;
  if (top.harness_rsp_valid_o) {
    harness_done_ = true;
    harness_status_ = top.harness_rsp_status_o;
    last_progress_ = cycle_;
  }

  bad_block_events += top.event_bad_block_o;
  reserve_stall_events += top.event_reserve_stall_o;
  drive_full_events += top.event_drive_full_o;
  if (top.full_o) {
    if (full_seen_ == 0) full_grant_used_ = false;
    full_seen_ = cycle_ + 1;
  } else if (full_seen_ != 0 && cycle_ > full_seen_ + 64) {
    full_seen_ = 0;
  }
  mem_err_events += top.event_mem_err_o;
  cache_mem_err_events += top.cache_mem_err_o;
  enable_cycles += top.blk_clk_en_o;
  port_busy_cycles += top.blk_req_valid_o;
  port_stall_cycles += top.blk_req_valid_o && !top.blk_req_ready_o;
  host_stall_cycles += top.host_stall_o;
  if (top.event_other_o) fail("event outside the block table's own fields");

  axi_sample(top, master_);
  if ((master_.arvalid && slave_.arready) || (master_.awvalid && slave_.awready) || (slave_.rvalid && master_.rready) ||
      (slave_.bvalid && master_.bready)) {
    last_progress_ = cycle_;
  }
  const size_t errors_before = dram_.errors().size();
  dram_.step(master_, slave_, in_reset_);
  for (size_t index = errors_before; index < dram_.errors().size(); ++index) fail("DRAM: " + dram_.errors()[index]);
}

void BlocksBench::cycle() {
  drive_inputs();
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
  sample_outputs();
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (context_->gotError()) {
    fail("assertion failed in the design or the wrapper");
    context_->gotError(false);
  }
  // Grant requests may wait at the reserve for as long as the test likes
  const bool open = !sources_idle() || want_victim_ || harness_valid_;
  if (!open) last_progress_ = cycle_;
  if (open && cycle_ - last_progress_ > options_.watchdog) {
    fail("watchdog: nothing taken or answered for " + std::to_string(options_.watchdog) + " cycles");
    throw BenchAbort();
  }
  if (cycle_ > options_.max_cycles) {
    fail("cycle limit reached");
    throw BenchAbort();
  }
  if (failures_ >= 200) throw BenchAbort();
}

void BlocksBench::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; ++count) cycle();
}

bool BlocksBench::run_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t count = 0; count < limit; ++count) {
    if (done()) return true;
    cycle();
  }
  return done();
}

void BlocksBench::reset(unsigned cycles) {
  in_reset_ = true;
  presenting_.fill(false);
  run(cycles);
  in_reset_ = false;
  reset_end_ = cycle_;
  last_progress_ = cycle_;
}

void BlocksBench::rebuild(const std::array<uint64_t, kStreams>& serial_next) {
  // The walk reads DRAM through the cache, which recovery has invalidated
  flush();
  invalidate_cache();
  const uint32_t count = static_cast<uint32_t>(model_.pbs.size());
  std::vector<std::array<uint32_t, 8>> entries(count);
  for (uint32_t pbn = 0; pbn < count; ++pbn) {
    for (unsigned word = 0; word < 8; ++word) entries[pbn][word] = dram_.read_word(entry_addr(pbn) + 4 * word);
  }
  model_.rebuild(entries, serial_next);
  rebuild_serials_ = serial_next;
  rebuild_pulse_ = true;
  const uint64_t start = cycle_;
  cycle();
  rebuild_pulse_ = false;
  // The walk ends when idle_o rises; operations offered meanwhile must wait
  // (idle_o is registered, so the ports open one cycle before it rises)
  uint64_t waited = 0;
  bool opened = false;
  while (true) {
    Vtb_blocks_top& top = *top_;
    if (cycle_ - start > 2 && top.blk_idle_o) break;
    check(!opened, "operation port ready during the rebuild walk");
    opened = top.op_ready_o != 0;
    check(top.pb_gnt_valid_o == 0 && top.victim_rsp_valid_o == 0, "grant or victim during the rebuild walk");
    cycle();
    if (++waited > 2000000) {
      fail("rebuild walk did not end");
      throw BenchAbort();
    }
  }
  rebuild_cycles = cycle_ - start;
}

void BlocksBench::check_serials() {
  Vtb_blocks_top& top = *top_;
  for (unsigned stream = 0; stream < kStreams; ++stream) {
    const uint64_t expected = make_serial(stream, model_.serial_count[stream]);
    check(top.serial_next_o[stream] == expected, "serial_next_o[" + std::to_string(stream) + "] " +
                                                     std::to_string(top.serial_next_o[stream]) + ", model " +
                                                     std::to_string(expected));
  }
}

void BlocksBench::format(uint32_t count, const std::set<uint32_t>& bad) {
  for (uint32_t pbn = 0; pbn < count; ++pbn) push(kSrcFormat, bad.count(pbn) ? kFormatBad : kFormat, pbn);
}

void BlocksBench::quiesce(uint64_t limit) {
  unsigned quiet = 0;
  const bool done = run_until(
      [&] {
        const bool idle = sources_idle() && !want_victim_ && !harness_valid_ && !pgs_open();
        // A slot waiting for its read keeps the clock off, so idle_o decides
        quiet = (idle && !top_->blk_clk_en_o && top_->blk_idle_o) ? quiet + 1 : 0;
        return quiet >= kQuietCycles;
      },
      limit);
  if (!done) {
    fail("table did not go idle");
    throw BenchAbort();
  }
}

void BlocksBench::request_pgs(uint32_t pbn) {
  want_pgs_ = true;
  pgs_pbn_ = pbn;
  pgs_start_ = cycle_;
}

uint32_t BlocksBench::pgs(uint32_t pbn) {
  request_pgs(pbn);
  if (!run_until([&] { return !pgs_open(); }, 100000)) {
    fail("no curpgs answer");
    throw BenchAbort();
  }
  return last_pgs_;
}

uint32_t BlocksBench::grant(unsigned stream) {
  grant_done_ = false;
  request_grant(stream);
  if (!run_until([&] { return grant_done_; }, 100000)) {
    fail("no grant for stream " + std::to_string(stream));
    throw BenchAbort();
  }
  if (last_grant_ >= model_.pbs.size()) throw BenchAbort();
  return last_grant_;
}

void BlocksBench::request_victim(bool exact) {
  want_victim_ = true;
  victim_exact_ = exact;
  victim_start_ = cycle_;
  victim_done_ = false;
}

BlocksBench::Victim BlocksBench::victim(bool exact) {
  request_victim(exact);
  if (!run_until([&] { return victim_done_; }, 100000)) {
    fail("no victim response");
    throw BenchAbort();
  }
  if (last_victim_.found && last_victim_.pbn >= model_.pbs.size()) throw BenchAbort();
  return last_victim_;
}

void BlocksBench::check_status() {
  Vtb_blocks_top& top = *top_;
  const uint64_t free_count = model_.pool.size();
  check(top.free_count_o == free_count,
        "free count " + std::to_string(top.free_count_o) + ", model " + std::to_string(free_count));
  const bool needed = model_.avail(kept()) < options_.gc_threshold || top.host_stall_o;
  check(top.gc_needed_o == needed, "gc_needed_o " + std::to_string(top.gc_needed_o) + " with " +
                                       std::to_string(free_count) + " free and host_stall_o " +
                                       std::to_string(top.host_stall_o));
}

static void harness_op(BlocksBench& bench, bool& valid, unsigned& op, bool& done, unsigned& status, unsigned code,
                       const char* what) {
  valid = true;
  op = code;
  done = false;
  if (!bench.run_until([&] { return done; }, 400000)) {
    bench.fail(std::string("no answer to ") + what);
    throw BenchAbort();
  }
  bench.check(status == 0, std::string(what) + " answered with status " + std::to_string(status));
}

void BlocksBench::flush() { harness_op(*this, harness_valid_, harness_op_, harness_done_, harness_status_, 4, "flush-all"); }

void BlocksBench::invalidate_cache() {
  harness_op(*this, harness_valid_, harness_op_, harness_done_, harness_status_, 5, "invalidate-all");
}

void BlocksBench::check_dram() {
  quiesce();
  flush();
  const uint32_t count = static_cast<uint32_t>(model_.pbs.size());
  std::vector<std::array<uint32_t, 8>> entries(count);
  unsigned mismatches = 0;
  auto mismatch = [&](const std::string& text) {
    if (mismatches++ < 10) fail(text);
  };
  for (uint32_t pbn = 0; pbn < count; ++pbn) {
    for (unsigned word = 0; word < 8; ++word) entries[pbn][word] = dram_.read_word(entry_addr(pbn) + 4 * word);
    const TableModel::Pb& pb = model_.pbs[pbn];
    if (pb.state == kUnknown) continue;
    const auto& entry = entries[pbn];
    const uint32_t curpgs = entry[0] & kCountMask;
    const uint32_t maxpgs = (entry[0] >> 16) & kCountMask;
    const uint32_t pending = entry[1] & kCountMask;
    const int state = static_cast<int>((entry[1] >> 16) & 7);
    const int bucket = static_cast<int>((entry[1] >> 20) & 0x3ff);
    const std::string where = "PB " + std::to_string(pbn) + ": ";
    if (state != pb.state) mismatch(where + "state " + state_name(state) + ", model " + state_name(pb.state));
    if (curpgs != pb.curpgs || maxpgs != pb.maxpgs || pending != pb.pending) {
      mismatch(where + "curpgs/maxpgs/pending " + std::to_string(curpgs) + "/" + std::to_string(maxpgs) + "/" +
               std::to_string(pending) + ", model " + std::to_string(pb.curpgs) + "/" + std::to_string(pb.maxpgs) +
               "/" + std::to_string(pb.pending));
    }
    if (pb.state == kAsidePb && bucket != 0) mismatch(where + "aside PB on bucket " + std::to_string(bucket));
    if (pb.state == kOpen || pb.state == kClosed || pb.state == kListed || pb.state == kVictim ||
        pb.state == kAsidePb) {
      const uint64_t serial = (uint64_t{entry[5]} << 32) | entry[2];
      if (serial != pb.serial) mismatch(where + "serial " + std::to_string(serial) + ", model " + std::to_string(pb.serial));
    }
    if (pb.state == kListed && bucket != pb.list) {
      mismatch(where + "bucket " + std::to_string(bucket) + ", model list " + std::to_string(pb.list));
    }
    if ((entry[0] & 0xc000c000u) || (entry[1] & 0xc008c000u) || entry[6] || entry[7] ||
        (entry[3] & 0xc0000000u) || (entry[4] & 0xc0000000u)) {
      mismatch(where + "bits that must be 0 are set");
    }
  }

  // Bucket lists: one head per list, links both ways, members as in the model
  for (unsigned list = 0; list < kLists; ++list) {
    const auto& members = model_.lists[list];
    std::vector<uint32_t> heads;
    for (uint32_t pbn : members) {
      const uint32_t prev = entries[pbn][3] & kPbnNull;
      if (prev == kPbnNull) heads.push_back(pbn);
    }
    if (members.empty()) continue;
    if (heads.size() != 1) {
      mismatch("list " + std::to_string(list) + " has " + std::to_string(heads.size()) + " heads among its members");
      continue;
    }
    std::set<uint32_t> seen;
    uint32_t at = heads[0];
    uint32_t prev = kPbnNull;
    while (at != kPbnNull && seen.size() <= members.size()) {
      if (at >= count || !members.count(at)) {
        mismatch("list " + std::to_string(list) + " links to PB " + std::to_string(at) + " outside the list");
        break;
      }
      if ((entries[at][3] & kPbnNull) != prev) mismatch("list " + std::to_string(list) + ": PB " + std::to_string(at) +
                                                         " has a wrong prev link");
      seen.insert(at);
      prev = at;
      at = entries[at][4] & kPbnNull;
    }
    if (seen != members) mismatch("list " + std::to_string(list) + " chain does not match the model");
  }

  // Free pool: one chain from its head through every free PB, ending in none
  std::set<uint32_t> candidates(model_.pool.begin(), model_.pool.end());
  candidates.insert(model_.lazy.begin(), model_.lazy.end());
  std::set<uint32_t> pointed;
  for (uint32_t pbn : candidates) pointed.insert(entries[pbn][4] & kPbnNull);
  bool covered = model_.pool.empty();
  for (uint32_t start : candidates) {
    if (covered) break;
    if (pointed.count(start)) continue;
    std::set<uint32_t> chain;
    uint32_t at = start;
    while (at != kPbnNull && candidates.count(at) && !chain.count(at)) {
      chain.insert(at);
      at = entries[at][4] & kPbnNull;
    }
    covered = at == kPbnNull &&
              std::includes(chain.begin(), chain.end(), model_.pool.begin(), model_.pool.end());
  }
  if (!covered) mismatch("no chain through the free pool covers every free PB");
  check_status();
  check_serials();
}

}  // namespace thb
