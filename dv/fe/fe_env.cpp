// Front-end testbench environment
#include "fe_env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace fe {

namespace {

// A host lookup accepted this many cycles after an exclusive request on its LB
// must wait for that exclusive. The slack covers the lock table taking the
// exclusive request later than its transfer when other operations queue.
constexpr uint64_t kExclSlack = 16;

// A waiting exclusive is granted within this many cycles of the latest of its
// start of waiting, the last unlock on its LB and the last exclusive release
// on its LB
constexpr uint64_t kExclGrantBound = 16;

// Granted lookups leave round-robin over 80 ids, so one granted earlier goes
// out within this many lookup transfers
constexpr uint64_t kIssueBound = 82;

constexpr int kFlushWindow = 16;
constexpr uint64_t kNoProgress = 5000;
constexpr uint64_t kMaxAge = 40000;
constexpr int kMaxMessages = 40;

const char* StateName(TagState s) {
  switch (s) {
    case TagState::kFree: return "free";
    case TagState::kLookupQueued: return "lookup queued";
    case TagState::kLookupIssued: return "lookup issued";
    case TagState::kLookupUnlocked: return "lookup unlocked";
    case TagState::kWriteWaitSize: return "write waiting for size";
    case TagState::kWriteReady: return "write ready";
    case TagState::kWritePacked: return "write packed";
    case TagState::kRspPending: return "response pending";
    case TagState::kDone: return "done";
  }
  return "?";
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

std::string RspText(const Rsp& r) {
  return Fmt("status %d slot %d pua 0x%010llx", r.status, r.slot,
             static_cast<unsigned long long>(r.pua));
}

}  // namespace

Env::Env(int argc, char** argv, uint64_t seed, const Knobs& k) : knobs(k), rng(seed) {
  ctx_ = std::make_unique<VerilatedContext>();
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  for (int i = 1; i < argc; ++i) {
    unsigned long long from = 0;
    unsigned long long to = 0;
    if (sscanf(argv[i], "+debug=%llu:%llu", &from, &to) == 2) {
      debug_from_ = from;
      debug_to_ = to;
    }
  }

  // Flops start from random values, so nothing may rely on initial state
  ctx_->randReset(2);
  uint64_t init_seed = seed;
  for (int i = 1; i < argc; ++i) {
    if (strncmp(argv[i], "+initseed=", 10) == 0) init_seed = strtoull(argv[i] + 10, nullptr, 10);
  }
  ctx_->randSeed(static_cast<int>(init_seed & 0x7fffffff));
  top_ = std::make_unique<Vthb_fe_tb>(ctx_.get());

  // Reset starts high so that Reset() gives the flops a falling edge
  top_->clk_i = 0;
  top_->rst_ni = 1;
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
  if (errors_ <= kMaxMessages) {
    printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), msg.c_str());
  }
}

void Env::Trace(Ev kind, int id, int cls) {
  static const char* const kNames[] = {"req",    "rsp-first", "rsp",     "lkreq-first", "lkreq",
                                       "unlock", "lkrsp",     "lu-first", "size",       "commit",
                                       "excl-req", "excl-gnt", "excl-rel", "bg-req",    "bg-rsp"};
  if (cycle_ >= debug_from_ && cycle_ <= debug_to_) {
    printf("  [%llu] %s id %d cls %d\n", static_cast<unsigned long long>(cycle_), kNames[static_cast<int>(kind)], id,
           cls);
  }
  if (trace_on_) trace_.push_back({cycle_, kind, id, cls});
}

int64_t Env::FindLast(Ev kind, int id, uint64_t after, uint64_t before, int cls) const {
  int64_t last = -1;
  for (const TraceEntry& e : trace_) {
    if (e.cycle >= after && e.cycle <= before && e.kind == kind && (id < 0 || e.id == id) && e.cls == cls) {
      last = static_cast<int64_t>(e.cycle);
    }
  }
  return last;
}

int64_t Env::Find(Ev kind, int id, uint64_t after, int cls) const {
  for (const TraceEntry& e : trace_) {
    if (e.cycle >= after && e.kind == kind && (id < 0 || e.id == id) && e.cls == cls) {
      return static_cast<int64_t>(e.cycle);
    }
  }
  return -1;
}

// ---------------------------------------------------------------------------
// Clocking
// ---------------------------------------------------------------------------

void Env::Tick() {
  if (fatal_) return;

  if (in_reset_) {
    DriveJunk();
  } else {
    DriveHost();
    DriveLookupEngine();
    DriveBg();
    DrivePacker();
    DriveUpdateEngine();
  }
  Apply();
  top_->eval();
  ReadOutputs();
  if (in_reset_) {
    CheckResetOutputs("before the clock edge");
  } else {
    Sample();
  }

  top_->clk_i = 1;
  ctx_->timeInc(1);
  top_->eval();
  drive_full_held_ = !in_reset_ && drive_full_;
  if (ctx_->gotError()) {
    Fail("concurrent assertion failed (message above)");
    fatal_ = true;
  }
  if (in_reset_) {
    ReadOutputs();
    CheckResetOutputs("after the clock edge");
  }

  top_->clk_i = 0;
  ctx_->timeInc(1);
  top_->eval();

  prev_in_ = in_;
  prev_out_ = out_;
  if (!in_reset_) AfterCycle();
  ++cycle_;
}

void Env::Run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !fatal_; ++i) Tick();
}

void Env::Reset(int cycles) {
  // Assert between clock edges, since the reset is asynchronous
  top_->rst_ni = 0;
  in_reset_ = true;
  DriveJunk();
  Apply();
  top_->eval();
  ReadOutputs();
  CheckResetOutputs("at reset assertion");
  ClearModel();
  drive_full_held_ = false;
  ++cov_.resets;

  for (int i = 0; i < cycles && !fatal_; ++i) Tick();

  // Release after the falling edge, so the next Tick is the first cycle
  top_->rst_ni = 1;
  in_reset_ = false;
  in_ = In{};
  Apply();
  top_->eval();
  reset_end_cycle_ = cycle_;
  prev_in_ = In{};
  prev_out_ = Out{};
  last_progress_ = cycle_;
}

bool Env::Drain(uint64_t max_cycles) {
  const bool traffic = knobs.traffic;
  knobs.traffic = false;

  // Offline host channels take no releases, so draining needs them online
  enable_ = true;
  uint64_t n = 0;
  while (!Quiet() && n < max_cycles && !fatal_) {
    Tick();
    ++n;
  }
  knobs.traffic = traffic;
  if (!Quiet()) {
    Fail(Fmt("work still outstanding after %llu drain cycles",
             static_cast<unsigned long long>(max_cycles)));
    for (int t = 0; t < kNumTags; ++t) {
      if (tags_[t].state != TagState::kFree) {
        printf("  tag %d: %s, lpn 0x%llx, accepted at %llu\n", t, StateName(tags_[t].state),
               static_cast<unsigned long long>(tags_[t].lpn),
               static_cast<unsigned long long>(tags_[t].accept_cycle));
      }
    }
    return false;
  }
  return true;
}

void Env::CheckIdleClockOff(int settle, int window) {
  const bool traffic = knobs.traffic;
  knobs.traffic = false;
  Run(static_cast<uint64_t>(settle));
  int high = 0;
  for (int i = 0; i < window && !fatal_; ++i) {
    Tick();
    if (out_.clk_en) ++high;
  }
  if (high != 0) Fail(Fmt("clk_en_o high on %d of %d idle cycles", high, window));
  knobs.traffic = traffic;
}

bool Env::Quiet() const {
  for (int t = 0; t < kNumTags; ++t) {
    if (tags_[t].state != TagState::kFree || errtag_pending_[t] != 0) return false;
  }
  for (int b = 0; b < kNumBgIds; ++b) {
    if (bgs_[b].state != BgState::kFree) return false;
  }
  return excls_.empty() && groups_.empty() && programming_.empty() && open_batch_.empty() &&
         contexts_.empty() && script_reqs_.empty() && script_bg_.empty() && releases_.empty() && sizes_.empty() &&
         !in_.xlt_req_valid && !in_.rel_valid && !in_.csz_valid && !in_.bg_req_valid &&
         !in_.excl_req_valid && !in_.commit_valid && !in_.lkrsp_valid && !in_.unlock_valid;
}

// ---------------------------------------------------------------------------
// Directed stimulus
// ---------------------------------------------------------------------------

void Env::PushRequest(int op, int tag, uint64_t lpn) { script_reqs_.push_back({op, tag, lpn}); }

void Env::PushSize(int tag, uint32_t size) {
  sizes_.push_back({tag, cycle_, size});
  size_scheduled_[tag] = true;
}

void Env::PushRelease(int tag) { releases_.push_back({tag, cycle_}); }

void Env::PushBg(int id, uint64_t lpn) { script_bg_.push_back({id, lpn}); }

void Env::PushExcl(uint32_t lbn, int hold) {
  Group g;
  g.lbn = lbn;
  g.dummy = true;
  g.hold = hold;
  groups_.push_back(g);
}

// ---------------------------------------------------------------------------
// Environment models
// ---------------------------------------------------------------------------

void Env::DriveHost() {
  const uint64_t t = cycle_;

  // Request
  if (!in_.xlt_req_valid) {
    if (!script_reqs_.empty()) {
      const ScriptReq r = script_reqs_.front();
      script_reqs_.pop_front();
      in_.xlt_req_valid = true;
      in_.xlt_req_op = r.op;
      in_.xlt_req_tag = r.tag;
      in_.xlt_req_lpn = r.lpn;
    } else if (knobs.traffic && rng.Chance(knobs.req_rate)) {
      std::vector<int> pool;
      const bool in_use = rng.Chance(knobs.errtag_rate);
      for (int tag = 0; tag < kNumTags; ++tag) {
        if ((tags_[tag].state != TagState::kFree) == in_use) pool.push_back(tag);
      }
      if (!pool.empty()) {
        uint32_t lbn;
        if (rng.Chance(knobs.range_rate)) {
          switch (rng.Range(0, 3)) {
            case 0: lbn = knobs.lb_count; break;
            case 1: lbn = knobs.lb_count + static_cast<uint32_t>(rng.Range(1, 1000)); break;
            case 2: lbn = kMaxLbn; break;
            default: lbn = knobs.lb_count + static_cast<uint32_t>(rng.Bits(29)) % (kMaxLbn - knobs.lb_count); break;
          }
        } else if (rng.Chance(0.8)) {
          lbn = static_cast<uint32_t>(rng.Range(0, knobs.hot_lbs - 1));
        } else {
          lbn = static_cast<uint32_t>(rng.Range(0, static_cast<int>(knobs.lb_count) - 1));
        }
        const uint32_t pos = rng.Chance(0.9) ? static_cast<uint32_t>(rng.Range(0, knobs.positions - 1))
                                             : static_cast<uint32_t>(rng.Range(0, 1023));
        in_.xlt_req_valid = true;
        in_.xlt_req_op = rng.Chance(knobs.write_frac) ? 1 : 0;
        in_.xlt_req_tag = pool[static_cast<size_t>(rng.Range(0, static_cast<int>(pool.size()) - 1))];
        in_.xlt_req_lpn = MakeLpn(lbn, pos);
      }
    }
  }

  in_.xlt_rsp_ready = rng.Chance(knobs.rsp_ready);

  // Release, sometimes in the same cycle as the response it follows
  if (!in_.rel_valid) {
    if (knobs.auto_release && in_.xlt_rsp_ready && top_->xlt_rsp_valid_o &&
        rng.Chance(knobs.rel_same_cycle)) {
      const int tag = top_->xlt_rsp_tag_o;
      if (top_->xlt_rsp_status_o != kRspErrTag && tags_[tag].state == TagState::kRspPending &&
          !release_scheduled_[tag]) {
        in_.rel_valid = true;
        in_.rel_tag = tag;
        rel_from_schedule_ = true;
        release_scheduled_[tag] = true;
      }
    }
  }
  if (!in_.rel_valid) {
    for (size_t i = 0; i < releases_.size(); ++i) {
      if (releases_[i].due <= t) {
        in_.rel_valid = true;
        in_.rel_tag = releases_[i].tag;
        rel_from_schedule_ = true;
        releases_.erase(releases_.begin() + static_cast<long>(i));
        break;
      }
    }
  }
  if (!in_.rel_valid && knobs.traffic && rng.Chance(knobs.bad_rel_rate)) {
    std::vector<int> pool;
    for (int tag = 0; tag < kNumTags; ++tag) {
      const TagState s = tags_[tag].state;
      if (s != TagState::kDone && s != TagState::kRspPending) pool.push_back(tag);
    }
    if (!pool.empty()) {
      in_.rel_valid = true;
      in_.rel_tag = pool[static_cast<size_t>(rng.Range(0, static_cast<int>(pool.size()) - 1))];
      rel_from_schedule_ = false;
    }
  }

  // Compressed size
  if (!in_.csz_valid) {
    if (knobs.traffic && in_.xlt_req_valid && in_.xlt_req_op == 1 &&
        tags_[in_.xlt_req_tag].state == TagState::kFree && rng.Chance(knobs.size_with_req)) {
      in_.csz_valid = true;
      in_.csz_tag = in_.xlt_req_tag;
      in_.csz_size = static_cast<uint32_t>(rng.Range(1, 4096));
      size_scheduled_[in_.csz_tag] = true;
    }
  }
  if (!in_.csz_valid) {
    for (size_t i = 0; i < sizes_.size(); ++i) {
      if (sizes_[i].due <= t) {
        in_.csz_valid = true;
        in_.csz_tag = sizes_[i].tag;
        in_.csz_size = sizes_[i].size;
        sizes_.erase(sizes_.begin() + static_cast<long>(i));
        break;
      }
    }
  }
  if (!in_.csz_valid && knobs.traffic && rng.Chance(knobs.bad_size_rate)) {
    std::vector<int> pool;
    for (int tag = 0; tag < kNumTags; ++tag) {
      if (tags_[tag].state != TagState::kWriteWaitSize) pool.push_back(tag);
    }
    if (!pool.empty()) {
      in_.csz_valid = true;
      in_.csz_tag = pool[static_cast<size_t>(rng.Range(0, static_cast<int>(pool.size()) - 1))];
      in_.csz_size = static_cast<uint32_t>(rng.Range(1, 4096));
    }
  }
}

void Env::DriveLookupEngine() {
  const uint64_t t = cycle_;
  in_.lkreq_ready = rng.Chance(knobs.lkreq_ready);

  // Unlock after the last descriptor read
  int unlock_idx = -1;
  if (!in_.unlock_valid && !hold_unlocks_) {
    std::vector<int> pool;
    for (size_t i = 0; i < contexts_.size(); ++i) {
      const Context& c = contexts_[i];
      if (!c.unlock_presented && !c.unlocked && c.unlock_due <= t) pool.push_back(static_cast<int>(i));
    }
    if (!pool.empty()) {
      unlock_idx = pool[static_cast<size_t>(rng.Range(0, static_cast<int>(pool.size()) - 1))];
      Context& c = contexts_[static_cast<size_t>(unlock_idx)];
      c.unlock_presented = true;
      in_.unlock_valid = true;
      in_.unlock_cls = c.cls;
      in_.unlock_id = c.id;
    }
  }

  // Response, after the unlock or together with it
  if (!in_.lkrsp_valid) {
    int pick = -1;
    if (unlock_idx >= 0 && rng.Chance(knobs.rsp_with_unlock)) {
      pick = unlock_idx;
    } else {
      std::vector<int> pool;
      for (size_t i = 0; i < contexts_.size(); ++i) {
        if (contexts_[i].unlocked && contexts_[i].rsp_due <= t) pool.push_back(static_cast<int>(i));
      }
      if (!pool.empty()) pick = pool[static_cast<size_t>(rng.Range(0, static_cast<int>(pool.size()) - 1))];
    }
    if (pick >= 0) {
      const Context& c = contexts_[static_cast<size_t>(pick)];
      in_.lkrsp_valid = true;
      in_.lkrsp_cls = c.cls;
      in_.lkrsp_id = c.id;
      const int roll = rng.Range(0, 99);
      in_.lkrsp.status = roll < 70 ? kRspOk : roll < 85 ? kRspUnmapped : roll < 93 ? kRspErrMem : kRspErrDesc;
      in_.lkrsp.slot = static_cast<int>(rng.Bits(3));
      in_.lkrsp.pua = rng.Bits(40);
    }
  }
}

void Env::DriveBg() {
  in_.bg_rsp_ready = rng.Chance(knobs.bg_rsp_ready);
  if (in_.bg_req_valid) return;
  if (!script_bg_.empty()) {
    in_.bg_req_valid = true;
    in_.bg_req_id = script_bg_.front().first;
    in_.bg_req_lpn = script_bg_.front().second;
    script_bg_.pop_front();
    return;
  }
  if (!knobs.traffic || !rng.Chance(knobs.bg_rate)) return;
  std::vector<int> pool;
  for (int id = 0; id < kNumBgIds; ++id) {
    if (bgs_[id].state == BgState::kFree) pool.push_back(id);
  }
  if (pool.empty()) return;
  const uint32_t lbn = rng.Chance(0.8) ? static_cast<uint32_t>(rng.Range(0, knobs.hot_lbs - 1))
                                       : static_cast<uint32_t>(rng.Range(0, static_cast<int>(knobs.lb_count) - 1));
  in_.bg_req_valid = true;
  in_.bg_req_id = pool[static_cast<size_t>(rng.Range(0, static_cast<int>(pool.size()) - 1))];
  in_.bg_req_lpn = MakeLpn(lbn, static_cast<uint32_t>(rng.Range(0, knobs.positions - 1)));
}

void Env::DrivePacker() { in_.host_lu_ready = rng.Chance(knobs.host_lu_ready); }

void Env::DriveUpdateEngine() {
  const uint64_t t = cycle_;

  // Exclusive requests, one group after the other
  if (!in_.excl_req_valid) {
    int outstanding = 0;
    Group* next = nullptr;
    for (Group& g : groups_) {
      if (g.state != 0) {
        ++outstanding;
      } else {
        next = &g;
        break;
      }
    }
    if (next != nullptr && outstanding < knobs.excl_outstanding) {
      in_.excl_req_valid = true;
      in_.excl_req_lbn = next->lbn;
    }
  }

  // Commits of the oldest group, in batch order
  in_.excl_rel_valid = false;
  if (groups_.empty() || groups_.front().state != 2) return;
  Group& g = groups_.front();
  if (!g.dummy && g.next < g.lus.size()) {
    if (!in_.commit_valid && rng.Chance(knobs.commit_rate)) {
      const Lu& lu = g.lus[g.next];
      in_.commit_valid = true;
      in_.commit_tag = lu.tag;
      if (rng.Chance(knobs.commit_err_rate)) {
        const int roll = rng.Range(0, 2);
        in_.commit.status = roll == 0 ? kRspErrHeap : roll == 1 ? kRspErrMem : kRspErrDesc;
      } else {
        in_.commit.status = kRspOk;
      }
      in_.commit.slot = static_cast<int>(rng.Bits(3));
      in_.commit.pua = rng.Bits(40);
    }
    return;
  }
  if (in_.commit_valid) return;
  if (t >= g.done_cycle + static_cast<uint64_t>(g.hold)) {
    in_.excl_rel_valid = true;
    in_.excl_rel_lbn = g.lbn;
  }
}

void Env::DriveJunk() {
  in_.xlt_req_valid = rng.Chance(0.5);
  in_.xlt_req_op = static_cast<int>(rng.Bits(1));
  in_.xlt_req_tag = static_cast<int>(rng.Bits(6));
  in_.xlt_req_lpn = rng.Bits(12);
  in_.xlt_rsp_ready = rng.Chance(0.5);
  in_.rel_valid = rng.Chance(0.5);
  in_.rel_tag = static_cast<int>(rng.Bits(6));
  in_.csz_valid = rng.Chance(0.5);
  in_.csz_tag = static_cast<int>(rng.Bits(6));
  in_.csz_size = static_cast<uint32_t>(rng.Range(1, 4096));
  in_.lkreq_ready = rng.Chance(0.5);
  in_.lkrsp_valid = rng.Chance(0.5);
  in_.lkrsp_cls = static_cast<int>(rng.Bits(1));
  in_.lkrsp_id = static_cast<int>(rng.Bits(4));
  in_.unlock_valid = rng.Chance(0.5);
  in_.unlock_cls = static_cast<int>(rng.Bits(1));
  in_.unlock_id = static_cast<int>(rng.Bits(4));
  in_.bg_req_valid = rng.Chance(0.5);
  in_.bg_req_id = static_cast<int>(rng.Bits(4));
  in_.bg_req_lpn = rng.Bits(12);
  in_.bg_rsp_ready = rng.Chance(0.5);
  in_.host_lu_ready = rng.Chance(0.5);
  in_.commit_valid = rng.Chance(0.5);
  in_.commit_tag = static_cast<int>(rng.Bits(6));
  in_.excl_req_valid = rng.Chance(0.5);
  in_.excl_req_lbn = static_cast<uint32_t>(rng.Bits(2));
  in_.excl_rel_valid = rng.Chance(0.5);
  in_.excl_rel_lbn = static_cast<uint32_t>(rng.Bits(2));
}

void Env::Apply() {
  Vthb_fe_tb& d = *top_;
  d.cfg_enable_i = enable_;
  d.cfg_lb_count_i = knobs.lb_count;
  d.drive_full_i = drive_full_;
  d.xlt_req_valid_i = in_.xlt_req_valid;
  d.xlt_req_op_i = static_cast<uint8_t>(in_.xlt_req_op);
  d.xlt_req_tag_i = static_cast<uint8_t>(in_.xlt_req_tag);
  d.xlt_req_lpn_i = in_.xlt_req_lpn;
  d.xlt_rsp_ready_i = in_.xlt_rsp_ready;
  d.rel_valid_i = in_.rel_valid;
  d.rel_tag_i = static_cast<uint8_t>(in_.rel_tag);
  d.csz_valid_i = in_.csz_valid;
  d.csz_tag_i = static_cast<uint8_t>(in_.csz_tag);
  d.csz_size_i = static_cast<uint16_t>(in_.csz_size);
  d.lookup_req_ready_i = in_.lkreq_ready;
  d.lookup_rsp_valid_i = in_.lkrsp_valid;
  d.lookup_rsp_cls_i = static_cast<uint8_t>(in_.lkrsp_cls);
  d.lookup_rsp_id_i = static_cast<uint8_t>(in_.lkrsp_id);
  d.lookup_rsp_status_i = static_cast<uint8_t>(in_.lkrsp.status);
  d.lookup_rsp_slot_i = static_cast<uint8_t>(in_.lkrsp.slot);
  d.lookup_rsp_pua_i = in_.lkrsp.pua;
  d.unlock_valid_i = in_.unlock_valid;
  d.unlock_cls_i = static_cast<uint8_t>(in_.unlock_cls);
  d.unlock_id_i = static_cast<uint8_t>(in_.unlock_id);
  d.bg_req_valid_i = in_.bg_req_valid;
  d.bg_req_id_i = static_cast<uint8_t>(in_.bg_req_id);
  d.bg_req_lpn_i = in_.bg_req_lpn;
  d.bg_rsp_ready_i = in_.bg_rsp_ready;
  d.host_lu_ready_i = in_.host_lu_ready;
  d.commit_valid_i = in_.commit_valid;
  d.commit_tag_i = static_cast<uint8_t>(in_.commit_tag);
  d.commit_status_i = static_cast<uint8_t>(in_.commit.status);
  d.commit_slot_i = static_cast<uint8_t>(in_.commit.slot);
  d.commit_pua_i = in_.commit.pua;
  d.excl_req_valid_i = in_.excl_req_valid;
  d.excl_req_lbn_i = in_.excl_req_lbn;
  d.excl_rel_valid_i = in_.excl_rel_valid;
  d.excl_rel_lbn_i = in_.excl_rel_lbn;
}

void Env::ReadOutputs() {
  const Vthb_fe_tb& d = *top_;
  out_.xlt_req_ready = d.xlt_req_ready_o;
  out_.xlt_rsp_valid = d.xlt_rsp_valid_o;
  out_.rsp_tag = d.xlt_rsp_tag_o;
  out_.rsp = {d.xlt_rsp_status_o, d.xlt_rsp_slot_o, d.xlt_rsp_pua_o};
  out_.rel_ready = d.rel_ready_o;
  out_.csz_ready = d.csz_ready_o;
  out_.lkreq_valid = d.lookup_req_valid_o;
  out_.lkreq_cls = d.lookup_req_cls_o;
  out_.lkreq_id = d.lookup_req_id_o;
  out_.lkreq_lpn = d.lookup_req_lpn_o;
  out_.lkrsp_ready = d.lookup_rsp_ready_o;
  out_.unlock_ready = d.unlock_ready_o;
  out_.bg_req_ready = d.bg_req_ready_o;
  out_.bg_rsp_valid = d.bg_rsp_valid_o;
  out_.bg_rsp_cls = d.bg_rsp_cls_o;
  out_.bg_rsp_id = d.bg_rsp_id_o;
  out_.bg_rsp = {d.bg_rsp_status_o, d.bg_rsp_slot_o, d.bg_rsp_pua_o};
  out_.host_lu_valid = d.host_lu_valid_o;
  out_.host_lu_tag = d.host_lu_tag_o;
  out_.host_lu_lpn = d.host_lu_lpn_o;
  out_.host_lu_size = d.host_lu_size_o;
  out_.flush = d.flush_o;
  out_.commit_ready = d.commit_ready_o;
  out_.excl_req_ready = d.excl_req_ready_o;
  out_.excl_gnt = d.excl_gnt_o;
  out_.ev_lookup_done = d.ev_lookup_done_o;
  out_.ev_fe_err = d.ev_fe_err_rsp_o;
  out_.ev_bad_size = d.ev_bad_size_o;
  out_.ev_bad_release = d.ev_bad_release_o;
  out_.ev_other = d.ev_other_o;
  out_.clk_en = d.clk_en_o;
}

// ---------------------------------------------------------------------------
// Monitors and reference model
// ---------------------------------------------------------------------------

void Env::CheckResetOutputs(const char* where) {
  const Out& o = out_;
  const bool any = o.xlt_req_ready || o.xlt_rsp_valid || o.rel_ready || o.csz_ready || o.lkreq_valid ||
                   o.lkrsp_ready || o.unlock_ready || o.bg_req_ready || o.bg_rsp_valid || o.host_lu_valid ||
                   o.commit_ready || o.excl_req_ready || o.excl_gnt;
  if (any) {
    Fail(Fmt("ready or valid output high in reset (%s): req_rdy %d rsp_vld %d rel_rdy %d csz_rdy %d "
             "lkreq_vld %d lkrsp_rdy %d unlock_rdy %d bg_rdy %d bg_rsp_vld %d lu_vld %d commit_rdy %d "
             "excl_rdy %d excl_gnt %d (inputs: unlock_vld %d lkrsp_vld %d commit_vld %d excl_vld %d bg_vld %d "
             "req_vld %d)",
             where, o.xlt_req_ready, o.xlt_rsp_valid, o.rel_ready, o.csz_ready, o.lkreq_valid, o.lkrsp_ready,
             o.unlock_ready, o.bg_req_ready, o.bg_rsp_valid, o.host_lu_valid, o.commit_ready,
             o.excl_req_ready, o.excl_gnt, in_.unlock_valid, in_.lkrsp_valid, in_.commit_valid,
             in_.excl_req_valid, in_.bg_req_valid, in_.xlt_req_valid));
  }
  if (o.clk_en) Fail(Fmt("clk_en_o high in reset (%s)", where));
}

void Env::ClearModel() {
  for (TagRec& r : tags_) r = TagRec{};
  for (int& n : errtag_pending_) n = 0;
  for (BgRec& b : bgs_) b = BgRec{};
  markers_.clear();
  waiting_lookups_.clear();
  excls_.clear();
  lb_last_free_.clear();
  fifo_obligations_.clear();
  expect_exact_.clear();
  expect_bad_size_.clear();
  expect_bad_release_.clear();
  flush_cond_hist_.clear();
  behind_since_.clear();
  last_commit_.clear();
  host_transfer_prev_ = false;
  work_prev_ = false;
  work_prev_first_ = false;

  // Every environment model shares the reset
  script_reqs_.clear();
  releases_.clear();
  sizes_.clear();
  for (bool& b : size_scheduled_) b = false;
  for (bool& b : release_scheduled_) b = false;
  contexts_.clear();
  script_bg_.clear();
  open_batch_.clear();
  programming_.clear();
  groups_.clear();
  force_close_ = false;
  hold_unlocks_ = false;
}

void Env::CheckStability() {
  const Out& p = prev_out_;
  const Out& o = out_;
  if (p.xlt_rsp_valid && !prev_in_.xlt_rsp_ready &&
      (!o.xlt_rsp_valid || o.rsp_tag != p.rsp_tag || !(o.rsp == p.rsp))) {
    Fail("xlt_rsp dropped or changed before its transfer");
  }
  if (p.lkreq_valid && !prev_in_.lkreq_ready &&
      (!o.lkreq_valid || o.lkreq_cls != p.lkreq_cls || o.lkreq_id != p.lkreq_id || o.lkreq_lpn != p.lkreq_lpn)) {
    Fail("lookup_req dropped or changed before its transfer");
  }
  if (p.bg_rsp_valid && !prev_in_.bg_rsp_ready &&
      (!o.bg_rsp_valid || o.bg_rsp_id != p.bg_rsp_id || o.bg_rsp_cls != p.bg_rsp_cls || !(o.bg_rsp == p.bg_rsp))) {
    Fail("bg_rsp dropped or changed before its transfer");
  }
  if (p.host_lu_valid && !prev_in_.host_lu_ready &&
      (!o.host_lu_valid || o.host_lu_tag != p.host_lu_tag || o.host_lu_lpn != p.host_lu_lpn ||
       o.host_lu_size != p.host_lu_size)) {
    Fail("host_lu dropped or changed before its transfer");
  }
}

void Env::CheckEvents() {
  const uint64_t t = cycle_;
  uint32_t expect = 0;
  auto it = expect_exact_.find(t);
  if (it != expect_exact_.end()) {
    expect = it->second;
    expect_exact_.erase(it);
  }
  if (out_.ev_lookup_done != ((expect & 1u) != 0)) {
    Fail(Fmt("events_o.lookup_done is %d, expected %d", out_.ev_lookup_done, (expect & 1u) != 0));
  }
  if (out_.ev_fe_err != ((expect & 2u) != 0)) {
    Fail(Fmt("events_o.fe_err_rsp is %d, expected %d", out_.ev_fe_err, (expect & 2u) != 0));
  }

  // Drops pulse one or two cycles after the transfer, depending on where the
  // event is counted from, which the document leaves open
  auto window = [&](std::deque<uint64_t>& queue, bool pulse, const char* name) {
    if (pulse) {
      if (queue.empty() || queue.front() + 1 > t) {
        Fail(Fmt("events_o.%s pulsed with no dropped transfer", name));
      } else {
        queue.pop_front();
      }
    }
    while (!queue.empty() && queue.front() + 2 < t) {
      Fail(Fmt("events_o.%s missing for the transfer at cycle %llu", name,
               static_cast<unsigned long long>(queue.front())));
      queue.pop_front();
    }
  };
  window(expect_bad_size_, out_.ev_bad_size, "bad_size");
  window(expect_bad_release_, out_.ev_bad_release, "bad_release");
  if (out_.ev_other) Fail("events_o field outside the front end's four is high");
}

void Env::Sample() {
  const uint64_t t = cycle_;
  bool progress = false;

  CheckStability();
  CheckEvents();

  // Host channels while offline, and after reset
  if (!enable_ && !enable_prev_ && (out_.xlt_req_ready || out_.rel_ready || out_.csz_ready)) {
    Fail("host channel ready while cfg_i.enable is low");
  }
  const uint64_t since_reset = t - reset_end_cycle_ + 1;
  if (since_reset == 1 && (out_.xlt_req_ready || out_.rel_ready || out_.csz_ready || out_.lkrsp_ready ||
                           out_.unlock_ready || out_.bg_req_ready || out_.commit_ready || out_.excl_req_ready)) {
    Fail("a channel is ready in the first cycle after reset");
  }
  if (since_reset == 2 && enable_ && enable_prev_ &&
      !(out_.xlt_req_ready && out_.rel_ready && out_.csz_ready)) {
    Fail(Fmt("host channels not ready in the second cycle after reset (req %d rel %d csz %d)",
             out_.xlt_req_ready, out_.rel_ready, out_.csz_ready));
  }

  // Response
  if (out_.xlt_rsp_valid && !(prev_out_.xlt_rsp_valid && !prev_in_.xlt_rsp_ready)) {
    Trace(Ev::kRspFirstValid, out_.rsp_tag);
  }
  if (out_.xlt_rsp_valid && in_.xlt_rsp_ready) {
    OnRspFire();
    progress = true;
  }

  // Host LU to the packer
  if (out_.host_lu_valid && !(prev_out_.host_lu_valid && !prev_in_.host_lu_ready)) CheckHostLu();
  if (out_.host_lu_valid && in_.host_lu_ready) {
    TagRec& rec = tags_[out_.host_lu_tag];
    if (rec.state == TagState::kWriteReady) {
      rec.state = TagState::kWritePacked;
      auto m = markers_.find(rec.seq);
      if (m != markers_.end()) m->second.packed = true;
    }
    if (open_batch_.empty()) {
      batch_timeout_ = static_cast<uint64_t>(rng.Range(knobs.idle_timeout_min, knobs.idle_timeout_max));
    }
    open_batch_.push_back({out_.host_lu_tag, out_.host_lu_lpn, out_.host_lu_size});
    last_add_ = t;
    progress = true;
  }

  // Lookups to the lookup engine
  if (out_.lkreq_valid && !(prev_out_.lkreq_valid && !prev_in_.lkreq_ready)) CheckLookupIssue();
  if (out_.lkreq_valid) {
    const uint32_t lbn = LbnOf(out_.lkreq_lpn);
    for (const Excl& e : excls_) {
      if (e.held && e.lbn == lbn) {
        Fail(Fmt("lookup_req (class %d id %d) valid for LB %u while its exclusive is held", out_.lkreq_cls,
                 out_.lkreq_id, lbn));
      }
    }
  }
  if (out_.lkreq_valid && in_.lkreq_ready) {
    ++lkreq_fires_;
    Trace(Ev::kLkReqFire, out_.lkreq_id, out_.lkreq_cls);
    Context c{};
    c.cls = out_.lkreq_cls;
    c.id = out_.lkreq_id;
    c.unlock_due = t + static_cast<uint64_t>(rng.Range(knobs.unlock_delay_min, knobs.unlock_delay_max));
    contexts_.push_back(c);
    progress = true;
  }

  if (out_.excl_gnt) {
    OnExclGnt();
    progress = true;
  }
  if (out_.bg_rsp_valid && in_.bg_rsp_ready) {
    OnBgRspFire();
    progress = true;
  }

  // Host inputs, each checked against the state before this cycle
  const bool size_fire = in_.csz_valid && out_.csz_ready;
  const bool req_fire = in_.xlt_req_valid && out_.xlt_req_ready;
  const bool rel_fire = in_.rel_valid && out_.rel_ready;
  if (!enable_ && !enable_prev_ && (size_fire || req_fire || rel_fire)) {
    Fail("host transfer accepted while offline");
  }
  if (size_fire) OnSize();
  if (req_fire) OnRequest();
  if (rel_fire) OnRelease();
  const bool host_transfer = size_fire || req_fire || rel_fire;
  progress = progress || host_transfer;

  // Engine-side inputs
  if (in_.excl_rel_valid) {
    OnExclRel();
    progress = true;
  }
  if (in_.unlock_valid && out_.unlock_ready) {
    OnUnlock();
    progress = true;
  }
  if (in_.lkrsp_valid && out_.lkrsp_ready) {
    OnLookupRsp();
    progress = true;
  }
  if (in_.commit_valid && out_.commit_ready) {
    OnCommit();
    progress = true;
  }
  if (in_.bg_req_valid && out_.bg_req_ready) {
    OnBgReq();
    progress = true;
  }
  if (in_.excl_req_valid && out_.excl_req_ready) {
    OnExclReq();
    progress = true;
  }

  if (in_.excl_req_valid && !out_.excl_req_ready) ++cov_.excl_ready_low;

  // Exclusive requests leave the input skid buffer in order, once none waits
  // and fewer than two are held
  int held = 0;
  bool waiting = false;
  for (const Excl& e : excls_) {
    held += e.held ? 1 : 0;
    waiting = waiting || (e.entered && !e.held);
  }
  for (Excl& e : excls_) {
    if (e.entered) continue;
    if (!waiting && held < 2) {
      e.entered = true;
      e.enter_cycle = t;
    }
    break;
  }

  // Lookups granted earlier on the same LB must follow
  for (size_t i = 0; i < fifo_obligations_.size();) {
    const Obligation& ob = fifo_obligations_[i];
    const TagRec& rec = tags_[ob.tag];
    if (rec.seq != ob.seq || rec.state != TagState::kLookupQueued) {
      fifo_obligations_.erase(fifo_obligations_.begin() + static_cast<long>(i));
      continue;
    }
    if (lkreq_fires_ > ob.deadline) {
      Fail(Fmt("host lookup tag %d not sent although a later lookup to its LB was", ob.tag));
      fifo_obligations_.erase(fifo_obligations_.begin() + static_cast<long>(i));
      continue;
    }
    ++i;
  }

  CheckFlush();
  CheckClockEnable();
  host_transfer_prev_ = host_transfer;

  if (progress) last_progress_ = t;
  CheckWatchdogs();
}

void Env::OnRspFire() {
  const uint64_t t = cycle_;
  const int tag = out_.rsp_tag;
  const Rsp r = out_.rsp;
  Trace(Ev::kRspFire, tag);

  if (r.status == kRspErrTag) {
    if (errtag_pending_[tag] == 0) {
      Fail(Fmt("RspErrTag for tag %d with no refused request", tag));
    } else {
      --errtag_pending_[tag];
    }
    if (r.slot != 0 || r.pua != 0) Fail("RspErrTag with nonzero slot or PUA");
    expect_exact_[t + 1] |= 2u;
    ++cov_.err_tag;
    return;
  }

  TagRec& rec = tags_[tag];
  if (rec.state != TagState::kRspPending) {
    Fail(Fmt("response %s for tag %d in state %s", RspText(r).c_str(), tag, StateName(rec.state)));
    return;
  }
  if (!(r == rec.expect)) {
    Fail(Fmt("tag %d response %s, expected %s", tag, RspText(r).c_str(), RspText(rec.expect).c_str()));
  }
  rec.state = TagState::kDone;
  rec.rsp_cycle = t;
  if (rec.translated) expect_exact_[t + 1] |= 1u;
  if (!rec.translated && (r.status == kRspErrRange || r.status == kRspErrFull)) expect_exact_[t + 1] |= 2u;

  if (knobs.auto_release && !release_scheduled_[tag]) {
    releases_.push_back({tag, t + static_cast<uint64_t>(rng.Range(1, knobs.rel_delay_max))});
    release_scheduled_[tag] = true;
  }
}

void Env::CheckHostLu() {
  const int tag = out_.host_lu_tag;
  const TagRec& rec = tags_[tag];
  Trace(Ev::kHostLuFirstValid, tag);
  if (rec.state != TagState::kWriteReady) {
    Fail(Fmt("host_lu for tag %d in state %s", tag, StateName(rec.state)));
    return;
  }
  if (out_.host_lu_lpn != rec.lpn || out_.host_lu_size != rec.size) {
    Fail(Fmt("host_lu tag %d lpn 0x%llx size %u, expected lpn 0x%llx size %u", tag,
             static_cast<unsigned long long>(out_.host_lu_lpn), out_.host_lu_size,
             static_cast<unsigned long long>(rec.lpn), rec.size));
  }
  for (const auto& [seq, m] : markers_) {
    if (seq < rec.seq && m.lpn == rec.lpn) {
      Fail(Fmt("host_lu tag %d sent while the earlier write of tag %d to its LPN is uncommitted", tag, m.tag));
    }
  }

  // Earlier lookups to the LPN hold their lock by now, so they go out soon
  for (const auto& [seq, other] : waiting_lookups_) {
    if (seq < rec.seq && tags_[other].lpn == rec.lpn) {
      fifo_obligations_.push_back({other, seq, lkreq_fires_ + kIssueBound});
    }
  }
}

void Env::CheckLookupIssue() {
  const uint64_t t = cycle_;
  const int cls = out_.lkreq_cls;
  const int id = out_.lkreq_id;
  const uint32_t lbn = LbnOf(out_.lkreq_lpn);
  Trace(Ev::kLkReqFirstValid, id, cls);

  if (cls == kHost) {
    TagRec& rec = tags_[id];
    if (rec.state != TagState::kLookupQueued) {
      Fail(Fmt("lookup_req for tag %d in state %s", id, StateName(rec.state)));
      return;
    }
    if (out_.lkreq_lpn != rec.lpn) Fail(Fmt("lookup_req for tag %d carries a wrong LPN", id));

    // Read after write, for every write to the LB accepted earlier
    for (const auto& [seq, m] : markers_) {
      if (seq < rec.seq && LbnOf(m.lpn) == lbn) {
        Fail(Fmt("lookup tag %d granted before the earlier write of tag %d to LB %u committed", id, m.tag, lbn));
      }
    }

    // A waiting or held exclusive blocks lookups arriving after it
    for (const Excl& e : excls_) {
      if (e.lbn == lbn && e.entered && e.enter_cycle + kExclSlack <= rec.accept_cycle) {
        Fail(Fmt("lookup tag %d granted past the exclusive on LB %u waiting since cycle %llu", id, lbn,
                 static_cast<unsigned long long>(e.enter_cycle)));
      }
    }

    // Earlier host lookups to the LB were granted first
    for (const auto& [seq, other] : waiting_lookups_) {
      if (seq < rec.seq && LbnOf(tags_[other].lpn) == lbn) {
        fifo_obligations_.push_back({other, seq, lkreq_fires_ + kIssueBound});
      }
    }

    waiting_lookups_.erase(rec.seq);
    rec.state = TagState::kLookupIssued;
    rec.issue_cycle = t;
    if (rec.waited) ++cov_.waited_behind_marker;
    return;
  }

  if (id >= kNumBgIds) {
    Fail(Fmt("lookup_req of class LookupBg with id %d", id));
    return;
  }
  BgRec& b = bgs_[id];
  if (b.state != BgState::kQueued) {
    Fail(Fmt("lookup_req for background id %d with no request", id));
    return;
  }
  if (out_.lkreq_lpn != b.lpn) Fail(Fmt("lookup_req for background id %d carries a wrong LPN", id));
  for (const auto& [seq, m] : markers_) {
    if (LbnOf(m.lpn) == lbn) {
      ++cov_.bg_past_marker;
      break;
    }
  }
  // A waiting or held exclusive parks background lookups arriving after it
  for (const Excl& e : excls_) {
    if (e.lbn == lbn && e.entered && e.enter_cycle + kExclSlack <= b.accept_cycle) {
      Fail(Fmt("background id %d granted past the exclusive on LB %u waiting since cycle %llu", id, lbn,
               static_cast<unsigned long long>(e.enter_cycle)));
    }
  }
  for (const Excl& e : excls_) {
    if (!e.held && e.lbn == lbn) {
      ++cov_.bg_past_waiting_excl;
      break;
    }
  }
  b.state = BgState::kIssued;
  b.issue_cycle = t;
}

void Env::OnExclGnt() {
  const uint64_t t = cycle_;
  Trace(Ev::kExclGnt, -1);
  Excl* e = nullptr;
  for (Excl& x : excls_) {
    if (!x.held) {
      e = &x;
      break;
    }
  }
  if (e == nullptr) {
    Fail("excl_gnt_o with no exclusive request waiting");
    return;
  }
  const uint32_t lbn = e->lbn;

  // Exclusivity against readers and other holders
  for (int tag = 0; tag < kNumTags; ++tag) {
    if (tags_[tag].state == TagState::kLookupIssued && LbnOf(tags_[tag].lpn) == lbn) {
      Fail(Fmt("exclusive on LB %u granted while host lookup tag %d holds its shared lock", lbn, tag));
    }
  }
  for (int id = 0; id < kNumBgIds; ++id) {
    if (bgs_[id].state == BgState::kIssued && LbnOf(bgs_[id].lpn) == lbn) {
      Fail(Fmt("exclusive on LB %u granted while background id %d holds its shared lock", lbn, id));
    }
  }
  for (const Excl& x : excls_) {
    if (x.held && x.lbn == lbn) Fail(Fmt("second exclusive granted on LB %u", lbn));
  }
  if (t < e->accept_cycle + 1) Fail("excl_gnt_o in the cycle of its request");

  // A waiting exclusive is granted soon after the last unlock or release on its LB
  if (e->entered) {
    const auto unlock = lb_last_free_.find(lbn);
    const uint64_t from = std::max(e->enter_cycle, unlock == lb_last_free_.end() ? 0 : unlock->second);
    cov_.excl_gnt_delay_max = std::max(cov_.excl_gnt_delay_max, t - from);
    if (t > from + kExclGrantBound) {
      Fail(Fmt("exclusive on LB %u granted %llu cycles after it waited and the last unlock or release on its LB", lbn,
               static_cast<unsigned long long>(t - from)));
    }
  }

  if (!e->entered) {
    e->entered = true;
    e->enter_cycle = t;
  }
  e->held = true;
  e->gnt_cycle = t;
  int held = 0;
  for (const Excl& x : excls_) held += x.held ? 1 : 0;
  if (held > 2) Fail(Fmt("%d exclusive locks held at once", held));
  ++cov_.excl_grants;
  for (const auto& [seq, m] : markers_) {
    if (LbnOf(m.lpn) == lbn) {
      ++cov_.excl_with_markers;
      break;
    }
  }

  for (Group& g : groups_) {
    if (g.state == 1) {
      g.state = 2;
      g.done_cycle = t;
      for (const Lu& lu : g.lus) {
        const uint64_t write_seq = tags_[lu.tag].seq;
        for (const auto& [seq, tag] : waiting_lookups_) {
          if (seq < write_seq && tags_[tag].lpn == lu.lpn) {
            Fail(Fmt("exclusive granted to commit tag %d while the earlier lookup tag %d to its LPN waits", lu.tag,
                     tag));
          }
        }
      }
      break;
    }
  }
}

void Env::OnBgRspFire() {
  const int id = out_.bg_rsp_id;
  Trace(Ev::kBgRspFire, id, kBg);
  if (id >= kNumBgIds || bgs_[id].state != BgState::kRspPending) {
    Fail(Fmt("bg_rsp for background id %d with no result pending", id));
    return;
  }
  BgRec& b = bgs_[id];
  if (out_.bg_rsp_cls != kBg || !(out_.bg_rsp == b.expect)) {
    Fail(Fmt("bg_rsp id %d class %d %s, expected class 1 %s", id, out_.bg_rsp_cls, RspText(out_.bg_rsp).c_str(),
             RspText(b.expect).c_str()));
  }
  b = BgRec{};
}

void Env::OnSize() {
  const int tag = in_.csz_tag;
  TagRec& rec = tags_[tag];
  Trace(Ev::kSizeFire, tag);
  size_scheduled_[tag] = false;
  if (rec.state != TagState::kWriteWaitSize) {
    ExpectEvent(expect_bad_size_, cycle_);
    ++cov_.bad_size;
    return;
  }
  rec.state = TagState::kWriteReady;
  rec.size = in_.csz_size;
  for (const auto& [seq, other] : waiting_lookups_) {
    if (seq < rec.seq && tags_[other].lpn == rec.lpn) {
      ++cov_.held_for_lookup;
      break;
    }
  }
  for (const auto& [seq, m] : markers_) {
    if (seq < rec.seq && m.lpn == rec.lpn) {
      ++cov_.held_rewrites;
      break;
    }
  }
}

void Env::OnRequest() {
  const int tag = in_.xlt_req_tag;
  const uint64_t lpn = in_.xlt_req_lpn;
  const bool write = in_.xlt_req_op == 1;
  Trace(Ev::kReqFire, tag);
  if (cycle_ >= debug_from_ && cycle_ <= debug_to_) {
    printf("  [%llu]   op %d lpn 0x%llx\n", static_cast<unsigned long long>(cycle_), in_.xlt_req_op,
           static_cast<unsigned long long>(lpn));
  }
  const uint64_t seq = ++seq_;

  TagRec& rec = tags_[tag];
  if (rec.state != TagState::kFree) {
    ++errtag_pending_[tag];
    return;
  }
  rec = TagRec{};
  rec.write = write;
  rec.lpn = lpn;
  rec.seq = seq;
  rec.accept_cycle = cycle_;

  if (LbnOf(lpn) >= knobs.lb_count) {
    rec.state = TagState::kRspPending;
    rec.expect = {kRspErrRange, 0, 0};
    ++cov_.err_range;
    return;
  }
  if (write && drive_full_held_) {
    rec.state = TagState::kRspPending;
    rec.expect = {kRspErrFull, 0, 0};
    ++cov_.err_full;
    return;
  }
  const uint32_t lbn = LbnOf(lpn);
  if (!write) {
    rec.state = TagState::kLookupQueued;
    for (const auto& [s, m] : markers_) {
      if (LbnOf(m.lpn) == lbn) {
        rec.waited = true;
        break;
      }
    }
    waiting_lookups_[seq] = tag;
    ++cov_.lookups;
  } else {
    rec.state = TagState::kWriteWaitSize;
    Marker marker{tag, lpn, false, false, false};
    for (const auto& [s, m] : markers_) marker.rewrite = marker.rewrite || m.lpn == lpn;
    // The front end sees a commit a few cycles after its transfer
    auto commit = last_commit_.find(lpn);
    marker.maybe_rewrite = !marker.rewrite && commit != last_commit_.end() && cycle_ - commit->second < kFlushWindow;
    markers_[seq] = marker;
    ++cov_.writes;
  }
}

void Env::OnRelease() {
  const int tag = in_.rel_tag;
  TagRec& rec = tags_[tag];
  if (rel_from_schedule_) release_scheduled_[tag] = false;
  if (rec.state != TagState::kDone) {
    ExpectEvent(expect_bad_release_, cycle_);
    ++cov_.bad_release;
    return;
  }
  if (rec.rsp_cycle == cycle_) ++cov_.same_cycle_release;
  rec = TagRec{};
}

void Env::OnUnlock() {
  const int cls = in_.unlock_cls;
  const int id = in_.unlock_id;
  Trace(Ev::kUnlockFire, id, cls);
  for (Context& c : contexts_) {
    if (c.cls == cls && c.id == id && !c.unlocked) {
      c.unlocked = true;
      c.rsp_due = cycle_ + static_cast<uint64_t>(rng.Range(knobs.rsp_delay_min, knobs.rsp_delay_max));
      break;
    }
  }
  if (cls == kHost) {
    TagRec& rec = tags_[id];
    if (rec.state == TagState::kLookupIssued) {
      rec.state = rec.rsp_early ? TagState::kRspPending : TagState::kLookupUnlocked;
      rec.unlock_cycle = cycle_;
      lb_last_free_[LbnOf(rec.lpn)] = cycle_;
    }
  } else {
    BgRec& b = bgs_[id];
    if (b.state == BgState::kIssued) {
      lb_last_free_[LbnOf(b.lpn)] = cycle_;
      b.state = b.rsp_early ? BgState::kRspPending : BgState::kUnlocked;
      b.unlock_cycle = cycle_;
    }
  }
}

void Env::OnLookupRsp() {
  const int cls = in_.lkrsp_cls;
  const int id = in_.lkrsp_id;
  Trace(Ev::kLkRspFire, id, cls);
  for (size_t i = 0; i < contexts_.size(); ++i) {
    if (contexts_[i].cls == cls && contexts_[i].id == id) {
      contexts_.erase(contexts_.begin() + static_cast<long>(i));
      break;
    }
  }
  // A result sent with its unlock may be taken first; it then waits inside
  // for the unlock
  if (cls == kHost) {
    TagRec& rec = tags_[id];
    if (rec.state != TagState::kLookupUnlocked && rec.state != TagState::kLookupIssued) {
      Fail(Fmt("lookup_rsp for tag %d taken in state %s", id, StateName(rec.state)));
      return;
    }
    rec.translated = true;
    rec.expect = in_.lkrsp.status == kRspOk ? in_.lkrsp : Rsp{in_.lkrsp.status, 0, 0};
    if (rec.state == TagState::kLookupUnlocked) {
      rec.state = TagState::kRspPending;
    } else {
      rec.rsp_early = true;
    }
  } else {
    BgRec& b = bgs_[id];
    if (b.state != BgState::kUnlocked && b.state != BgState::kIssued) {
      Fail(Fmt("lookup_rsp for background id %d with no lookup sent", id));
      return;
    }
    b.expect = in_.lkrsp;
    if (b.state == BgState::kUnlocked) {
      b.state = BgState::kRspPending;
    } else {
      b.rsp_early = true;
    }
  }
}

void Env::OnCommit() {
  const int tag = in_.commit_tag;
  Trace(Ev::kCommitFire, tag);
  TagRec& rec = tags_[tag];
  if (rec.state == TagState::kWritePacked) {
    markers_.erase(rec.seq);
    last_commit_[rec.lpn] = cycle_;
    rec.state = TagState::kRspPending;
    rec.commit_cycle = cycle_;
    rec.expect = in_.commit.status == kRspOk ? in_.commit : Rsp{in_.commit.status, 0, 0};
    ++cov_.commits;
  } else {
    Fail(Fmt("update engine model committed tag %d in state %s", tag, StateName(rec.state)));
  }
  if (!groups_.empty()) {
    Group& g = groups_.front();
    ++g.next;
    if (g.next == g.lus.size()) g.done_cycle = cycle_;
  }
}

void Env::OnBgReq() {
  const int id = in_.bg_req_id;
  Trace(Ev::kBgReqFire, id, kBg);
  BgRec& b = bgs_[id];
  if (b.state != BgState::kFree) {
    Fail(Fmt("background model reused id %d", id));
    return;
  }
  b.state = BgState::kQueued;
  b.lpn = in_.bg_req_lpn;
  b.accept_cycle = cycle_;
  ++cov_.bg_lookups;
}

void Env::OnExclReq() {
  Trace(Ev::kExclReqFire, static_cast<int>(in_.excl_req_lbn));
  excls_.push_back({in_.excl_req_lbn, cycle_, false, 0, false, 0});
  for (Group& g : groups_) {
    if (g.state == 0) {
      g.state = 1;
      break;
    }
  }
}

void Env::OnExclRel() {
  const uint32_t lbn = in_.excl_rel_lbn;
  Trace(Ev::kExclRel, static_cast<int>(lbn));
  bool found = false;
  lb_last_free_[lbn] = cycle_;
  for (size_t i = 0; i < excls_.size(); ++i) {
    if (excls_[i].held && excls_[i].lbn == lbn) {
      excls_.erase(excls_.begin() + static_cast<long>(i));
      found = true;
      break;
    }
  }
  if (!found) Fail(Fmt("update engine model released LB %u without holding it", lbn));
  for (const Excl& e : excls_) {
    if (!e.held && e.lbn == lbn) ++cov_.excl_handover;
  }
  if (!groups_.empty()) groups_.pop_front();
}

void Env::CheckFlush() {
  const uint64_t t = cycle_;
  std::map<uint32_t, uint64_t> first_packed;
  for (const auto& [seq, m] : markers_) {
    if (!m.packed) continue;
    const uint32_t lbn = LbnOf(m.lpn);
    if (first_packed.find(lbn) == first_packed.end()) first_packed[lbn] = seq;
  }

  // Each lookup must have waited behind a packed write for the whole window,
  // because a new lookup reaches the lock table a few cycles after its transfer
  bool cond = false;
  bool long_wait = false;
  std::map<uint64_t, uint64_t> behind;
  for (const auto& [seq, tag] : waiting_lookups_) {
    auto it = first_packed.find(LbnOf(tags_[tag].lpn));
    if (it == first_packed.end() || it->second > seq) continue;
    cond = true;
    auto since = behind_since_.find(seq);
    const uint64_t start = since == behind_since_.end() ? t : since->second;
    behind[seq] = start;
    if (t - start >= kFlushWindow) long_wait = true;
  }

  // A write to the LPN of a packed, uncommitted write is held until that commit,
  // and once packed it keeps the batch closing until its own commit
  bool loose = false;
  for (const auto& [seq, m] : markers_) {
    if (!m.packed) continue;
    loose = loose || m.maybe_rewrite;
    if (m.rewrite) {
      cond = true;
      auto since = behind_since_.find(seq);
      const uint64_t start = since == behind_since_.end() ? t : since->second;
      behind[seq] = start;
      if (t - start >= kFlushWindow) long_wait = true;
    }
    for (auto later = markers_.upper_bound(seq); later != markers_.end(); ++later) {
      if (later->second.lpn != m.lpn) continue;
      cond = true;
      auto since = behind_since_.find(later->first);
      const uint64_t start = since == behind_since_.end() ? t : since->second;
      behind[later->first] = start;
      if (t - start >= kFlushWindow) long_wait = true;
      break;
    }
  }
  behind_since_.swap(behind);

  if (cycle_ >= debug_from_ && cycle_ <= debug_to_) {
    printf("  [%llu] flush %d cond %d:", static_cast<unsigned long long>(cycle_), out_.flush, cond);
    for (const auto& [seq, start] : behind_since_) {
      auto lookup = waiting_lookups_.find(seq);
      const bool is_lookup = lookup != waiting_lookups_.end();
      printf(" %c%d since %llu", is_lookup ? 'L' : 'W', is_lookup ? lookup->second : markers_[seq].tag,
             static_cast<unsigned long long>(start));
    }
    printf("\n");
  }

  if (out_.flush) ++cov_.flush_cycles;
  flush_cond_hist_.push_back(cond || loose);
  if (flush_cond_hist_.size() > kFlushWindow) flush_cond_hist_.pop_front();
  bool none = true;
  for (bool c : flush_cond_hist_) none = none && !c;
  if (long_wait && !out_.flush) Fail("flush_o low while a request has waited behind a packed write");
  if (none && flush_cond_hist_.size() == kFlushWindow && out_.flush) {
    Fail("flush_o high with no request waiting behind a packed write and no packed rewrite");
  }
}

void Env::CheckClockEnable() {
  // Host channels enter always-clocked skid buffers, so their valids count from
  // the cycle after the transfer. clk_en_o repeats the enable one cycle late,
  // so it is checked against the work of the cycle before.
  const bool first = cycle_ == reset_end_cycle_;
  const bool work = in_.lkrsp_valid || in_.unlock_valid || in_.bg_req_valid || in_.commit_valid ||
                    in_.excl_req_valid || in_.excl_rel_valid ||
                    out_.xlt_rsp_valid || out_.bg_rsp_valid || out_.lkreq_valid || out_.host_lu_valid ||
                    host_transfer_prev_ || first;
  if (work_prev_ && !out_.clk_en) {
    const In& i = prev_in_;
    const Out& o = prev_out_;
    Fail(Fmt("clk_en_o low in the cycle after one with work: valids lkrsp %d unlock %d bg %d commit %d "
             "excl %d excl_rel %d, outputs rsp %d bg_rsp %d lkreq %d lu %d, first cycle after reset %d",
             i.lkrsp_valid, i.unlock_valid, i.bg_req_valid, i.commit_valid, i.excl_req_valid, i.excl_rel_valid,
             o.xlt_rsp_valid, o.bg_rsp_valid, o.lkreq_valid, o.host_lu_valid, work_prev_first_));
  }
  work_prev_ = work;
  work_prev_first_ = first;
  if (out_.clk_en) ++cov_.clk_en_cycles;
}

void Env::CheckWatchdogs() {
  const uint64_t t = cycle_;
  if (!Quiet() && t - last_progress_ > kNoProgress) {
    Fail(Fmt("no transfer on any port for %llu cycles with work outstanding",
             static_cast<unsigned long long>(kNoProgress)));
    fatal_ = true;
  }
  for (int tag = 0; tag < kNumTags; ++tag) {
    const TagRec& rec = tags_[tag];
    if (rec.state != TagState::kFree && rec.state != TagState::kDone && t - rec.accept_cycle > kMaxAge) {
      Fail(Fmt("tag %d stuck in state %s since cycle %llu", tag, StateName(rec.state),
               static_cast<unsigned long long>(rec.accept_cycle)));
      fatal_ = true;
    }
  }
  for (int id = 0; id < kNumBgIds; ++id) {
    const BgRec& b = bgs_[id];
    if (b.state != BgState::kFree && t - b.accept_cycle > kMaxAge) {
      Fail(Fmt("background id %d stuck since cycle %llu", id, static_cast<unsigned long long>(b.accept_cycle)));
      fatal_ = true;
    }
  }
}

void Env::AfterCycle() {
  const uint64_t t = cycle_;

  // Channels that transferred drop their valid
  if (in_.xlt_req_valid && out_.xlt_req_ready) in_.xlt_req_valid = false;
  if (in_.rel_valid && out_.rel_ready) in_.rel_valid = false;
  if (in_.csz_valid && out_.csz_ready) in_.csz_valid = false;
  if (in_.unlock_valid && out_.unlock_ready) in_.unlock_valid = false;
  if (in_.lkrsp_valid && out_.lkrsp_ready) in_.lkrsp_valid = false;
  if (in_.bg_req_valid && out_.bg_req_ready) in_.bg_req_valid = false;
  if (in_.commit_valid && out_.commit_ready) in_.commit_valid = false;
  if (in_.excl_req_valid && out_.excl_req_ready) in_.excl_req_valid = false;
  in_.excl_rel_valid = false;

  // Packer closes its batch, some cycles after flush_o rises
  flush_seen_ = out_.flush && !open_batch_.empty() ? flush_seen_ + 1 : 0;
  if (!open_batch_.empty()) {
    bool close = false;
    if (static_cast<int>(open_batch_.size()) >= knobs.batch_max) {
      close = true;
      ++cov_.full_closes;
    } else if (knobs.flush_close && out_.flush && flush_seen_ >= flush_delay_) {
      close = true;
      ++cov_.flush_closes;
    } else if (force_close_ || (knobs.timeout_close && t - last_add_ >= batch_timeout_)) {
      close = true;
      ++cov_.timeout_closes;
    }
    if (close) {
      std::stable_sort(open_batch_.begin(), open_batch_.end(),
                       [](const Lu& a, const Lu& b) { return a.lpn < b.lpn; });
      programming_.push_back({open_batch_, t + static_cast<uint64_t>(rng.Range(knobs.program_min, knobs.program_max))});
      open_batch_.clear();
      force_close_ = false;
      flush_delay_ = static_cast<uint64_t>(rng.Range(0, knobs.flush_delay_max));
    }
  }

  // Programmed batches go to the update engine one LB group at a time
  while (!programming_.empty() && programming_.front().ready <= t) {
    Group g;
    for (const Lu& lu : programming_.front().lus) {
      if (!g.lus.empty() && LbnOf(lu.lpn) != g.lbn) {
        groups_.push_back(g);
        g = Group{};
      }
      g.lbn = LbnOf(lu.lpn);
      g.hold = rng.Range(0, knobs.excl_hold_max);
      g.lus.push_back(lu);
    }
    if (!g.lus.empty()) groups_.push_back(g);
    programming_.pop_front();
  }

  // Relocation commits hold an exclusive with no host LU
  if (knobs.traffic && rng.Chance(knobs.dummy_excl_rate)) {
    PushExcl(static_cast<uint32_t>(rng.Range(0, knobs.hot_lbs - 1)), rng.Range(0, knobs.excl_hold_max));
  }

  // Compressor answers every write that waits for its size
  if (knobs.auto_sizes) {
    for (int tag = 0; tag < kNumTags; ++tag) {
      if (tags_[tag].state == TagState::kWriteWaitSize && !size_scheduled_[tag]) {
        sizes_.push_back({tag, t + static_cast<uint64_t>(rng.Range(1, knobs.size_delay_max)),
                          static_cast<uint32_t>(rng.Range(1, 4096))});
        size_scheduled_[tag] = true;
      }
    }
  }

  if (knobs.traffic && knobs.disable_rate > 0.0) {
    if (enable_ && rng.Chance(knobs.disable_rate)) enable_ = false;
    else if (!enable_ && rng.Chance(0.02)) enable_ = true;
  }
  if (knobs.traffic && knobs.full_rate > 0.0 && rng.Chance(knobs.full_rate)) drive_full_ = !drive_full_;
  enable_prev_ = top_->cfg_enable_i != 0;
}

void Env::PrintCoverage() const {
  const Coverage& c = cov_;
  printf("  lookups %llu writes %llu commits %llu bg %llu\n", (unsigned long long)c.lookups,
         (unsigned long long)c.writes, (unsigned long long)c.commits, (unsigned long long)c.bg_lookups);
  printf("  errors: tag %llu range %llu full %llu bad_size %llu bad_release %llu same-cycle release %llu\n",
         (unsigned long long)c.err_tag, (unsigned long long)c.err_range, (unsigned long long)c.err_full,
         (unsigned long long)c.bad_size, (unsigned long long)c.bad_release,
         (unsigned long long)c.same_cycle_release);
  printf("  lock: waited behind marker %llu, exclusive grants %llu (with markers %llu, handover %llu), "
         "bg past marker %llu, bg past waiting exclusive %llu, held rewrites %llu, held for a lookup %llu, "
         "excl ready low %llu, longest grant after the last unlock %llu\n",
         (unsigned long long)c.waited_behind_marker, (unsigned long long)c.excl_grants,
         (unsigned long long)c.excl_with_markers, (unsigned long long)c.excl_handover,
         (unsigned long long)c.bg_past_marker, (unsigned long long)c.bg_past_waiting_excl,
         (unsigned long long)c.held_rewrites, (unsigned long long)c.held_for_lookup,
         (unsigned long long)c.excl_ready_low, (unsigned long long)c.excl_gnt_delay_max);
  printf("  packer: closes full %llu flush %llu timeout %llu, flush cycles %llu; resets %llu; clk_en %llu of %llu\n",
         (unsigned long long)c.full_closes, (unsigned long long)c.flush_closes,
         (unsigned long long)c.timeout_closes, (unsigned long long)c.flush_cycles, (unsigned long long)c.resets,
         (unsigned long long)c.clk_en_cycles, (unsigned long long)cycle_);
}

}  // namespace fe
