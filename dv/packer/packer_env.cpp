// Write packer testbench: drivers, environment models and checkers
#include "packer_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace packer {

namespace {

constexpr int kMaxMessages = 40;

// Programs a stream may still place in a failed PB once the bad_block event
// shows that it took the failure: those in its command register and in the
// shared output and skid registers
constexpr int kFailGrace = 3;

// Programs that can sit in the packer's three command registers, so the packer
// may ask for its next PB before the bench has seen the last units of the open one
constexpr int kOutputSlack = 3;

// Block-table operation codes and flash codes
constexpr int kBlkProgrammed = 0;
constexpr int kBlkClose = 3;
constexpr int kBlkBad = 4;
constexpr int kFlashProgram = 2;
constexpr int kFlashOk = 0;
constexpr int kFlashProgramFail = 2;

// Bit positions from the interface and write-path documents
namespace cmdbit {
constexpr int kId = 0, kOp = 8, kPua = 11, kDram = 51, kHostTag = 91, kOob = 139;
}
// SeqW and SerialW of the package
constexpr int kSeqW = 64, kSerialW = 64;
namespace oobbit {
constexpr int kStream = 0, kTimestamp = 2, kSeq = 30, kFirstSeq = kSeq + kSeqW, kSerial = kFirstSeq + kSeqW,
              kCount = kSerial + kSerialW, kEnd = kCount + 4, kSlots = kEnd + 13;
constexpr int kSlotW = 95, kSrcSlot = 0, kSrcPua = 3, kOffset = 43, kLpn = 55;
}
namespace updbit {
constexpr int kDir = 0, kSrcSlot = 32, kSrcPua = 35, kSlot = 75, kPua = 78, kLpn = 118, kTag = 158, kLast = 164,
              kStream = 165;
}
namespace relocbit {
constexpr int kDir = 0, kSrcSlot = 32, kSrcPua = 35, kSize = 75, kLpn = 88, kLbLast = 128;
}
namespace blkbit {
constexpr int kCount = 0, kPbn = 14, kOp = 44, kSerial = 48;
}
// Snapshot: seq_next at the bottom, then one start per stream of {valid,
// serial, seq, slot}
namespace snapbit {
constexpr int kSeqNext = 0, kStart = kSeqW, kSlot = 0, kSeq = 3, kSerial = kSeq + kSeqW, kValid = kSerial + kSerialW,
              kStartW = kValid + 1;
}

uint64_t GetBits(const uint32_t* w, int lo, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    const int b = lo + i;
    if ((w[b / 32] >> (b % 32)) & 1u) v |= 1ull << i;
  }
  return v;
}

uint64_t SeqMask() { return kSeqW >= 64 ? ~0ull : (1ull << kSeqW) - 1; }

void SetBits(uint32_t* w, int lo, int width, uint64_t v) {
  for (int i = 0; i < width; ++i) {
    const int b = lo + i;
    const uint32_t mask = 1u << (b % 32);
    if ((v >> i) & 1ull) {
      w[b / 32] |= mask;
    } else {
      w[b / 32] &= ~mask;
    }
  }
}

std::string Fmt(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string Fmt(const char* fmt, ...) {
  char buf[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buf, sizeof buf, fmt, args);
  va_end(args);
  return buf;
}

// Everything sampled before a clock edge
struct Sample {
  bool close[kNumStreams];
  bool accept[kNumStreams];
  bool pb_req[kNumStreams];
  bool pb_repl[kNumStreams];
  bool cmd;
  uint32_t cmd_bits[40];
  bool cpl;
  bool blk;
  uint32_t blk_bits[4];
  bool seq_load;
  bool upd;
  uint32_t upd_bits[6];
  bool flush;
  bool close_in;
  bool grant;
  bool bad_event;
};
Sample g_sample;

}  // namespace

Env::Env(int argc, char** argv, uint64_t seed, const Knobs& k) : knobs(k), rng_(seed) {
  ctx_ = std::make_unique<VerilatedContext>();
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  ctx_->randReset(2);
  ctx_->randSeed(static_cast<int>(seed & 0x7fffffff));
  top_ = std::make_unique<Vthb_packer_tb>(ctx_.get());
  top_->clk_i = 0;
  top_->rst_ni = 1;
  DriveJunk();
  Apply();
  top_->eval();
}

Env::~Env() {
  top_->final();
#if VM_COVERAGE
  ctx_->coveragep()->write();
#endif
}

void Env::Fail(const std::string& msg) {
  ++errors_;
  if (errors_ <= kMaxMessages) printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), msg.c_str());
  if (errors_ > 200) fatal_ = true;
}

bool Env::idle() const { return top_->idle_o; }

uint64_t Env::open_batches(int stream) const { return batches_[stream].size(); }

// ---------------------------------------------------------------------------
// Stimulus
// ---------------------------------------------------------------------------

int Env::RandomSize() {
  if (!knobs.size_set.empty()) {
    return knobs.size_set[static_cast<size_t>(Range(0, static_cast<int>(knobs.size_set.size()) - 1))];
  }
  if (Chance(knobs.size_full)) return kPuBytes;
  if (Chance(knobs.size_tiny / std::max(1e-9, 1.0 - knobs.size_full))) return Range(1, 64);
  return Range(1, kPuBytes - 1);
}

Lu Env::NewLu(int stream) {
  Lu lu;
  lu.stream = stream;
  lu.size = RandomSize();
  if (stream == kScrub) {
    if (scrub_left_ == 0) {
      scrub_lbn_ = 9000 + (scrub_lbn_ + 1) % 100000;
      scrub_pos_ = Range(0, 100);
      scrub_left_ = Range(1, knobs.scrub_run_max);
    }
    lu.lpn = (scrub_lbn_ << 10) | static_cast<uint64_t>(scrub_pos_++);
    lu.lb_last = (--scrub_left_ == 0);
    lu.dir = static_cast<uint32_t>(rng_()) | 1u;
  } else {
    const uint64_t base = (stream == kHost) ? 1000 : 5000;
    do {
      const uint64_t lbn = base + static_cast<uint64_t>(Range(0, std::max(0, knobs.lb_span - 1)));
      lu.lpn = (lbn << 10) | static_cast<uint64_t>(Range(0, 1023));
    } while (live_lpns_[stream].count(lu.lpn) != 0);
    lu.lb_last = (stream == kGc) && Chance(0.1);
  }
  if (stream == kHost) {
    lu.tag = next_tag_;
    next_tag_ = (next_tag_ + 1) % 64;
  } else {
    lu.src_pua = rng_() & ((1ull << 40) - 2);
    lu.src_slot = Range(0, 7);
    if (stream == kGc) lu.dir = static_cast<uint32_t>(rng_());
  }
  return lu;
}

void Env::Offer(int stream, uint64_t lpn, int size, bool lb_last) {
  Lu lu;
  lu.stream = stream;
  lu.lpn = lpn;
  lu.size = size;
  lu.lb_last = lb_last;
  if (stream == kHost) {
    lu.tag = next_tag_;
    next_tag_ = (next_tag_ + 1) % 64;
  } else {
    lu.src_pua = rng_() & ((1ull << 40) - 2);
    lu.src_slot = Range(0, 7);
    lu.dir = static_cast<uint32_t>(rng_()) | 1u;
  }
  directed_[stream].push_back(lu);
}

void Env::Pulse(bool flush, bool close) {
  if (flush) flush_hold_ = 1;
  close_ = close;
}

void Env::Drive() {
  // LUs
  for (int s = 0; s < kNumStreams; ++s) {
    if (offer_[s].valid) continue;
    if (!directed_[s].empty()) {
      offer_[s].lu = directed_[s].front();
      directed_[s].pop_front();
      offer_[s].valid = true;
    } else if (traffic_ && Chance(knobs.lu_rate[s])) {
      offer_[s].lu = NewLu(s);
      offer_[s].valid = true;
    }
    if (offer_[s].valid) live_lpns_[s].insert(offer_[s].lu.lpn);
  }

  // Flush is a level held for a while, close a pulse
  if (traffic_ && knobs.flush_rate > 0 && flush_hold_ == 0 && Chance(knobs.flush_rate)) flush_hold_ = Range(1, 20);
  flush_ = flush_hold_ > 0;
  if (flush_hold_ > 0) --flush_hold_;
  if (traffic_ && knobs.close_rate > 0 && Chance(knobs.close_rate)) close_ = true;

  // Checkpoint holds and the scrub arm
  if (!hold_directed_) {
    if (traffic_ && knobs.hold_rate > 0 && hold_left_ == 0 && Chance(knobs.hold_rate)) {
      hold_left_ = Range(knobs.hold_min, knobs.hold_max);
    }
    if (!traffic_) hold_left_ = 0;
    hold_ = hold_left_ > 0;
    if (hold_left_ > 0) --hold_left_;
  }
  if (traffic_ && knobs.arm_rate > 0 && Chance(knobs.arm_rate)) arm_ = !arm_;

  // Flash
  cmd_ready_ = Chance(knobs.cmd_ready);
  if (!cpl_valid_ && Chance(knobs.cpl_valid)) {
    std::vector<int> due;
    for (const auto& [tag, prog] : flash_) {
      if (prog.due <= cycle_) due.push_back(tag);
    }
    if (!due.empty()) {
      cpl_tag_ = due[static_cast<size_t>(Range(0, static_cast<int>(due.size()) - 1))];
      cpl_fail_ = Chance(knobs.fail_rate);
      const Program& prog = flash_[cpl_tag_];
      if (knobs.fail_pu0_once && prog.pu == 0 && failed_pu0_.insert(prog.batch).second) cpl_fail_ = true;
      cpl_valid_ = true;
    }
  }

  // Block table and update engine
  upd_ready_ = Chance(knobs.upd_ready);
  blk_ready_ = Chance(knobs.blk_ready);
  for (int s = 0; s < kNumStreams; ++s) {
    pb_ready_[s] = Chance(knobs.pb_req_ready);
    // At the reserve the block table takes a request only when it can serve
    // it, so a request waits with its valid high until it turns into a
    // replacement
    if (knobs.repl_only && grants_taken_[s] + grant_waiting_[s] >= 2 && !((top_->pb_req_repl_o >> s) & 1u)) {
      pb_ready_[s] = false;
    }
  }
  gnt_stream_ = -1;
  for (size_t i = 0; i < grants_.size(); ++i) {
    if (grants_[i].due > cycle_) continue;
    if (grants_[i].stream == kHost && knobs.host_stall) continue;
    if (knobs.repl_only && grants_taken_[grants_[i].stream] >= 2 && !grants_[i].repl) continue;
    gnt_stream_ = grants_[i].stream;
    gnt_pbn_ = next_pbn_;
    gnt_serial_ = next_serial_;
    grants_.erase(grants_.begin() + static_cast<long>(i));
    break;
  }
}

void Env::DriveJunk() {
  for (int s = 0; s < kNumStreams; ++s) offer_[s].valid = false;
  flush_ = false;
  close_ = false;
  cpl_valid_ = false;
  gnt_stream_ = -1;
  cmd_ready_ = Chance(0.5);
  upd_ready_ = Chance(0.5);
  blk_ready_ = Chance(0.5);
  for (int s = 0; s < kNumStreams; ++s) pb_ready_[s] = Chance(0.5);
}

void Env::Apply() {
  top_->batch_timeout_i = static_cast<uint16_t>(knobs.timeout);
  top_->timestamp_i = Timestamp();

  const Lu& host = offer_[kHost].lu;
  top_->host_lu_valid_i = offer_[kHost].valid;
  top_->host_lu_i = (static_cast<uint64_t>(host.tag & 63) << 53) | ((host.lpn & ((1ull << 40) - 1)) << 13) |
                    static_cast<uint64_t>(host.size & 0x1fff);
  top_->flush_i = flush_;
  top_->close_i = close_;
  top_->scrub_arm_i = arm_;
  top_->hold_i = hold_;
  top_->seq_load_valid_i = seq_load_valid_;
  top_->seq_load_i = seq_load_;

  for (int s = kGc; s <= kScrub; ++s) {
    const Lu& lu = offer_[s].lu;
    uint32_t* w = (s == kGc) ? &top_->gc_lu_i[0] : &top_->scrub_lu_i[0];
    for (int i = 0; i < 5; ++i) w[i] = 0;
    SetBits(w, relocbit::kDir, 32, lu.dir);
    SetBits(w, relocbit::kSrcSlot, 3, static_cast<uint64_t>(lu.src_slot));
    SetBits(w, relocbit::kSrcPua, 40, lu.src_pua);
    SetBits(w, relocbit::kSize, 13, static_cast<uint64_t>(lu.size));
    SetBits(w, relocbit::kLpn, 40, lu.lpn);
    SetBits(w, relocbit::kLbLast, 1, lu.lb_last ? 1 : 0);
  }
  top_->gc_lu_valid_i = offer_[kGc].valid;
  top_->scrub_lu_valid_i = offer_[kScrub].valid;

  top_->flash_cmd_ready_i = cmd_ready_;
  top_->flash_cpl_valid_i = cpl_valid_;
  for (int i = 0; i < 28; ++i) top_->flash_cpl_i[i] = 0;
  if (cpl_valid_) {
    SetBits(&top_->flash_cpl_i[0], 0, 8, static_cast<uint64_t>(cpl_tag_));
    SetBits(&top_->flash_cpl_i[0], 8, 3, cpl_fail_ ? kFlashProgramFail : kFlashOk);
  }
  top_->upd_lu_ready_i = upd_ready_;
  top_->blk_op_ready_i = blk_ready_;
  uint8_t ready = 0;
  uint8_t grant = 0;
  for (int s = 0; s < kNumStreams; ++s) {
    if (pb_ready_[s]) ready |= static_cast<uint8_t>(1u << s);
    if (gnt_stream_ == s) grant |= static_cast<uint8_t>(1u << s);
  }
  top_->pb_req_ready_i = ready;
  top_->pb_gnt_valid_i = grant;
  top_->pb_gnt_pbn_i = (gnt_stream_ >= 0) ? static_cast<uint32_t>(gnt_pbn_) : 0;
  top_->pb_gnt_serial_i = (gnt_stream_ >= 0) ? gnt_serial_ : 0;
}

// ---------------------------------------------------------------------------
// Clocking
// ---------------------------------------------------------------------------

void Env::Tick() {
  if (fatal_) return;
  if (in_reset_) {
    DriveJunk();
  } else {
    Drive();
  }
  Apply();
  top_->eval();

  Sample& s = g_sample;
  for (int i = 0; i < kNumStreams; ++i) {
    s.close[i] = (top_->close_o >> i) & 1u;
    s.pb_req[i] = ((top_->pb_req_valid_o >> i) & 1u) && pb_ready_[i];
    s.pb_repl[i] = (top_->pb_req_repl_o >> i) & 1u;
  }
  s.accept[kHost] = top_->host_lu_valid_i && top_->host_lu_ready_o;
  s.accept[kGc] = top_->gc_lu_valid_i && top_->gc_lu_ready_o;
  s.accept[kScrub] = top_->scrub_lu_valid_i && top_->scrub_lu_ready_o;
  s.cmd = top_->flash_cmd_valid_o && cmd_ready_;
  if (s.cmd) memcpy(s.cmd_bits, &top_->flash_cmd_o[0], sizeof s.cmd_bits);
  s.cpl = cpl_valid_ && top_->flash_cpl_ready_o;
  s.blk = top_->blk_op_valid_o && blk_ready_;
  memcpy(s.blk_bits, &top_->blk_op_o[0], sizeof s.blk_bits);
  s.seq_load = seq_load_valid_;
  s.upd = top_->upd_lu_valid_o && upd_ready_;
  if (s.upd) memcpy(s.upd_bits, &top_->upd_lu_o[0], sizeof s.upd_bits);
  s.flush = flush_;
  s.close_in = close_;
  s.grant = gnt_stream_ >= 0;
  s.bad_event = top_->fail_taken_o;
  if (!in_reset_ && top_->events_o != 0) Fail("event from the packer");
  if (!in_reset_ && (top_->pb_req_repl_o & ~top_->pb_req_valid_o) != 0) Fail("replacement flag without a request");
  if (!in_reset_ && top_->gc_held_o > 2) Fail("GC holds more than two PBs");
  if (in_reset_) {
    CheckResetOutputs();
  } else {
    CheckScrub();
    CheckQuiet();
    CheckHold(s.cmd, s.upd);
  }
  const bool clk_en = top_->clk_en_o;

  top_->clk_i = 1;
  ctx_->timeInc(1);
  top_->eval();
  if (ctx_->gotError()) {
    Fail("concurrent assertion failed (message above)");
    fatal_ = true;
  }
  top_->clk_i = 0;
  ctx_->timeInc(1);
  top_->eval();

  if (!in_reset_) {
    ++stats.cycles;
    if (clk_en) ++stats.clk_en_cycles;
    Observe();
  }
  close_ = false;
  seq_load_valid_ = false;
  prev_hold_ = hold_ && !in_reset_;
  ++cycle_;
}

void Env::Observe() {
  const Sample& s = g_sample;
  if (s.seq_load) next_seq_ = seq_load_;

  // Close requests seen on this edge
  for (int i = 0; i < kNumStreams; ++i) {
    if (!pending_[i].empty() && (s.close_in || (i == kHost && s.flush))) trigger_[i] = true;
  }
  for (int i = 0; i < kNumStreams; ++i) {
    if (s.close[i]) OnClose(i);
  }
  for (int i = 0; i < kNumStreams; ++i) {
    if (s.accept[i]) OnAccept(i);
  }
  for (int i = 0; i < kNumStreams; ++i) {
    if (s.pb_req[i]) OnGrantRequest(i);
  }
  if (s.grant) OnGrant();
  if (s.cmd) OnCommand();
  // bad_block pulses once per failed completion, a few cycles after it
  if (s.bad_event) {
    if (bad_events_due_-- <= 0 || failed_pbns_.empty()) {
      Fail("bad_block event without a failed completion");
    } else {
      PbModel& p = pbs_[failed_pbns_.front()];
      failed_pbns_.pop_front();
      repl_owed_[p.stream] = true;
      if (!p.taken) {
        p.taken = true;
        p.grace = kFailGrace;
      }
    }
  }
  if (s.cpl && cpl_fail_) ++bad_events_due_;
  if (bad_events_due_ > 2) Fail("bad_block event missing after a failed completion");
  if (s.cpl) OnCompletion();
  if (s.blk) OnBlockOp();
  if (s.upd) OnUpdate();
}

void Env::Run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !fatal_; ++i) Tick();
}

void Env::Reset(int cycles) {
  top_->rst_ni = 0;
  in_reset_ = true;
  DriveJunk();
  Apply();
  top_->eval();
  CheckResetOutputs();
  ClearModel();
  for (int i = 0; i < cycles && !fatal_; ++i) Tick();

  // Release between edges, so the next Tick is the first cycle out of reset
  top_->rst_ni = 1;
  in_reset_ = false;
  Apply();
  top_->eval();
}

void Env::CheckResetOutputs() {
  if (top_->host_lu_ready_o || top_->gc_lu_ready_o || top_->scrub_lu_ready_o || top_->flash_cpl_ready_o ||
      top_->flash_cmd_valid_o || top_->blk_op_valid_o || top_->upd_lu_valid_o || top_->pb_req_valid_o) {
    Fail("a ready or valid output is high in reset");
  }
}

void Env::ClearModel() {
  for (int s = 0; s < kNumStreams; ++s) {
    offer_[s].valid = false;
    directed_[s].clear();
    pending_[s].clear();
    batches_[s].clear();
    live_lpns_[s].clear();
    stream_pbs_[s].clear();
    expect_ops_[s].clear();
    expect_counts_[s].clear();
    trigger_[s] = false;
    grant_waiting_[s] = 0;
    grants_taken_[s] = 0;
    repl_owed_[s] = false;
  }
  batch_by_id_.clear();
  flash_.clear();
  grants_.clear();
  pbs_.clear();
  cpl_valid_ = false;
  flush_hold_ = 0;
  next_seq_ = 0;
  group_stream_ = -1;
  bad_events_due_ = 0;
  failed_pbns_.clear();
  hold_ = false;
  hold_directed_ = false;
  hold_left_ = 0;
  prev_hold_ = false;
  seq_load_valid_ = false;
  prev_upd_valid_ = false;
  prev_upd_taken_ = false;
  pending_low_since_ = cycle_;
  failed_pu0_.clear();
}

bool Env::Settle(uint64_t max_cycles, bool skip_scrub) {
  const bool traffic = traffic_;
  traffic_ = false;
  auto busy = [&]() {
    // A scrub batch whose LUs were all dropped sends no beat
    if (top_->idle_o) SkipDroppedScrub(true);
    for (int s = 0; s < kNumStreams; ++s) {
      if (skip_scrub && s == kScrub) continue;
      if (offer_[s].valid || !directed_[s].empty() || !pending_[s].empty() || !batches_[s].empty()) return true;
    }
    return !flash_.empty();
  };
  for (uint64_t n = 0; busy() && n < max_cycles && !fatal_; ++n) {
    bool open = false;
    for (int s = 0; s < kNumStreams; ++s) open = open || !pending_[s].empty();
    if (open && n % 64 == 32) close_ = true;
    Tick();
  }
  traffic_ = traffic;
  return !busy();
}

bool Env::Drain(uint64_t max_cycles) {
  const bool traffic = traffic_;
  traffic_ = false;
  set_hold(false);
  uint64_t n = 0;
  auto busy = [&]() {
    // A scrub batch whose LUs were all dropped sends no beat
    if (top_->idle_o) SkipDroppedScrub(true);
    for (int s = 0; s < kNumStreams; ++s) {
      if (offer_[s].valid || !directed_[s].empty() || !pending_[s].empty() || !batches_[s].empty()) return true;
    }
    return !flash_.empty() || !top_->idle_o;
  };
  while (busy() && n < max_cycles && !fatal_) {
    bool open = false;
    for (int s = 0; s < kNumStreams; ++s) open = open || !pending_[s].empty();
    if (open && n % 64 == 32) close_ = true;
    Tick();
    ++n;
  }
  if (busy()) {
    traffic_ = traffic;
    Fail(Fmt("work still outstanding after %llu drain cycles", static_cast<unsigned long long>(max_cycles)));
    for (int s = 0; s < kNumStreams; ++s) {
      printf("  stream %d: %zu pending, %zu batches, idle %d\n", s, pending_[s].size(), batches_[s].size(),
             top_->idle_o);
      for (const Batch& b : batches_[s]) {
        printf("    batch %d: %zu LUs, %zu PUs, %d issued, %d done, %zu sent\n", b.id, b.lus.size(), b.pus.size(),
               b.next_first, b.done, b.out_pos);
      }
    }
    printf("  %zu programs at the flash\n", flash_.size());
    return false;
  }

  // Every PB left full or bad must have been closed, and every op sent
  Run(20);
  if (bad_events_due_ != 0) Fail("bad_block events missing at the end");
  for (const auto& [pbn, p] : pbs_) {
    if ((p.units == kUnitsPerPb || p.bad) && !p.closed) {
      Fail(Fmt("PB %llu left (%d units, bad %d) but never closed", static_cast<unsigned long long>(pbn), p.units,
               p.bad));
    }
  }
  for (int s = 0; s < kNumStreams; ++s) {
    if (!expect_ops_[s].empty()) Fail(Fmt("stream %d: %zu block-table operations missing", s, expect_ops_[s].size()));
  }
  Run(10);
  if (top_->clk_en_o) Fail("clock enable high with nothing to do");
  if (!top_->idle_o) Fail("idle_o low with nothing to do");
  traffic_ = traffic;
  return true;
}

// ---------------------------------------------------------------------------
// Checks
// ---------------------------------------------------------------------------

void Env::OnAccept(int stream) {
  Lu lu = offer_[stream].lu;
  if (stream == kScrub && lu.lb_last) trigger_[stream] = true;
  lu.accept_edge = cycle_;
  pending_[stream].push_back(lu);
  last_accept_edge_[stream] = cycle_;
  offer_[stream].valid = false;
  ++stats.accepted[stream];
}

void Env::OnClose(int stream) {
  // The scrub stream has one bank, so every older scrub batch has been read
  // out, dropped LUs and all
  if (stream == kScrub) SkipDroppedScrub(true);
  // LUs taken two or more edges before the close are in the batch
  std::vector<Lu> arrived;
  auto& pend = pending_[stream];
  size_t n = 0;
  while (n < pend.size() && n < static_cast<size_t>(kBatchLus) && pend[n].accept_edge + 2 <= cycle_) ++n;
  arrived.assign(pend.begin(), pend.begin() + static_cast<long>(n));
  pend.erase(pend.begin(), pend.begin() + static_cast<long>(n));
  if (n == 0) {
    Fail(Fmt("stream %d closed an empty batch", stream));
    return;
  }

  // A batch below 64 LUs needs a flush, checkpoint close or timeout
  const bool full = (n == static_cast<size_t>(kBatchLus));
  const uint64_t quiet = cycle_ - arrived.back().accept_edge;
  const bool timed_out = knobs.timeout > 0 && quiet >= static_cast<uint64_t>(knobs.timeout);
  if (!full && !trigger_[stream] && !timed_out) {
    Fail(Fmt("stream %d closed a batch of %zu LUs with no reason (quiet for %llu cycles)", stream, n,
             static_cast<unsigned long long>(quiet)));
  }
  if (full) {
    ++stats.full_closes;
  } else {
    ++stats.other_closes;
  }
  trigger_[stream] = false;
  last_close_edge_[stream] = cycle_;
  last_close_size_[stream] = static_cast<int>(n);

  Batch b;
  b.id = next_batch_id_++;
  b.stream = stream;
  b.lus = SortBatch(arrived);
  b.pus = PackBatch(b.lus, stream);
  b.last = GroupLast(b.lus);
  b.lu_pu.assign(b.lus.size(), 0);
  b.lu_slot.assign(b.lus.size(), 0);
  for (size_t p = 0; p < b.pus.size(); ++p) {
    for (size_t k = 0; k < b.pus[p].lus.size(); ++k) {
      b.lu_pu[static_cast<size_t>(b.pus[p].lus[k])] = static_cast<int>(p);
      b.lu_slot[static_cast<size_t>(b.pus[p].lus[k])] = static_cast<int>(k);
    }
  }
  b.pu_state.assign(b.pus.size(), 0);
  b.pu_pua.assign(b.pus.size(), kPuaNull);
  b.pu_seq.assign(b.pus.size(), 0);
  b.pu_serial.assign(b.pus.size(), 0);
  b.close_edge = cycle_;
  b.full_close = full;
  batches_[stream].push_back(b);
  batch_by_id_.clear();
  for (int s = 0; s < kNumStreams; ++s) {
    for (Batch& x : batches_[s]) batch_by_id_[x.id] = &x;
  }
  ++stats.batches[stream];
}

void Env::OnGrantRequest(int stream) {
  ++stats.pb_requests[stream];
  const bool repl = g_sample.pb_repl[stream];
  if (repl) {
    ++stats.replacements[stream];
    if (!repl_owed_[stream] && !g_sample.bad_event) {
      Fail(Fmt("stream %d asks for a replacement without a program failure", stream));
    }
  }
  grants_.push_back(
      {cycle_ + static_cast<uint64_t>(Range(knobs.grant_delay_min, knobs.grant_delay_max)), stream, repl});
  if (++grant_waiting_[stream] > 1) Fail(Fmt("stream %d has two PB requests outstanding", stream));
}

void Env::OnGrant() {
  PbModel p;
  p.pbn = gnt_pbn_;
  p.serial = gnt_serial_;
  p.stream = gnt_stream_;
  pbs_[p.pbn] = p;
  stream_pbs_[gnt_stream_].push_back(p.pbn);
  int usable = 0;
  for (uint64_t pbn : stream_pbs_[gnt_stream_]) {
    usable += (pbs_[pbn].bad || pbs_[pbn].units >= kUnitsPerPb - kOutputSlack) ? 0 : 1;
  }
  if (usable > 2) Fail(Fmt("stream %d holds more than two PBs", gnt_stream_));
  --grant_waiting_[gnt_stream_];
  if (gnt_stream_ == kScrub) scrub_lost_ = false;
  ++grants_taken_[gnt_stream_];
  repl_owed_[gnt_stream_] = false;
  ++next_pbn_;
  next_serial_ += 3;
}

void Env::OnCommand() {
  const uint32_t* w = g_sample.cmd_bits;
  const int id = static_cast<int>(GetBits(w, cmdbit::kId, 8));
  const int op = static_cast<int>(GetBits(w, cmdbit::kOp, 3));
  const uint64_t pua = GetBits(w, cmdbit::kPua, 40);
  const uint64_t dram = GetBits(w, cmdbit::kDram, 40);
  const int o = cmdbit::kOob;
  const int stream = static_cast<int>(GetBits(w, o + oobbit::kStream, 2));
  const uint64_t ts = GetBits(w, o + oobbit::kTimestamp, 28);
  const uint64_t seq = GetBits(w, o + oobbit::kSeq, kSeqW);
  const uint64_t first_seq = GetBits(w, o + oobbit::kFirstSeq, kSeqW);
  const uint64_t serial = GetBits(w, o + oobbit::kSerial, kSerialW);
  const int count = static_cast<int>(GetBits(w, o + oobbit::kCount, 4));
  const int end = static_cast<int>(GetBits(w, o + oobbit::kEnd, 13));
  const int tag = id & 63;
  ++stats.programs;
  if (stats.first_program_edge == 0) stats.first_program_edge = cycle_;

  if (op != kFlashProgram || (id >> 6) != 0 || dram != 0) {
    Fail(Fmt("program command with op %d, id 0x%x, dram_addr 0x%llx", op, id, static_cast<unsigned long long>(dram)));
  }
  if (flash_.count(tag) != 0) Fail(Fmt("local tag %d reused while outstanding", tag));
  if (seq != next_seq_) {
    Fail(Fmt("sequence number %llu, expected %llu", static_cast<unsigned long long>(seq),
             static_cast<unsigned long long>(next_seq_)));
  }
  next_seq_ = (seq + 1) & SeqMask();
  const uint64_t now = Timestamp();
  // Stamped when taken from the stream, behind at most one other command
  const uint64_t earliest = (prev_cmd_edge_ / 4) & 0xfffffff;
  if (ts > now || ts + 1 < earliest) {
    Fail(Fmt("timestamp %llu outside [%llu, %llu]", static_cast<unsigned long long>(ts),
             static_cast<unsigned long long>(earliest), static_cast<unsigned long long>(now)));
  }
  prev_cmd_edge_ = last_cmd_edge_;
  last_cmd_edge_ = cycle_;
  if (stream < 0 || stream >= kNumStreams) {
    Fail(Fmt("program with stream %d", stream));
    return;
  }
  ++stats.stream_programs[stream];

  // Unit order within the stream's PBs
  const uint64_t pbn = pua >> 10;
  const int unit = static_cast<int>(pua & 1023);
  auto& held = stream_pbs_[stream];
  while (!held.empty()) {
    PbModel& p = pbs_[held.front()];
    if (p.units == kUnitsPerPb || (p.bad && p.pbn != pbn)) {
      p.left = true;
      held.pop_front();
    } else {
      break;
    }
  }
  if (held.empty() || held.front() != pbn) {
    Fail(Fmt("stream %d programs PB %llu, which is not its open PB", stream, static_cast<unsigned long long>(pbn)));
  } else {
    PbModel& p = pbs_[pbn];
    if (unit != p.units) Fail(Fmt("PB %llu: unit %d programmed, expected %d", static_cast<unsigned long long>(pbn), unit, p.units));
    if (unit == 1 && p.in_flight != 0) {
      Fail(Fmt("PB %llu: unit 1 programmed before unit 0 completed", static_cast<unsigned long long>(pbn)));
    }
    if (p.bad && p.taken && p.grace-- <= 0) {
      Fail(Fmt("PB %llu programmed after its failure", static_cast<unsigned long long>(pbn)));
    }
    if (serial != p.serial) {
      Fail(Fmt("open serial %llu, expected %llu", static_cast<unsigned long long>(serial),
               static_cast<unsigned long long>(p.serial)));
    }
    p.units = unit + 1;
    ++p.in_flight;
  }

  // Which PU: a retry of a failed one, else the next in batch order
  Batch* batch = nullptr;
  int pu = -1;
  const uint64_t lpn0 = GetBits(w, o + oobbit::kSlots + oobbit::kLpn, 40);
  for (Batch& b : batches_[stream]) {
    for (size_t p = 0; p < b.pus.size() && !batch; ++p) {
      if (b.pu_state[p] == 3 && b.lus[static_cast<size_t>(b.pus[p].lus[0])].lpn == lpn0) {
        batch = &b;
        pu = static_cast<int>(p);
        ++stats.retries;
      }
    }
  }
  if (!batch) {
    for (Batch& b : batches_[stream]) {
      if (b.next_first < static_cast<int>(b.pus.size())) {
        batch = &b;
        pu = b.next_first++;
        break;
      }
    }
  }
  if (!batch) {
    Fail(Fmt("stream %d programs a PU that no closed batch holds (first LPN 0x%llx)", stream,
             static_cast<unsigned long long>(lpn0)));
    return;
  }
  const PuPlan& plan = batch->pus[static_cast<size_t>(pu)];
  const int state = batch->pu_state[static_cast<size_t>(pu)];
  if (state == 1 || state == 2) {
    Fail("PU programmed twice");
  }
  if (state == 4) Fail("dropped scrub PU programmed again");

  // The first program of a PU leaves its sequence number and serial for the
  // snapshot, and a retry carries that sequence number as first_seq
  if (state == 0) {
    batch->pu_seq[static_cast<size_t>(pu)] = seq;
    batch->pu_serial[static_cast<size_t>(pu)] = serial;
  }
  const uint64_t want_first = batch->pu_seq[static_cast<size_t>(pu)];
  if (first_seq != want_first) {
    Fail(Fmt("batch %d PU %d: first_seq %llu, expected %llu", batch->id, pu,
             static_cast<unsigned long long>(first_seq), static_cast<unsigned long long>(want_first)));
  }
  batch->pu_state[static_cast<size_t>(pu)] = 1;

  // OOB record and host tags
  if (count != static_cast<int>(plan.lus.size())) {
    Fail(Fmt("batch %d PU %d: count %d, expected %zu", batch->id, pu, count, plan.lus.size()));
  }
  if (end != plan.end) Fail(Fmt("batch %d PU %d: end offset %d, expected %d", batch->id, pu, end, plan.end));
  for (int i = 0; i < 8; ++i) {
    const int sb = o + oobbit::kSlots + i * oobbit::kSlotW;
    const uint64_t lpn = GetBits(w, sb + oobbit::kLpn, 40);
    const int offset = static_cast<int>(GetBits(w, sb + oobbit::kOffset, 12));
    const uint64_t src_pua = GetBits(w, sb + oobbit::kSrcPua, 40);
    const int src_slot = static_cast<int>(GetBits(w, sb + oobbit::kSrcSlot, 3));
    const int host_tag = static_cast<int>(GetBits(w, cmdbit::kHostTag + 6 * i, 6));
    if (i >= static_cast<int>(plan.lus.size())) {
      if (lpn || offset || src_pua || src_slot || host_tag) Fail(Fmt("slot %d above count is not zero", i));
      continue;
    }
    const Lu& lu = batch->lus[static_cast<size_t>(plan.lus[static_cast<size_t>(i)])];
    const uint64_t want_src = (stream == kHost) ? kPuaNull : lu.src_pua;
    const int want_src_slot = (stream == kHost) ? 0 : lu.src_slot;
    const int want_tag = (stream == kHost) ? lu.tag : 0;
    if (lpn != lu.lpn || offset != plan.offsets[static_cast<size_t>(i)] || src_pua != want_src ||
        src_slot != want_src_slot || host_tag != want_tag) {
      Fail(Fmt("batch %d PU %d slot %d: lpn 0x%llx off %d src 0x%llx/%d tag %d, expected 0x%llx off %d src "
               "0x%llx/%d tag %d",
               batch->id, pu, i, static_cast<unsigned long long>(lpn), offset,
               static_cast<unsigned long long>(src_pua), src_slot, host_tag, static_cast<unsigned long long>(lu.lpn),
               plan.offsets[static_cast<size_t>(i)], static_cast<unsigned long long>(want_src), want_src_slot,
               want_tag));
    }
  }

  Program prog;
  prog.stream = stream;
  prog.batch = batch->id;
  prog.pu = pu;
  prog.pua = pua;
  prog.local_tag = tag;
  prog.due = cycle_ + static_cast<uint64_t>(Range(knobs.cpl_delay_min, knobs.cpl_delay_max));
  flash_[tag] = prog;
}

void Env::OnCompletion() {
  cpl_valid_ = false;
  stats.last_completion_edge = cycle_;
  auto it = flash_.find(cpl_tag_);
  if (it == flash_.end()) {
    Fail("completion for a tag the bench did not issue");
    return;
  }
  const Program prog = it->second;
  flash_.erase(it);
  const uint64_t pbn = prog.pua >> 10;
  PbModel& p = pbs_[pbn];
  --p.in_flight;
  auto bit = batch_by_id_.find(prog.batch);
  if (bit == batch_by_id_.end()) {
    Fail("completion for a batch the model dropped");
    return;
  }
  Batch& b = *bit->second;
  const size_t pu = static_cast<size_t>(prog.pu);
  if (!cpl_fail_) {
    b.pu_state[pu] = 2;
    b.pu_pua[pu] = prog.pua;
    ++b.done;
    expect_ops_[prog.stream].push_back({kBlkProgrammed, pbn});
    expect_counts_[prog.stream].push_back(static_cast<int>(b.pus[pu].lus.size()));
  } else if (prog.stream == kScrub) {
    scrub_lost_ = true;
    b.pu_state[pu] = 4;
    ++b.done;
    ++stats.failures;
    failed_pbns_.push_back(pbn);
    if (!p.bad) {
      p.bad = true;
      expect_ops_[prog.stream].push_back({kBlkBad, pbn});
      expect_counts_[prog.stream].push_back(0);
    }
  } else {
    b.pu_state[pu] = 3;
    ++stats.failures;
    failed_pbns_.push_back(pbn);
    if (!p.bad) {
      p.bad = true;
      expect_ops_[prog.stream].push_back({kBlkBad, pbn});
      expect_counts_[prog.stream].push_back(0);
    }
  }
}

void Env::OnBlockOp() {
  const uint32_t* w = g_sample.blk_bits;
  const int count = static_cast<int>(GetBits(w, blkbit::kCount, 14));
  const uint64_t pbn = GetBits(w, blkbit::kPbn, 30);
  const int op = static_cast<int>(GetBits(w, blkbit::kOp, 4));
  const uint64_t serial = GetBits(w, blkbit::kSerial, kSerialW);
  if (serial != 0) Fail(Fmt("block-table op %d with serial %llu", op, static_cast<unsigned long long>(serial)));
  auto it = pbs_.find(pbn);
  if (it == pbs_.end()) {
    Fail(Fmt("block-table op %d for PB %llu, never granted", op, static_cast<unsigned long long>(pbn)));
    return;
  }
  PbModel& p = it->second;
  if (op == kBlkClose) {
    ++stats.pb_closes;
    if (p.closed) Fail(Fmt("PB %llu closed twice", static_cast<unsigned long long>(pbn)));
    if (p.units != kUnitsPerPb && !p.bad) {
      Fail(Fmt("PB %llu closed after %d units", static_cast<unsigned long long>(pbn), p.units));
    }
    if (p.in_flight != 0) {
      Fail(Fmt("PB %llu closed with %d programs in flight", static_cast<unsigned long long>(pbn), p.in_flight));
    }
    for (const auto& e : expect_ops_[p.stream]) {
      if (e.second == pbn) Fail(Fmt("PB %llu closed ahead of its own operations", static_cast<unsigned long long>(pbn)));
    }
    p.closed = true;
    return;
  }
  auto& q = expect_ops_[p.stream];
  if (q.empty()) {
    Fail(Fmt("unexpected block-table op %d for PB %llu", op, static_cast<unsigned long long>(pbn)));
    return;
  }
  const int want_count = expect_counts_[p.stream].front();
  if (q.front().first != op || q.front().second != pbn || (op == kBlkProgrammed && count != want_count)) {
    Fail(Fmt("block-table op %d PB %llu count %d, expected op %d PB %llu count %d", op,
             static_cast<unsigned long long>(pbn), count, q.front().first,
             static_cast<unsigned long long>(q.front().second), want_count));
  }
  if (op == kBlkBad) ++stats.bad_ops;
  q.pop_front();
  expect_counts_[p.stream].pop_front();
}

void Env::OnUpdate() {
  const uint32_t* w = g_sample.upd_bits;
  const int stream = static_cast<int>(GetBits(w, updbit::kStream, 2));
  const bool last = GetBits(w, updbit::kLast, 1);
  const int tag = static_cast<int>(GetBits(w, updbit::kTag, 6));
  const uint64_t lpn = GetBits(w, updbit::kLpn, 40);
  const uint64_t pua = GetBits(w, updbit::kPua, 40);
  const int slot = static_cast<int>(GetBits(w, updbit::kSlot, 3));
  const uint64_t src_pua = GetBits(w, updbit::kSrcPua, 40);
  const int src_slot = static_cast<int>(GetBits(w, updbit::kSrcSlot, 3));
  const uint32_t dir = static_cast<uint32_t>(GetBits(w, updbit::kDir, 32));
  ++stats.beats;
  if (stats.first_beat_edge == 0) stats.first_beat_edge = cycle_;

  if (stream < 0 || stream >= kNumStreams) {
    Fail(Fmt("group beat with stream %d", stream));
    return;
  }
  if (group_stream_ >= 0 && group_stream_ != stream) Fail("LB groups of two streams interleave");
  group_stream_ = last ? -1 : stream;
  if (stream == kScrub) SkipDroppedScrub(true);
  if (batches_[stream].empty()) {
    Fail(Fmt("stream %d sends a group beat with no closed batch", stream));
    return;
  }
  Batch& b = batches_[stream].front();
  if (stream == kScrub) {
    for (size_t pu = 0; pu < b.pus.size(); ++pu) {
      if (b.pu_state[pu] == 1) Fail(Fmt("batch %d sent with PU %zu in flight", b.id, pu));
    }
  } else if (b.done != static_cast<int>(b.pus.size())) {
    Fail(Fmt("batch %d sent before all its programs completed (%d of %zu)", b.id, b.done, b.pus.size()));
  }
  const size_t i = b.out_pos++;
  const Lu& lu = b.lus[i];
  const uint64_t want_pua = b.pu_pua[static_cast<size_t>(b.lu_pu[i])];
  const int want_tag = (stream == kHost) ? lu.tag : 0;
  const uint64_t want_src = (stream == kHost) ? kPuaNull : lu.src_pua;
  const int want_src_slot = (stream == kHost) ? 0 : lu.src_slot;
  const uint32_t want_dir = (stream == kScrub) ? lu.dir : 0;
  bool want_last = b.last[i];
  if (stream == kScrub) {
    // The last LU sent of a group carries last when the rest of it was dropped
    want_last = true;
    for (size_t j = i + 1; j < b.lus.size() && want_last; ++j) {
      if (b.last[j - 1]) break;
      if (b.pu_state[static_cast<size_t>(b.lu_pu[j])] == 2) want_last = false;
    }
  }
  if (lpn != lu.lpn || pua != want_pua || slot != b.lu_slot[i] || last != want_last || tag != want_tag ||
      src_pua != want_src || src_slot != want_src_slot || dir != want_dir) {
    Fail(Fmt("batch %d beat %zu: lpn 0x%llx pua 0x%llx/%d last %d tag %d src 0x%llx/%d dir 0x%x, expected lpn "
             "0x%llx pua 0x%llx/%d last %d tag %d src 0x%llx/%d dir 0x%x",
             b.id, i, static_cast<unsigned long long>(lpn), static_cast<unsigned long long>(pua), slot, last, tag,
             static_cast<unsigned long long>(src_pua), src_slot, dir, static_cast<unsigned long long>(lu.lpn),
             static_cast<unsigned long long>(want_pua), b.lu_slot[i], static_cast<int>(want_last), want_tag,
             static_cast<unsigned long long>(want_src), want_src_slot, want_dir));
  }
  live_lpns_[stream].erase(lu.lpn);
  if (stream == kScrub) {
    SkipDroppedScrub(true);
    return;
  }
  if (b.out_pos == b.lus.size()) {
    batches_[stream].pop_front();
    batch_by_id_.clear();
    for (int s = 0; s < kNumStreams; ++s) {
      for (Batch& x : batches_[s]) batch_by_id_[x.id] = &x;
    }
  }
}


// ---------------------------------------------------------------------------
// Scrub stream and checkpoint
// ---------------------------------------------------------------------------

// A scrub LU is pending from its transfer until its batch has left on the
// update port (a batch leaves the list with its last beat)
bool Env::ModelScrubPending() const {
  if (!pending_[kScrub].empty()) return true;
  // LUs of a PU that failed or has no PB to program into are dropped and never
  // leave, so only the others count
  const bool no_pb = scrub_lost_ && ModelScrubSpare() == 0;
  for (const Batch& b : batches_[kScrub]) {
    for (size_t i = b.out_pos; i < b.lus.size(); ++i) {
      const int state = b.pu_state[static_cast<size_t>(b.lu_pu[i])];
      if (state == 1 || state == 2 || (state == 0 && !no_pb)) return true;
    }
  }
  return false;
}

// Scrub LUs at the output position whose PU was dropped, after a failure or
// for want of a PB, are left out. A PU never programmed counts as dropped only
// once final says that the batch can program nothing more. Once a PU was
// dropped without a program, no later PU of its batch may have been
// programmed.
void Env::SkipDroppedScrub(bool final) {
  auto& q = batches_[kScrub];
  while (!q.empty()) {
    // The output reads a batch only once every PU of it is final
    Batch& b = q.front();
    bool open = false;
    for (size_t pu = 0; pu < b.pus.size(); ++pu) {
      open = open || b.pu_state[pu] == 1 || (b.pu_state[pu] == 0 && !final);
    }
    if (open) return;
    while (b.out_pos < b.lus.size()) {
      const size_t pu = static_cast<size_t>(b.lu_pu[b.out_pos]);
      const int state = b.pu_state[pu];
      if (state == 2 || (state == 0 && !final)) return;
      if (state == 0) {
        for (size_t later = pu + 1; later < b.pus.size(); ++later) {
          if (b.pu_state[later] == 2) Fail(Fmt("batch %d PU %zu dropped ahead of a programmed PU", b.id, pu));
        }
      }
      live_lpns_[kScrub].erase(b.lus[b.out_pos].lpn);
      ++stats.scrub_dropped_lus;
      ++b.out_pos;
    }
    q.pop_front();
    batch_by_id_.clear();
    for (int s = 0; s < kNumStreams; ++s) {
      for (Batch& x : batches_[s]) batch_by_id_[x.id] = &x;
    }
  }
}

// PBs the scrub stream can still program: not full, and not bad once the
// packer has taken the failure
int Env::ModelScrubSpare() const {
  int usable = 0;
  for (uint64_t pbn : stream_pbs_[kScrub]) {
    const PbModel& p = pbs_.at(pbn);
    if (p.units < kUnitsPerPb && !(p.bad && p.taken)) ++usable;
  }
  return usable;
}

void Env::CheckScrub() {
  const bool model = ModelScrubPending();
  const bool pending = top_->scrub_pending_o;
  if (pending) ++stats.pending_cycles;
  if (model && !pending) Fail("scrub_pending_o low while a scrub LU has not left on the update port");
  if (model) {
    pending_low_since_ = cycle_ + 1;
  } else if (pending && knobs.pending_lag >= 0 && cycle_ >= pending_low_since_ + static_cast<uint64_t>(knobs.pending_lag)) {
    Fail(Fmt("scrub_pending_o high %llu cycles after the last scrub batch left",
             static_cast<unsigned long long>(cycle_ - pending_low_since_)));
  }

  const int usable = ModelScrubSpare();
  const bool room = top_->scrub_room_o;
  if (room) ++stats.room_cycles;
  if (room && usable < 2) Fail(Fmt("scrub_room_o high while the scrub stream holds %d usable PBs", usable));
  if (knobs.room_exact && !room && usable >= 2) Fail("scrub_room_o low while the scrub stream holds a spare");
}

// While hold_i is high: at most the two programs already in the output and skid
// registers leave after the cycle that raised it, and no new LB group is offered
void Env::CheckHold(bool cmd, bool upd) {
  if (hold_ && !prev_hold_) {
    hold_since_ = cycle_;
    cmds_in_hold_ = 0;
    quiet_in_hold_ = false;
    ++stats.holds;
  }
  if (hold_) ++stats.hold_cycles;
  if (hold_ && cycle_ > hold_since_ && cmd && ++cmds_in_hold_ > 2) {
    Fail(Fmt("program %d issued during a hold", cmds_in_hold_));
  }
  const bool upd_valid = top_->upd_lu_valid_o;
  const bool offered = upd_valid && (!prev_upd_valid_ || prev_upd_taken_);
  if (offered && group_stream_ < 0 && prev_hold_) Fail("a new LB group offered during a hold");
  prev_upd_valid_ = upd_valid;
  prev_upd_taken_ = upd;
  if (!hold_ && prev_hold_) {
    const uint64_t length = cycle_ - hold_since_;
    if (length >= static_cast<uint64_t>(knobs.hold_live) && !quiet_in_hold_) {
      Fail(Fmt("a hold of %llu cycles never reached the quiet point", static_cast<unsigned long long>(length)));
    }
  }
}

Start Env::ModelStart(int stream, std::vector<uint64_t>* also) const {
  Start start;
  for (const Batch& b : batches_[stream]) {
    if (b.next_first == 0) continue;
    const size_t i = b.out_pos;
    const size_t pu = static_cast<size_t>(b.lu_pu[i]);
    start.valid = true;
    start.serial = b.pu_serial[pu];
    start.seq = b.pu_seq[pu];
    start.slot = b.lu_slot[i];
    return start;
  }

  // No batch with a program out: the next unit, in the oldest PB still held. A
  // failed PB may still take a program waiting in the stream, so its serial is
  // accepted too.
  start.seq = next_seq_;
  for (uint64_t pbn : stream_pbs_[stream]) {
    const PbModel& p = pbs_.at(pbn);
    if (p.units >= kUnitsPerPb) continue;
    if (p.bad) {
      also->push_back(p.serial);
      continue;
    }
    start.valid = true;
    start.serial = p.serial;
    break;
  }
  return start;
}

bool Env::ModelOldestUnit(int stream, uint64_t* seq) const {
  for (const Batch& b : batches_[stream]) {
    if (b.next_first == 0) continue;
    bool found = false;
    for (size_t i = b.out_pos; i < b.lus.size(); ++i) {
      const size_t pu = static_cast<size_t>(b.lu_pu[i]);
      if (b.pu_state[pu] == 0) continue;
      if (!found || b.pu_seq[pu] < *seq) *seq = b.pu_seq[pu];
      found = true;
    }
    return found;
  }
  return false;
}

Start Env::SnapshotStart(int stream) const {
  const uint32_t* w = &top_->snapshot_o[0];
  const int base = snapbit::kStart + stream * snapbit::kStartW;
  Start start;
  start.valid = GetBits(w, base + snapbit::kValid, 1);
  start.serial = GetBits(w, base + snapbit::kSerial, kSerialW);
  start.seq = GetBits(w, base + snapbit::kSeq, kSeqW);
  start.slot = static_cast<int>(GetBits(w, base + snapbit::kSlot, 3));
  return start;
}

uint64_t Env::SnapshotSeqNext() const {
  return GetBits(&top_->snapshot_o[0], snapbit::kSeqNext, kSeqW);
}

// At the quiet point nothing is out at the flash, no group is under way, no
// block-table operation waits or is due, and the snapshot matches the model
void Env::CheckQuiet() {
  const bool quiet = top_->quiet_o;
  const bool rise = quiet && !was_quiet_;
  was_quiet_ = quiet;
  if (!quiet) return;
  ++stats.quiet_cycles;
  if (rise) ++stats.quiet_points;
  if (prev_hold_) quiet_in_hold_ = true;

  if (!prev_hold_) Fail("quiet_o high without hold_i in the cycle before");
  if (!flash_.empty()) Fail(Fmt("quiet_o high with %zu programs at the flash", flash_.size()));
  if (top_->flash_cmd_valid_o) Fail("quiet_o high with a program offered");
  if (group_stream_ >= 0 || top_->upd_lu_valid_o) Fail("quiet_o high with an LB group under way");
  if (top_->blk_op_valid_o) Fail("quiet_o high with a block-table operation offered");
  for (int s = 0; s < kNumStreams; ++s) {
    if (!expect_ops_[s].empty()) Fail(Fmt("quiet_o high with stream %d owing block-table operations", s));
  }
  for (const auto& [pbn, p] : pbs_) {
    if (p.units == kUnitsPerPb && p.in_flight == 0 && !p.closed) {
      Fail(Fmt("quiet_o high while full PB %llu waits for its BlkClose", static_cast<unsigned long long>(pbn)));
    }
  }

  // At a quiet point the output has read past every failed scrub LU of a
  // batch whose programs all completed. Drops for want of a PB wait out the
  // hold.
  SkipDroppedScrub(false);
  const uint64_t seq_next = SnapshotSeqNext();
  if (seq_next != next_seq_) {
    Fail(Fmt("snapshot seq_next %llu, expected %llu", static_cast<unsigned long long>(seq_next),
             static_cast<unsigned long long>(next_seq_)));
  }
  for (int s = 0; s < kNumStreams; ++s) {
    std::vector<uint64_t> also;
    const Start want = ModelStart(s, &also);
    const Start got = SnapshotStart(s);
    bool ok = got.valid == want.valid;
    if (ok && want.valid) ok = got.serial == want.serial && got.seq == want.seq && got.slot == want.slot;
    if (!ok && got.valid && got.seq == next_seq_ && got.slot == 0 &&
        std::find(also.begin(), also.end(), got.serial) != also.end()) {
      ok = true;
    }
    if (!ok) {
      Fail(Fmt("snapshot start[%d] valid %d serial %llu seq %llu slot %d, expected valid %d serial %llu seq %llu slot %d",
               s, got.valid, static_cast<unsigned long long>(got.serial), static_cast<unsigned long long>(got.seq),
               got.slot, want.valid, static_cast<unsigned long long>(want.serial),
               static_cast<unsigned long long>(want.seq), want.slot));
    }
    if (rise) {
      bool bank = false;
      for (const Batch& b : batches_[s]) bank = bank || b.next_first > 0;
      ++(bank ? stats.snapshot_banks : stats.snapshot_fallbacks);
    }
  }
}

}  // namespace packer
