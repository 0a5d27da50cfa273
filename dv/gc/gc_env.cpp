// GC testbench models and checks
#include "gc_env.h"

#include <algorithm>
#include <cstdio>

#include "Vthb_gc_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace gc {

namespace {

// Field positions, from the interface document's layouts
namespace cmdbit {
constexpr int kId = 0, kOp = 8, kPua = 11;
}
namespace cplbit {
constexpr int kId = 0, kStatus = 8, kOob = 11;
}
// SeqW and SerialW of the package
constexpr int kSeqW = 64, kSerialW = 64;
namespace oobbit {
constexpr int kSeq = 30, kSerial = kSeq + 2 * kSeqW, kCount = kSerial + kSerialW, kEnd = kCount + 4,
              kSlots = kEnd + 13, kSlotW = 95;
constexpr int kSrcSlot = 0, kSrcPua = 3, kOffset = 43, kLpn = 55;
}
namespace relocbit {
constexpr int kDir = 0, kSrcSlot = 32, kSrcPua = 35, kSize = 75, kLpn = 88, kLbLast = 128;
}

constexpr int kOpReadOob = 0, kOpErase = 4;
constexpr int kFlashOk = 0, kFlashErased = 1, kFlashEraseFail = 3, kFlashUncorrectable = 4;
constexpr int kRspOk = 0, kRspUnmapped = 1, kRspErrMem = 5;
constexpr int kBlkClose = 3, kBlkBad = 4, kBlkErased = 5, kBlkAside = 9;
constexpr size_t kAsideDepth = 32, kAsideBatch = 16;
constexpr unsigned kAsideFailLimit = 8;
constexpr int kClientGc = 1;
constexpr int kCplWords = (cplbit::kOob + oobbit::kSlots + 8 * oobbit::kSlotW + 31) / 32;
constexpr int kVictimWords = (58 + kSerialW + 31) / 32;

uint64_t GetBits(const uint32_t* w, int lo, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    const int b = lo + i;
    v |= static_cast<uint64_t>((w[b / 32] >> (b % 32)) & 1u) << i;
  }
  return v;
}

void SetBits(uint32_t* w, int lo, int width, uint64_t v) {
  for (int i = 0; i < width; ++i) {
    const int b = lo + i;
    const uint32_t mask = 1u << (b % 32);
    if ((v >> i) & 1u) {
      w[b / 32] |= mask;
    } else {
      w[b / 32] &= ~mask;
    }
  }
}

}  // namespace

Env::Env(int argc, char** argv, uint64_t seed, const Knobs& k)
    : knobs(k), context_(new VerilatedContext), rng_(seed * 0x9e3779b97f4a7c15ull + 11) {
  context_->commandArgs(argc, argv);
  context_->randReset(2);
  top_.reset(new Vthb_gc_tb(context_.get()));
  // A falling reset edge, so the asynchronous resets act from the first cycle
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  top_->rst_ni = 0;
  top_->eval();
  tag_out_.assign(64, false);
  id_out_.assign(64, false);
  tag_state_.assign(kTags, 0);
  tag_time_.assign(kTags, 0);
  release_count_.assign(kTags, 0);
  cpl_words_.assign(kCplWords, 0);
}

Env::~Env() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

double Env::Uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
int Env::Range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }

void Env::Error(const std::string& what) {
  if (errors_ < 20) printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
  ++errors_;
}

bool Env::busy() const { return top_->busy_o; }
bool Env::clk_en() const { return top_->clk_en_o; }

Victim* Env::current() { return current_ >= 0 ? &victims_[current_] : nullptr; }

// Directory

void Env::SetMap(uint64_t lpn, const Loc* loc) {
  auto old = map_.find(lpn);
  if (old != map_.end()) {
    const uint32_t pb = PbOf(old->second.pua);
    if (--curpgs_[pb] == 0) {
      for (auto& v : victims_) {
        if (v.pbn != pb) continue;
        v.resolved = true;
        v.fence.clear();
        for (int t = 0; t < kTags; ++t) {
          if (tag_state_[t] == 1) v.fence.emplace_back(t, release_count_[t]);
        }
      }
    }
    map_.erase(old);
  }
  if (loc) {
    map_[lpn] = *loc;
    ++curpgs_[PbOf(loc->pua)];
  }
}

int Env::AddVictim(uint32_t pbn, uint64_t serial) {
  Victim v;
  v.pbn = pbn;
  v.serial = serial;
  v.units.resize(kUnits);
  std::vector<uint64_t> lpns;
  const int index = static_cast<int>(victims_.size());
  victims_.push_back(v);
  Victim& victim = victims_.back();
  const int programmed = Uniform() < knobs.p_short ? Range(1, kUnits - 1) : kUnits;
  for (int u = 0; u < kUnits; ++u) {
    Unit& unit = victim.units[u];
    if (u >= programmed || Uniform() < knobs.p_erased) {
      unit.kind = 1;
      continue;
    }
    if (Uniform() < knobs.p_uncorrectable) {
      unit.kind = 2;
      victim.uncorrectable = true;
    }
    int count = 1;
    std::vector<int> sizes;
    if (Uniform() < knobs.p_single) {
      sizes.push_back(4096);
    } else {
      count = Range(1, 8);
      for (int i = 0; i < count; ++i) sizes.push_back(Range(16, 4096 / count));
    }
    int offset = 0;
    for (int i = 0; i < count; ++i) {
      uint64_t lpn;
      const bool dup = !lpns.empty() && Uniform() < knobs.p_dup;
      if (dup) {
        lpn = lpns[Range(0, static_cast<int>(lpns.size()) - 1)];
      } else {
        next_lpn_ += static_cast<uint64_t>(Range(1, 5000));
        lpn = next_lpn_ & ((1ull << 40) - 1);
        lpns.push_back(lpn);
      }
      unit.lus.push_back({lpn, offset, sizes[i]});
      offset += sizes[i];
      Loc loc{(static_cast<uint64_t>(pbn) << 10) | static_cast<uint64_t>(u), i};
      if (Uniform() < knobs.p_valid) {
        SetMap(lpn, &loc);
      } else if (!dup) {
        if (Uniform() < 0.5) {
          Loc other{(static_cast<uint64_t>(kDestPbn) << 10) + (next_dest_ / 8), static_cast<int>(next_dest_ % 8)};
          ++next_dest_;
          SetMap(lpn, &other);
        }
      }
    }
    unit.end = offset;
  }

  // Erased units count for nothing, uncorrectable ones were programmed
  for (int u = 0; u < kUnits; ++u) {
    if (victim.units[u].kind == 1) continue;
    victim.end_unit = u + 1;
    victim.maxpgs += static_cast<int>(victim.units[u].lus.size());
  }

  if (curpgs_[pbn] == 0) {
    victim.resolved = true;
    for (int t = 0; t < kTags; ++t) {
      if (tag_state_[t] == 1) victim.fence.emplace_back(t, release_count_[t]);
    }
  }
  victim_list_.push_back(index);
  return index;
}

// Clocking

void Env::Reset(int cycles) {
  in_reset_ = true;
  top_->rst_ni = 0;
  flash_pending_.clear();
  bg_pending_.clear();
  cpl_valid_ = false;
  rsp_valid_ = false;
  std::fill(tag_out_.begin(), tag_out_.end(), false);
  std::fill(id_out_.begin(), id_out_.end(), false);
  victim_rsp_delay_ = -1;
  pgs_rsp_delay_ = -1;
  pgs_req_prev_ = false;
  scan_event_seen_ = false;
  poll_answered_ = false;
  reads_out_ = 0;
  ckpt_state_ = 0;
  ckpt_again_ = false;
  hold_ = false;
  prev_hold_ = false;
  ckpt_done_ = false;
  ckpt_commit_ = false;
  ckpt_fail_ = false;
  asked_ = false;
  release_phase_ = false;
  take_ = false;
  take_next_ = false;
  prev_take_ = false;
  ckpt_off_cycles_ = 0;
  releasing_ = -1;
  // GC's set-aside list is lost with the reset
  for (const auto& entry : aside_) victims_[entry.second].taken = true;
  aside_.clear();
  prev_erase_valid_ = false;
  prev_blk_valid_ = false;
  erase_out_ = false;
  quiet_seen_ = false;
  fence_ack_ = false;
  ack_delay_ = -1;
  scrub_pending_ = false;
  pending_until_ = 0;
  prev_fence_ = false;
  // The block table offers the victim in hand again
  if (current_ >= 0) {
    Victim& v = victims_[current_];
    v.fence_raised = false;
    v.fence_acked = false;
    v.closes = 0;
    v.pending_low_after_close = false;
    if (!v.blk_op_seen) {
      if (v.erased) {
        Error("reset between an erase and its block-table operation is not modelled");
      }
      v.interrupted = true;
      victim_list_.push_front(current_);
    }
    current_ = -1;
  }
  for (int i = 0; i < cycles; ++i) Tick();
  in_reset_ = false;
  top_->rst_ni = 1;
  after_reset_ = 0;
}

void Env::Drive() {
  top_->enable_i = enable;
  top_->ckpt_on_i = ckpt_on;
  top_->pb_count_i = 1u << 29;
  top_->gc_needed_i = gc_needed;
  top_->host_stall_i = host_stall;
  top_->pool_dry_i = pool_dry;
  top_->lost_i = lost;
  top_->ckpt_commit_i = ckpt_commit_;
  top_->ckpt_fail_i = ckpt_fail_;
  top_->released_take_i = take_;
  top_->clear_i = 0;

  victim_ready_ = Uniform() < knobs.victim_ready;
  pgs_ready_ = Uniform() < knobs.pgs_ready;
  blk_ready_ = Uniform() < knobs.blk_ready;
  cmd_ready_ = Uniform() < knobs.cmd_ready;
  bg_ready_ = Uniform() < knobs.bg_ready;
  lu_ready_ = Uniform() < knobs.lu_ready;

  top_->victim_req_ready_i = victim_ready_;
  top_->victim_rsp_valid_i = 0;
  top_->victim_found_i = 0;
  for (int i = 0; i < kVictimWords; ++i) top_->victim_i[i] = 0;
  if (victim_rsp_delay_ == 0) {
    top_->victim_rsp_valid_i = 1;
    if (!victim_list_.empty()) {
      const int index = victim_list_.front();
      const Victim& v = victims_[index];
      top_->victim_found_i = 1;
      uint32_t w[kVictimWords] = {};
      SetBits(w, 0, kSerialW, v.serial);
      SetBits(w, kSerialW, 14, static_cast<uint64_t>(v.maxpgs));
      SetBits(w, kSerialW + 14, 14, static_cast<uint64_t>(curpgs_[v.pbn]));
      SetBits(w, kSerialW + 28, 30, v.pbn);
      for (int i = 0; i < kVictimWords; ++i) top_->victim_i[i] = w[i];
    }
  }

  top_->pgs_req_ready_i = pgs_ready_;
  top_->pgs_rsp_valid_i = pgs_rsp_delay_ == 0;
  top_->pgs_rsp_curpgs_i = static_cast<uint16_t>(pgs_rsp_delay_ == 0 ? curpgs_[pgs_pbn_] : 0);
  top_->blk_op_ready_i = blk_ready_;

  top_->flash_cmd_ready_i = cmd_ready_;
  top_->flash_cpl_valid_i = cpl_valid_;
  for (int i = 0; i < kCplWords; ++i) top_->flash_cpl_i[i] = cpl_words_[i];

  top_->bg_req_ready_i = bg_ready_;
  top_->bg_rsp_valid_i = rsp_valid_;
  top_->bg_rsp_i = rsp_word_;

  top_->fence_tags_i = fence_;
  top_->rel_fire_i = rel_fire_;
  top_->rel_tag_i = static_cast<uint8_t>(rel_tag_);

  top_->gc_lu_ready_i = lu_ready_;

  top_->hold_i = hold_;
  for (int stream = 0; stream < 3; ++stream) top_->erase_floor_i[stream] = floor[stream];
  top_->ckpt_done_i = ckpt_done_;
  top_->fence_ack_i = fence_ack_;
  top_->scrub_pending_i = scrub_pending_;
  // The packer model holds a relocation until the update engine applies it
  top_->drained_i = upd_queue_.empty() && !top_->gc_lu_valid_o;
}

// The erase bar as the checkpoint section states it
bool Env::Barred(const Victim& v) const {
  const unsigned stream = static_cast<unsigned>(v.serial >> (kSerialW - 2));
  const uint64_t count = (1ull << (kSerialW - 2)) - 1;
  if (stream >= 3) return false;
  return (v.serial & count) >= (floor[stream] & count);
}

void Env::Tick() {
  Drive();
  top_->clk_i = 0;
  top_->eval();
  Sample();
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  Settle();
}

void Env::Sample() {
  ++stats.cycles;
  if (top_->clk_en_o) ++stats.clk_en_cycles;
  if (top_->busy_o) ++stats.busy_cycles;
  if (in_reset_ || after_reset_ < 1) {
    const bool loud = top_->victim_req_valid_o || top_->pgs_req_valid_o || top_->blk_op_valid_o ||
                      top_->flash_cmd_valid_o || top_->flash_cpl_ready_o || top_->bg_req_valid_o ||
                      top_->bg_rsp_ready_o || top_->gc_lu_valid_o;
    if (loud) {
      first_cycle_quiet_ = false;
      Error("a valid or ready output is high in reset or the first cycle after it");
    }
    if (!in_reset_) ++after_reset_;
    if (in_reset_) return;
  }
  if (top_->other_event_o) Error("an event that GC does not raise was raised");
  if (top_->mem_err_o) ++stats.mem_err;
  if (top_->victim_done_o) ++stats.ev_victim_done;
  if (top_->relocated_o) ++stats.ev_relocated;
  if (top_->uncorrectable_o) ++stats.ev_uncorrectable;
  if (top_->mem_err_o != top_->uncorrectable_o) Error("mem_err and read_uncorrectable differ");

  SampleCkpt();
  SampleFence();
  SampleAside();

  stats.sum_reads_out += static_cast<uint64_t>(reads_out_);
  int lookups_out = 0;
  for (int i = 0; i < kGcIds; ++i) lookups_out += id_out_[i] ? 1 : 0;
  stats.sum_lookups_out += static_cast<uint64_t>(lookups_out);
  stats.max_reads_out = std::max(stats.max_reads_out, reads_out_);
  stats.max_lookups_out = std::max(stats.max_lookups_out, lookups_out);

  // Block table
  if (top_->victim_req_valid_o && victim_ready_) {
    if (victim_rsp_delay_ >= 0) Error("victim request while one is answered");
    if (reads_out_ != 0 || cpl_valid_) Error("victim request with OOB reads of the last victim outstanding");
    if (current_ >= 0) {
      Victim& v = victims_[current_];
      if (!v.blk_op_seen) {
        if (!v.uncorrectable && !v.abandoned) Error("victim " + std::to_string(v.pbn) + " given up without a cause");
        if (v.read_failed) Error("victim " + std::to_string(v.pbn) + " with an uncorrectable read not retired");
        if (v.scans > 0) CheckScan(v, true);
      }
      current_ = -1;
    }
    victim_rsp_delay_ = Range(knobs.victim_delay_min, knobs.victim_delay_max);
  }
  if (victim_rsp_delay_ == 0) {
    if (!victim_list_.empty()) {
      victim_answer_cycle_ = cycle_;
      first_read_due_ = true;
      current_ = victim_list_.front();
      victim_list_.pop_front();
      erase_status_ = -1;
      victims_[current_].low = !Barred(victims_[current_]);
    }
    victim_rsp_delay_ = -1;
  }
  if (top_->pgs_req_valid_o && !pgs_req_prev_) CheckPoll();
  pgs_req_prev_ = top_->pgs_req_valid_o;
  if (top_->pgs_rsp_valid_i && top_->pgs_rsp_curpgs_i == 0) zero_answer_cycle_ = cycle_;
  if (top_->pgs_rsp_valid_i) {
    poll_answered_ = true;
    poll_answer_cycle_ = cycle_;
  }
  if (top_->pgs_req_valid_o && pgs_ready_) {
    if (pgs_rsp_delay_ >= 0) Error("curpgs request while one is answered");
    pgs_pbn_ = top_->pgs_req_pbn_o;
    if (!current() || pgs_pbn_ != current()->pbn) Error("curpgs request for a PB that is not the victim");
    pgs_rsp_delay_ = Range(knobs.pgs_delay_min, knobs.pgs_delay_max);
  } else if (pgs_rsp_delay_ == 0) {
    pgs_rsp_delay_ = -1;
  }
  if (top_->blk_op_valid_o && blk_ready_) OnBlkOp();

  // Flash
  if (top_->flash_cmd_valid_o && first_read_due_) {
    stats.victim_to_read = cycle_ - victim_answer_cycle_;
    first_read_due_ = false;
  }
  if (top_->flash_cmd_valid_o && GetBits(&top_->flash_cmd_o[0], cmdbit::kOp, 3) == kOpErase) {
    stats.zero_to_erase = cycle_ - zero_answer_cycle_;
  }
  if (top_->flash_cmd_valid_o && cmd_ready_) {
    const uint32_t* w = &top_->flash_cmd_o[0];
    const int id = static_cast<int>(GetBits(w, cmdbit::kId, 8));
    const int op = static_cast<int>(GetBits(w, cmdbit::kOp, 3));
    const uint64_t pua = GetBits(w, cmdbit::kPua, 40);
    const int tag = id & 63;
    if ((id >> 6) != kClientGc) Error("command ID without the GC client number");
    if (tag_out_[tag]) Error("local tag " + std::to_string(tag) + " reused while outstanding");
    tag_out_[tag] = true;
    if (op == kOpReadOob) {
      OnRead(tag, pua);
    } else if (op == kOpErase) {
      OnErase(tag, pua);
    } else {
      Error("unexpected flash operation " + std::to_string(op));
    }
  }
  if (cpl_valid_ && top_->flash_cpl_ready_o) {
    if (cpl_op_ == kOpReadOob) ScanEvent();
    if (cpl_op_ == kOpReadOob && GetBits(cpl_words_.data(), cplbit::kStatus, 3) == kFlashUncorrectable) {
      ++stats.uncorrectable_cpls;
      Victim* v = current();
      if (v && !v->read_failed) v->fail_cycle = cycle_;
      if (v) v->read_failed = true;
    }
    if (cpl_op_ == kOpReadOob && hold_) ++stats.work_in_hold;
    if (cpl_op_ == kOpErase) {
      erase_out_ = false;
      if (current()) current()->erase_done = true;
    }
    tag_out_[cpl_tag_] = false;
    cpl_valid_ = false;
  }

  // Front end
  if (top_->bg_req_valid_o && bg_ready_) {
    const uint64_t word = top_->bg_req_o;
    const int id = static_cast<int>(word >> 40) & 63;
    const uint64_t lpn = word & ((1ull << 40) - 1);
    if (id >= kGcIds) Error("background id " + std::to_string(id) + " outside 0 to 7");
    if (id_out_[id]) Error("background id " + std::to_string(id) + " reused while outstanding");
    id_out_[id] = true;
    ++stats.lookups;
    if (hold_) ++stats.work_in_hold;
    bg_pending_.push_back({cycle_ + static_cast<uint64_t>(Range(knobs.bg_lat_min, knobs.bg_lat_max)), id, lpn, 0});
  }
  if (rsp_valid_ && top_->bg_rsp_ready_o) {
    ScanEvent();
    id_out_[rsp_id_] = false;
    rsp_valid_ = false;
  }

  // Packer
  if (top_->gc_lu_valid_o && lu_ready_) {
    OnReloc();
    if (hold_) ++stats.work_in_hold;
  }
}

// Checkpoint requests, the quiet point and the hold rules
void Env::SampleCkpt() {
  Victim* v = current();
  const bool erase_valid = top_->flash_cmd_valid_o && GetBits(&top_->flash_cmd_o[0], cmdbit::kOp, 3) == kOpErase;
  if (erase_valid && !prev_erase_valid_ && prev_hold_) Error("erase issued while hold was high");
  if (top_->blk_op_valid_o && !prev_blk_valid_ && prev_hold_) Error("block-table operation raised while hold was high");
  prev_erase_valid_ = erase_valid && !cmd_ready_;
  prev_blk_valid_ = top_->blk_op_valid_o && !blk_ready_;
  // quiet_o is registered, so it follows hold_i a cycle late
  const bool hold_before = prev_hold_;
  prev_hold_ = hold_;
  if (hold_) ++stats.hold_cycles;

  if (top_->quiet_o) {
    ++stats.quiet_cycles;
    if (!hold_before) Error("quiet_o without hold in the cycle before");
    if (erase_out_ || erase_valid) Error("quiet_o with an erase in flight");
    if (top_->blk_op_valid_o) Error("quiet_o with a block-table operation on the port");
    quiet_seen_ = true;
  } else if (ckpt_state_ == 3) {
    Error("quiet_o fell while hold was high");
  }

  if (quiet_seen_ && quiet_cycle_ == 0) quiet_cycle_ = cycle_;
  if (top_->ckpt_done_i) asked_ = false;
  if (top_->ckpt_req_o) {
    ++stats.ckpt_reqs;
    if (v) ++v->ckpt_reqs;
    size_t waiting = 0;
    for (const auto& entry : aside_) waiting += victims_[entry.second].released ? 0 : 1;
    if (!ckpt_on) Error("checkpoint request with checkpoints off");
    if (asked_) Error("second checkpoint request before a checkpoint ended");
    if (hold_before) Error("checkpoint request computed while hold was high");
    if (waiting == 0) Error("checkpoint request with no set-aside PB waiting");
    if (waiting < kAsideBatch && aside_.size() < kAsideDepth && !host_stall && !pool_dry) {
      Error("checkpoint request with " + std::to_string(waiting) + " set-aside PBs waiting, a list of " +
            std::to_string(aside_.size()) + ", no host waiting and PBs in the pool");
    }
    stats.max_batch = std::max<uint64_t>(stats.max_batch, waiting);
    asked_ = true;
    if (ckpt_state_ == 0) {
      ckpt_state_ = 1;
      ckpt_time_ = cycle_ + static_cast<uint64_t>(Range(knobs.ckpt_lat_min, knobs.ckpt_lat_max));
    } else {
      ckpt_again_ = true;
    }
  }
}

// The checkpoint release's takes of released PBs. A take pulses in the cycle
// after the release saw the offer, and the offer holds its PB until then.
// With checkpoints off every set-aside PB is released at once.
void Env::SampleAside() {
  if (!ckpt_on) {
    for (const auto& entry : aside_) victims_[entry.second].released = true;
  }
  if (prev_take_ && top_->released_valid_o) Error("PB offered again in the cycle after a take");
  if (take_) {
    if (!top_->released_valid_o) {
      Error("release took a PB with none offered");
    } else if (top_->released_pbn_o != take_pbn_) {
      Error("offer moved from PB " + std::to_string(take_pbn_) + " before its take");
    } else {
      const uint32_t pbn = top_->released_pbn_o;
      const auto found = aside_.find(pbn);
      if (found == aside_.end()) {
        Error("PB " + std::to_string(pbn) + " offered for release was never set aside");
      } else if (!victims_[found->second].released) {
        Error("PB " + std::to_string(pbn) + " offered for release before a checkpoint released it");
      } else {
        victims_[found->second].taken = true;
        aside_.erase(found);
        ++stats.aside_taken;
      }
    }
  }
  // CKPT_ON reaches the offer through two registers
  ckpt_off_cycles_ = ckpt_on ? 0 : ckpt_off_cycles_ + 1;
  if (top_->released_valid_o && ckpt_off_cycles_ > 2) Error("released PB offered with checkpoints off");
  prev_take_ = take_;

  // aside_o: set-aside PBs held, unless kAsideFailLimit checkpoints failed in
  // a row since the last commit. It follows the list two cycles late. With
  // checkpoints off GC keeps an entry until its own erase has been reported,
  // later than this model drops it, so the check is left out then.
  if (aside_.empty()) fails_in_row_ = 0;
  const bool hold = !aside_.empty() && fails_in_row_ < kAsideFailLimit;
  hold_history_ = ckpt_on ? ((hold_history_ << 1) | (hold ? 1u : 0u)) & 7u : 2u;
  if (hold_history_ == 7u && !top_->aside_o) {
    Error("aside_o low with " + std::to_string(aside_.size()) + " set-aside PBs and " + std::to_string(fails_in_row_) +
          " failed checkpoints in a row");
  }
  if (hold_history_ == 0u && top_->aside_o) Error("aside_o high with no set-aside PB held, or after too many failures");
  if (hold_history_ == 0u && !aside_.empty() && !top_->aside_o) ++stats.hold_dropped;

  // The PB just taken still shows until the end of the cycle
  if (top_->released_valid_o && !take_) {
    const auto found = aside_.find(top_->released_pbn_o);
    if (found == aside_.end() || !victims_[found->second].released) {
      Error("PB " + std::to_string(top_->released_pbn_o) + " offered that no checkpoint released");
    }
  }
}

// Scrub's side of the erase fence
void Env::SampleFence() {
  Victim* v = current();
  const bool fence = top_->fence_req_o;
  const uint32_t pbn = top_->fence_pbn_o;
  if (fence && !prev_fence_) {
    ++stats.fences;
    if (!v) {
      Error("fence request without a victim");
    } else {
      if (pbn != v->pbn) Error("fence names PB " + std::to_string(pbn) + ", victim is " + std::to_string(v->pbn));
      if (!v->resolved) Error("fence request before the victim resolved");
      for (const auto& held : v->fence) {
        if (release_count_[held.first] <= held.second) Error("fence request before the host tags were released");
      }
      if (v->fence_raised) Error("second fence request for one victim");
      v->fence_raised = true;
    }
    // Fixed knobs draw nothing, which keeps the older tests' random sequences
    ack_delay_ = knobs.ack_lat_min == knobs.ack_lat_max ? knobs.ack_lat_min : Range(knobs.ack_lat_min, knobs.ack_lat_max);
  }
  if (fence && prev_fence_ && pbn != prev_fence_pbn_) Error("fence PB changed while the fence was up");
  // With checkpoints on the fence drops when the victim goes to be set aside
  const bool fenced = v && v->closes == 1 && v->pending_low_after_close;
  if (!fence && prev_fence_ && (!v || !(v->erase_done || (ckpt_on && fenced)))) {
    Error("fence dropped before the erase completed");
  }
  if (fence) ++stats.fence_wait_cycles;

  if (v && v->closes > 0 && !top_->scrub_pending_i) v->pending_low_after_close = true;
  // A close outside the fence ends a scan, so that its last relocations are
  // programmed whatever the batch timeout
  if (top_->close_o && !fence) {
    ++stats.scan_closes;
    bool out = reads_out_ != 0 || top_->gc_lu_valid_o;
    for (int i = 0; i < kGcIds; ++i) out = out || id_out_[i];
    if (!v || v->scans == 0) Error("close_o outside the fence with no scan");
    if (out) Error("close_o outside the fence before the scan ended");
  } else if (top_->close_o) {
    ++stats.closes;
    if (!v || !v->fence_acked) {
      Error("close_o before the fence was acknowledged");
    } else if (++v->closes > 1) {
      Error("second close_o for one victim");
    }
    const int pending =
        knobs.pending_min == knobs.pending_max ? knobs.pending_min : Range(knobs.pending_min, knobs.pending_max);
    pending_until_ = cycle_ + 1 + static_cast<uint64_t>(pending);
  }
  if (v && fence && top_->fence_ack_i) v->fence_acked = true;

  // Acknowledge after the delay, drop with the request
  if (!fence) {
    fence_ack_ = false;
  } else if (ack_delay_ > 0) {
    --ack_delay_;
  } else {
    fence_ack_ = true;
  }
  prev_fence_ = fence;
  prev_fence_pbn_ = pbn;
}

void Env::Settle() {
  ++cycle_;
  if (victim_rsp_delay_ > 0) --victim_rsp_delay_;
  if (pgs_rsp_delay_ > 0) --pgs_rsp_delay_;
  if (in_reset_) return;

  // Checkpoint. Its end releases GC's set-aside PBs, and its release then
  // takes them one at a time as the checkpoint unit does.
  ckpt_done_ = false;
  ckpt_commit_ = false;
  ckpt_fail_ = false;
  // The offer drops only in the cycle after the take pulse, so the next look
  // is at least two cycles after a take is decided
  take_ = take_next_;
  take_next_ = false;
  if (release_phase_) {
    if (release_wait_ > 0) {
      --release_wait_;
    } else if (top_->released_valid_o) {
      take_next_ = true;
      take_pbn_ = top_->released_pbn_o;
      release_wait_ = Range(2, std::max(2, knobs.release_gap_max));
    } else {
      release_phase_ = false;
    }
  }
  if (ckpt_state_ == 0 && knobs.p_hold > 0.0 && Uniform() < knobs.p_hold) {
    ckpt_state_ = 1;
    ckpt_time_ = cycle_;
  }
  if (ckpt_state_ == 1 && cycle_ >= ckpt_time_ && !release_phase_) {
    ckpt_state_ = 2;
    hold_ = true;
    quiet_seen_ = false;
    quiet_cycle_ = 0;
    hold_start_ = cycle_;
  } else if (ckpt_state_ == 2 && quiet_seen_) {
    ckpt_state_ = 3;
    ckpt_time_ = cycle_ + static_cast<uint64_t>(Range(knobs.quiet_stay_min, knobs.quiet_stay_max));
  } else if (ckpt_state_ == 2 && cycle_ - hold_start_ == 200000) {
    Error("no quiet point 200000 cycles after hold rose");
  } else if (ckpt_state_ == 3 && cycle_ >= ckpt_time_) {
    hold_ = false;
    ckpt_done_ = true;
    ++stats.ckpts;
    const bool fail = knobs.p_ckpt_fail > 0.0 && Uniform() < knobs.p_ckpt_fail;
    ckpt_commit_ = !fail;
    ckpt_fail_ = fail;
    if (!fail) {
      for (int stream = 0; stream < 3; ++stream) floor[stream] = next_floor[stream];
      ++stats.commits;
      fails_in_row_ = 0;
    } else {
      ++stats.fails;
      fails_in_row_ = std::min(fails_in_row_ + 1, kAsideFailLimit);
    }
    for (const auto& entry : aside_) {
      Victim& a = victims_[entry.second];
      if (a.aside_cycle >= quiet_cycle_) {
        Error("PB " + std::to_string(a.pbn) + " set aside after the quiet point");
      } else if (!fail || a.low) {
        a.released = true;
      }
    }
    release_phase_ = true;
    release_wait_ = 2;
    ckpt_state_ = ckpt_again_ ? 1 : 0;
    ckpt_time_ = cycle_ + static_cast<uint64_t>(Range(knobs.ckpt_lat_min, knobs.ckpt_lat_max));
    ckpt_again_ = false;
  }

  // Scrub programs pending: after a close, and at random
  scrub_pending_ = cycle_ < pending_until_ || (knobs.p_pending > 0.0 && Uniform() < knobs.p_pending);

  // Completions leave in any order once due
  if (!cpl_valid_ && !flash_pending_.empty() && Uniform() >= knobs.cpl_gap) {
    std::vector<size_t> due;
    for (size_t i = 0; i < flash_pending_.size(); ++i) {
      if (flash_pending_[i].due <= cycle_) due.push_back(i);
    }
    if (!due.empty()) {
      const size_t pick = due[static_cast<size_t>(Range(0, static_cast<int>(due.size()) - 1))];
      const Pending p = flash_pending_[pick];
      flash_pending_.erase(flash_pending_.begin() + static_cast<long>(pick));
      std::fill(cpl_words_.begin(), cpl_words_.end(), 0);
      uint32_t* w = cpl_words_.data();
      SetBits(w, cplbit::kId, 8, static_cast<uint64_t>((kClientGc << 6) | p.id));
      int status = kFlashOk;
      if (p.op == kOpErase) {
        status = erase_status_;
      } else {
        const Victim* v = current();
        const int u = static_cast<int>(p.a & 1023);
        const Unit& unit = v->units[u];
        status = unit.kind == 0 ? kFlashOk : unit.kind == 1 ? kFlashErased : kFlashUncorrectable;
        if (unit.kind != 1) {
          const int o = cplbit::kOob;
          // Fields GC does not read are filled too, so a wrong slice shows
          SetBits(w, o + 0, 2, 0);
          SetBits(w, o + 2, 28, 0x0abcdef);
          SetBits(w, o + oobbit::kSeq, kSeqW, 0x12345678u + static_cast<uint64_t>(u));
          SetBits(w, o + oobbit::kSerial, kSerialW, 0xfeed0000u | v->pbn);
          SetBits(w, o + oobbit::kCount, 4, unit.lus.size());
          SetBits(w, o + oobbit::kEnd, 13, static_cast<uint64_t>(unit.end));
          for (size_t i = 0; i < unit.lus.size(); ++i) {
            const int sb = o + oobbit::kSlots + oobbit::kSlotW * static_cast<int>(i);
            SetBits(w, sb + oobbit::kLpn, 40, unit.lus[i].lpn);
            SetBits(w, sb + oobbit::kOffset, 12, static_cast<uint64_t>(unit.lus[i].offset));
            SetBits(w, sb + oobbit::kSrcPua, 40, (1ull << 40) - 1);
            SetBits(w, sb + oobbit::kSrcSlot, 3, 0);
          }
        }
        if (status == kFlashUncorrectable) {
          // The record of an uncorrectable read is not to be trusted
          for (int i = 0; i < 8; ++i) SetBits(w, cplbit::kOob + oobbit::kSlots + 95 * i + 55, 40, 0xdeadbeefull + i);
        }
        --reads_out_;
      }
      SetBits(w, cplbit::kStatus, 3, static_cast<uint64_t>(status));
      cpl_tag_ = p.id;
      cpl_op_ = p.op;
      cpl_valid_ = true;
    }
  }

  // Background lookups answer from the directory as it is when they leave
  if (!rsp_valid_ && !bg_pending_.empty()) {
    std::vector<size_t> due;
    for (size_t i = 0; i < bg_pending_.size(); ++i) {
      if (bg_pending_[i].due <= cycle_) due.push_back(i);
    }
    if (!due.empty()) {
      const size_t pick = due[static_cast<size_t>(Range(0, static_cast<int>(due.size()) - 1))];
      const Pending p = bg_pending_[pick];
      bg_pending_.erase(bg_pending_.begin() + static_cast<long>(pick));
      Victim* v = current();
      int status = kRspUnmapped;
      Loc loc;
      auto found = map_.find(p.a);
      ++answers_;
      if (Uniform() < knobs.p_lookup_err || answers_ == knobs.lookup_err_nth) {
        status = kRspErrMem;
        if (v) v->err_in_scan = true;
      } else if (found != map_.end()) {
        status = kRspOk;
        loc = found->second;
      }
      if (v) {
        ++v->lookups[p.a];
        if (status == kRspOk && PbOf(loc.pua) == v->pbn) ++v->answered[loc];
      }
      rsp_word_ = (loc.pua & ((1ull << 40) - 1)) | (static_cast<uint64_t>(loc.slot) << 40) |
                  (static_cast<uint64_t>(status) << 43) | (static_cast<uint64_t>(p.id) << 47) | (1ull << 53);
      rsp_id_ = p.id;
      rsp_valid_ = true;
    }
  }

  // Update engine: a relocation applies only where the LU still resolves to its source
  while (!upd_queue_.empty() && upd_queue_.front().due <= cycle_) {
    const Reloc r = upd_queue_.front();
    upd_queue_.pop_front();
    if (Uniform() < knobs.p_upd_fail) continue;
    auto found = map_.find(r.lpn);
    if (found != map_.end() && found->second == r.src) {
      Loc dest{(static_cast<uint64_t>(kDestPbn) << 10) + (next_dest_ / 8), static_cast<int>(next_dest_ % 8)};
      ++next_dest_;
      SetMap(r.lpn, &dest);
      ++stats.applied;
    }
  }

  Overwrite();

  // Fence tags
  rel_fire_ = false;
  for (int t = 0; t < kTags; ++t) {
    if (tag_state_[t] == 2 && cycle_ >= tag_time_[t] + 2) {
      tag_state_[t] = 0;
      tag_time_[t] = cycle_;
      fence_ &= ~(1ull << t);
    } else if (tag_state_[t] == 1 && cycle_ >= tag_time_[t] && !rel_fire_) {
      rel_fire_ = true;
      rel_tag_ = t;
      ++release_count_[t];
      tag_state_[t] = 2;
      tag_time_[t] = cycle_;
    } else if (tag_state_[t] == 0 && cycle_ > tag_time_[t] + 1 && Uniform() < knobs.p_tag_grant) {
      tag_state_[t] = 1;
      tag_time_[t] = cycle_ + static_cast<uint64_t>(Range(knobs.hold_min, knobs.hold_max));
      fence_ |= 1ull << t;
    }
  }
}

// Host traffic on the victim's LUs
void Env::Overwrite() {
  Victim* v = current();
  if (!v) return;
  const bool write = Uniform() < knobs.p_overwrite;
  const bool trim = Uniform() < knobs.p_trim;
  if (!write && !trim) return;
  const int u = Range(0, kUnits - 1);
  const Unit& unit = v->units[u];
  if (unit.lus.empty()) return;
  const int slot = Range(0, static_cast<int>(unit.lus.size()) - 1);
  const uint64_t lpn = unit.lus[slot].lpn;
  if (write) {
    Loc dest{(static_cast<uint64_t>(kDestPbn) << 10) + (next_dest_ / 8), static_cast<int>(next_dest_ % 8)};
    ++next_dest_;
    SetMap(lpn, &dest);
  } else {
    SetMap(lpn, nullptr);
  }
  ++stats.overwrites;
}

void Env::StartScan(Victim& v) {
  if (v.scans > 0 && !v.interrupted) CheckScan(v, false);
  v.interrupted = false;
  if (v.err_in_scan) ++v.err_scans;
  v.err_in_scan = false;
  ++v.scans;
  v.units_read.clear();
  v.relocated.clear();
  v.answered.clear();
  v.lookups.clear();
  v.first_read_cycle = cycle_;
  v.last_reloc_cycle = cycle_;
}

void Env::OnRead(int tag, uint64_t pua) {
  Victim* v = current();
  ++stats.reads;
  ++reads_out_;
  if (!v || PbOf(pua) != v->pbn) {
    Error("OOB read outside the victim");
    return;
  }
  const int u = static_cast<int>(pua & 1023);
  if (u == 0) {
    StartScan(*v);
  } else if (v->units_read.empty() || u != *v->units_read.rbegin() + 1) {
    Error("unit " + std::to_string(u) + " read out of unit order, or with no scan from unit 0");
  }
  if (v->units_read.count(u)) Error("unit " + std::to_string(u) + " read twice in one scan");
  if (u >= v->end_unit) {
    Error("unit " + std::to_string(u) + " read past the last programmed unit " + std::to_string(v->end_unit - 1));
  }
  v->units_read.insert(u);
  v->last_read_cycle = cycle_;
  flash_pending_.push_back(
      {cycle_ + static_cast<uint64_t>(Range(knobs.read_lat_min, knobs.read_lat_max)), tag, pua, kOpReadOob});
}

void Env::OnErase(int tag, uint64_t pua) {
  Victim* v = current();
  ++stats.erases;
  // With checkpoints off GC erases the PBs it set aside before they went off
  const auto aside = aside_.find(PbOf(pua));
  if (aside != aside_.end()) {
    Victim& a = victims_[aside->second];
    if (ckpt_on) Error("GC erased a set-aside PB with checkpoints on");
    if (!a.released) Error("GC erased a set-aside PB that was not released");
    if (top_->fence_req_o) Error("fence raised for the erase of a released PB");
    for (int t = 0; t < 64; ++t) {
      if (t != tag && tag_out_[t]) Error("erase with OOB reads outstanding");
    }
    a.taken = true;
    aside_.erase(aside);
    releasing_ = static_cast<int>(&a - victims_.data());
    releasing_fail_ = Uniform() < knobs.p_erase_fail;
    erase_status_ = releasing_fail_ ? kFlashEraseFail : kFlashOk;
    erase_out_ = true;
    ++stats.own_releases;
    flash_pending_.push_back(
        {cycle_ + static_cast<uint64_t>(Range(knobs.erase_lat_min, knobs.erase_lat_max)), tag, pua, kOpErase});
    return;
  }
  if (!v || PbOf(pua) != v->pbn || (pua & 1023) != 0) {
    Error("erase of a PB that is not the victim");
    return;
  }
  if (curpgs_[v->pbn] != 0) Error("erase while curpgs is " + std::to_string(curpgs_[v->pbn]));
  if (ckpt_on) Error("victim erased with checkpoints on");
  if (!top_->fence_req_o) Error("erase outside the scrub fence");
  if (v->closes != 1 || !v->pending_low_after_close) Error("erase before the close and scrub's programs");
  erase_out_ = true;
  if (v->uncorrectable) Error("erase of a victim with an uncorrectable read");
  if (v->erased) Error("second erase of a victim");
  if (!v->resolved) Error("erase before the victim resolved");
  for (const auto& held : v->fence) {
    if (release_count_[held.first] <= held.second) {
      Error("erase before tag " + std::to_string(held.first) + " of the fence was released");
    }
  }
  for (int t = 0; t < 64; ++t) {
    if (t != tag && tag_out_[t]) Error("erase with OOB reads outstanding");
  }
  if (v->scans > 0) CheckScan(*v, true);
  v->erased = true;
  v->erase_fail = Uniform() < knobs.p_erase_fail;
  erase_status_ = v->erase_fail ? kFlashEraseFail : kFlashOk;
  flash_pending_.push_back(
      {cycle_ + static_cast<uint64_t>(Range(knobs.erase_lat_min, knobs.erase_lat_max)), tag, pua, kOpErase});
}

void Env::OnReloc() {
  uint32_t w[5];
  for (int i = 0; i < 5; ++i) w[i] = top_->gc_lu_o[i];
  const uint64_t lpn = GetBits(w, relocbit::kLpn, 40);
  const int size = static_cast<int>(GetBits(w, relocbit::kSize, 13));
  const uint64_t src = GetBits(w, relocbit::kSrcPua, 40);
  const int slot = static_cast<int>(GetBits(w, relocbit::kSrcSlot, 3));
  ++stats.relocations;
  if (GetBits(w, relocbit::kLbLast, 1) != 0 || GetBits(w, relocbit::kDir, 32) != 0) {
    Error("relocation with lb_last or scrub_dir set");
  }
  Victim* v = current();
  if (!v || PbOf(src) != v->pbn) {
    Error("relocation from outside the victim");
    return;
  }
  const Unit& unit = v->units[src & 1023];
  if (unit.kind != 0 || slot >= static_cast<int>(unit.lus.size())) {
    Error("relocation from an empty slot");
    return;
  }
  const OobLu& lu = unit.lus[slot];
  if (lu.lpn != lpn) Error("relocation LPN does not match the OOB record");
  if (lu.size != size) {
    Error("relocation size " + std::to_string(size) + ", OOB gives " + std::to_string(lu.size));
  }
  Loc loc{src, slot};
  ++v->relocated[loc];
  v->last_reloc_cycle = cycle_;
  ScanEvent();
  upd_queue_.push_back({cycle_ + static_cast<uint64_t>(Range(knobs.upd_delay_min, knobs.upd_delay_max)), lpn, loc});
}

void Env::OnBlkOp() {
  const uint32_t* word = &top_->blk_op_o[0];
  const int op = static_cast<int>(GetBits(word, 44, 4));
  const uint32_t pbn = static_cast<uint32_t>(GetBits(word, 14, 30));
  const int count = static_cast<int>(GetBits(word, 0, 14));
  if (GetBits(word, 48, kSerialW) != 0) Error("block-table operation with a serial");
  if (op == kBlkErased) ++stats.erased_ops;
  ++stats.blk_ops;
  Victim* v = current();
  if (releasing_ >= 0 && pbn == victims_[releasing_].pbn) {
    const int expect = releasing_fail_ ? kBlkBad : kBlkErased;
    if (op != expect) Error("released PB answered with operation " + std::to_string(op));
    if (count != 0) Error("block-table operation with a count");
    releasing_ = -1;
    return;
  }
  if (op == kBlkAside) {
    if (!v || pbn != v->pbn || v->erased || v->blk_op_seen) {
      Error("BlkAside for a PB that is not the victim in hand");
      return;
    }
    if (!ckpt_on) Error("victim set aside with checkpoints off");
    if (curpgs_[v->pbn] != 0) Error("victim set aside with curpgs " + std::to_string(curpgs_[v->pbn]));
    if (v->closes != 1 || !v->pending_low_after_close) Error("victim set aside before the close and scrub's programs");
    if (!v->resolved) Error("victim set aside before it resolved");
    for (const auto& held : v->fence) {
      if (release_count_[held.first] <= held.second) {
        Error("victim set aside before tag " + std::to_string(held.first) + " of the fence was released");
      }
    }
    if (v->read_failed || v->uncorrectable) Error("victim with an uncorrectable read set aside");
    if (reads_out_ != 0) Error("victim set aside with OOB reads outstanding");
    if (count != 0) Error("block-table operation with a count");
    if (aside_.size() >= kAsideDepth) Error("more set-aside PBs than the list holds");
    if (v->scans > 0) CheckScan(*v, true);
    v->set_aside = true;
    v->aside_cycle = cycle_;
    v->blk_op_seen = true;
    aside_[pbn] = current_;
    ++stats.set_aside;
    return;
  }
  // A victim whose last two scans both had a failed lookup is parked
  if (v && pbn == v->pbn && !v->erased && !v->blk_op_seen && op == kBlkClose) {
    if (v->read_failed) Error("victim with an uncorrectable read parked");
    if (!v->err_in_scan || v->err_scans < 1) {
      Error("victim parked after " + std::to_string(v->err_scans + (v->err_in_scan ? 1 : 0)) +
            " scans with a failed lookup");
    }
    if (curpgs_[v->pbn] == 0) Error("victim parked with curpgs 0");
    if (erase_out_) Error("victim parked with its erase in flight");
    if (count != 0) Error("block-table operation with a count");
    v->parked = true;
    v->blk_op_seen = true;
    ++stats.parked;
    return;
  }
  if (v && pbn == v->pbn && !v->erased && !v->blk_op_seen && v->read_failed) {
    if (op != kBlkBad) Error("retired victim answered with operation " + std::to_string(op));
    if (erase_out_) Error("victim retired with its erase in flight");
    if (count != 0) Error("block-table operation with a count");
    v->retired = true;
    v->blk_op_seen = true;
    return;
  }
  if (!v || pbn != v->pbn || !v->erased || v->blk_op_seen) {
    Error("block-table operation without an erase of the victim");
    return;
  }
  if (count != 0) Error("block-table operation with a count");
  const int expect = v->erase_fail ? kBlkBad : kBlkErased;
  if (op != expect) Error("block-table operation " + std::to_string(op) + ", expected " + std::to_string(expect));
  v->blk_op_seen = true;
}

void Env::ScanEvent() {
  scan_event_seen_ = true;
  scan_event_cycle_ = cycle_;
  polled_since_scan_ = false;
}

// A new curpgs request must wait out the backoff after the scan's last port
// event and after the previous answer
void Env::CheckPoll() {
  ++stats.polls;
  if (scan_event_seen_) {
    const uint64_t gap = cycle_ - scan_event_cycle_;
    if (!polled_since_scan_) {
      ++stats.polls_after_scan;
      stats.min_scan_gap = std::min(stats.min_scan_gap, gap);
    }
    if (gap < kPollBackoff) {
      Error("curpgs polled " + std::to_string(gap) +
            " cycles after the scan's last OOB completion, lookup answer or relocation");
    }
  }
  if (poll_answered_) {
    const uint64_t gap = cycle_ - poll_answer_cycle_;
    if (polled_since_scan_) {
      ++stats.polls_after_answer;
      stats.min_answer_gap = std::min(stats.min_answer_gap, gap);
    }
    if (gap < kPollBackoff) {
      Error("curpgs polled " + std::to_string(gap) + " cycles after the previous answer");
    }
  }
  polled_since_scan_ = true;
}

// Relocations of one scan against the lookups the front end answered
void Env::CheckScan(Victim& v, bool final) {
  const bool complete = !v.uncorrectable && !v.abandoned;
  if (complete && static_cast<int>(v.units_read.size()) != v.end_unit) {
    Error("scan read " + std::to_string(v.units_read.size()) + " units of " + std::to_string(v.end_unit));
  }
  std::map<uint64_t, int> copies;
  for (int u = 0; u < kUnits; ++u) {
    if (v.units[u].kind != 0) continue;
    for (const auto& lu : v.units[u].lus) ++copies[lu.lpn];
  }
  for (const auto& entry : v.relocated) {
    if (entry.second > 1) Error("location relocated " + std::to_string(entry.second) + " times");
    if (v.answered[entry.first] == 0) Error("stale LU relocated");
  }
  for (int u = 0; u < kUnits; ++u) {
    if (v.units[u].kind != 0) continue;
    for (int i = 0; i < static_cast<int>(v.units[u].lus.size()); ++i) {
      const uint64_t lpn = v.units[u].lus[i].lpn;
      const Loc loc{(static_cast<uint64_t>(v.pbn) << 10) | static_cast<uint64_t>(u), i};
      const int n = v.answered.count(loc) ? v.answered[loc] : 0;
      const int k = copies[lpn];
      const int r = v.relocated.count(loc) ? v.relocated[loc] : 0;
      if (n == 0) {
        ++stats.stale_expected;
      } else if (n < k) {
        ++stats.ambiguous;
      } else if (complete && r != 1) {
        Error("LU " + std::to_string(lpn) + " resolved to the victim but was not relocated");
      }
      if (complete && v.lookups[lpn] != k) {
        Error("LPN looked up " + std::to_string(v.lookups[lpn]) + " times for " + std::to_string(k) + " copies");
      }
    }
  }
  if (final) {
    stats.scan_cycles += v.last_reloc_cycle - v.first_read_cycle;
    stats.scan_relocs += v.relocated.size();
  }
}

bool Env::RunVictims(uint64_t bound) {
  for (uint64_t i = 0; i < bound; ++i) {
    bool done = victim_list_.empty() && upd_queue_.empty();
    for (const auto& v : victims_) {
      const bool given_up = (v.uncorrectable || v.abandoned) && !v.erased && !v.read_failed;
      if (!v.blk_op_seen && !given_up) done = false;
    }
    if (done && current_ < 0 && !top_->busy_o) return true;
    if (done && current_ >= 0 && victims_[current_].blk_op_seen && !top_->busy_o) return true;
    if (done && current_ >= 0 && !top_->busy_o && !victims_[current_].erased) {
      // Given up: GC goes back to idle without an erase
      if (victims_[current_].scans > 0) CheckScan(victims_[current_], true);
      current_ = -1;
      return true;
    }
    Tick();
  }
  Error("victims not done after " + std::to_string(bound) + " cycles");
  return false;
}

int Env::AsideLeft() const { return static_cast<int>(aside_.size()); }

// Checkpoints that commit until the release has taken every set-aside PB
bool Env::DrainAside(uint64_t bound) {
  const double fail = knobs.p_ckpt_fail;
  knobs.p_ckpt_fail = 0.0;
  for (uint64_t i = 0; i < bound; ++i) {
    if (aside_.empty() && !release_phase_ && ckpt_state_ == 0 && !top_->busy_o) {
      knobs.p_ckpt_fail = fail;
      return true;
    }
    if (!aside_.empty() && ckpt_state_ == 0 && !release_phase_) {
      ckpt_state_ = 1;
      ckpt_time_ = cycle_;
    }
    Tick();
  }
  knobs.p_ckpt_fail = fail;
  Error("set-aside PBs left after " + std::to_string(bound) + " cycles");
  return false;
}

void Env::CheckEnd() {
  // Events leave a register one cycle after their cause
  for (int i = 0; i < 4; ++i) Tick();
  if (stats.ev_relocated != stats.relocations) {
    Error("gc_relocated pulsed " + std::to_string(stats.ev_relocated) + " times for " +
          std::to_string(stats.relocations) + " relocations");
  }
  if (stats.ev_uncorrectable != stats.uncorrectable_cpls) {
    Error("read_uncorrectable pulsed " + std::to_string(stats.ev_uncorrectable) + " times for " +
          std::to_string(stats.uncorrectable_cpls) + " uncorrectable reads");
  }
  if (stats.ev_victim_done != stats.erased_ops) {
    Error("gc_victim_done pulsed " + std::to_string(stats.ev_victim_done) + " times for " +
          std::to_string(stats.erased_ops) + " erased victims");
  }
  for (const auto& v : victims_) {
    const bool expect_erase = !v.uncorrectable && !v.parked;
    if (expect_erase && !v.blk_op_seen) Error("victim " + std::to_string(v.pbn) + " not erased");
    if (v.set_aside && !v.taken) Error("victim " + std::to_string(v.pbn) + " set aside and never released");
    if (v.read_failed && !v.retired) Error("victim " + std::to_string(v.pbn) + " with an uncorrectable read not retired");
    if (!expect_erase && v.erased) Error("victim " + std::to_string(v.pbn) + " erased despite a failure");
    if (v.parked && !v.blk_op_seen) Error("victim " + std::to_string(v.pbn) + " parked twice");
  }
}

}  // namespace gc
