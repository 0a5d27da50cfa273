// Front-end testbench environment: port models, lock/tag model and checks
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vthb_fe_tb.h"
#include "verilated.h"

namespace fe {

constexpr int kNumTags = 64;
constexpr int kNumBgIds = 16;
constexpr int kPosW = 10;
constexpr uint64_t kPuaMask = (1ull << 40) - 1;
constexpr uint32_t kMaxLbn = (1u << 30) - 1;

enum Status : int {
  kRspOk = 0,
  kRspUnmapped = 1,
  kRspErrRange = 2,
  kRspErrTag = 3,
  kRspErrDesc = 4,
  kRspErrMem = 5,
  kRspErrHeap = 6,
  kRspErrWrite = 7,
  kRspErrFull = 8
};

enum LookupClass : int { kHost = 0, kBg = 1 };

inline uint32_t LbnOf(uint64_t lpn) { return static_cast<uint32_t>(lpn >> kPosW); }
inline uint64_t MakeLpn(uint32_t lbn, uint32_t pos) {
  return (static_cast<uint64_t>(lbn) << kPosW) | (pos & 0x3ff);
}

struct Rsp {
  int status = 0;
  int slot = 0;
  uint64_t pua = 0;
  bool operator==(const Rsp& other) const {
    return status == other.status && slot == other.slot && pua == other.pua;
  }
};

class Rng {
 public:
  explicit Rng(uint64_t seed) : gen_(seed) {}
  uint64_t Bits(int n) { return n >= 64 ? gen_() : (gen_() & ((1ull << n) - 1)); }
  int Range(int lo, int hi) {
    if (hi <= lo) return lo;
    return lo + static_cast<int>(gen_() % static_cast<uint64_t>(hi - lo + 1));
  }
  bool Chance(double p) {
    if (p <= 0.0) return false;
    if (p >= 1.0) return true;
    return std::uniform_real_distribution<double>(0.0, 1.0)(gen_) < p;
  }

 private:
  std::mt19937_64 gen_;
};

// Traffic and environment settings; tests start from these and change a few
struct Knobs {
  // Command engine
  bool traffic = true;
  double req_rate = 0.4;
  double write_frac = 0.5;
  double errtag_rate = 0.02;
  double range_rate = 0.02;
  uint32_t lb_count = 12;
  int hot_lbs = 3;
  int positions = 6;
  double rsp_ready = 0.7;
  int rel_delay_max = 40;
  double rel_same_cycle = 0.1;
  double bad_rel_rate = 0.004;
  bool auto_release = true;
  bool auto_sizes = true;
  int size_delay_max = 60;
  double bad_size_rate = 0.004;
  double size_with_req = 0.02;
  double disable_rate = 0.0;
  double full_rate = 0.0;  // chance per cycle to flip drive_full_i

  // Lookup engine
  double lkreq_ready = 0.7;
  int unlock_delay_min = 0;
  int unlock_delay_max = 30;
  int rsp_delay_min = 0;
  int rsp_delay_max = 20;
  double rsp_with_unlock = 0.1;

  // GC and scrub lookups
  double bg_rate = 0.03;
  double bg_rsp_ready = 0.7;

  // Write packer
  double host_lu_ready = 0.8;
  bool flush_close = true;
  int flush_delay_max = 40;
  bool timeout_close = true;
  int idle_timeout_min = 20;
  int idle_timeout_max = 400;
  int batch_max = 64;
  int program_min = 10;
  int program_max = 200;

  // Update engine
  double commit_rate = 0.7;
  double commit_err_rate = 0.08;
  double dummy_excl_rate = 0.002;
  int excl_outstanding = 3;
  int excl_hold_max = 20;
};

enum class TagState {
  kFree,
  kLookupQueued,
  kLookupIssued,
  kLookupUnlocked,
  kWriteWaitSize,
  kWriteReady,
  kWritePacked,
  kRspPending,
  kDone
};

struct TagRec {
  TagState state = TagState::kFree;
  bool write = false;
  bool translated = false;
  uint64_t lpn = 0;
  uint32_t size = 0;
  uint64_t seq = 0;
  uint64_t accept_cycle = 0;
  uint64_t issue_cycle = 0;
  uint64_t unlock_cycle = 0;
  uint64_t commit_cycle = 0;
  uint64_t rsp_cycle = 0;
  bool waited = false;
  bool rsp_early = false;
  Rsp expect;
};

enum class BgState { kFree, kQueued, kIssued, kUnlocked, kRspPending };

struct BgRec {
  BgState state = BgState::kFree;
  uint64_t lpn = 0;
  uint64_t accept_cycle = 0;
  uint64_t issue_cycle = 0;
  uint64_t unlock_cycle = 0;
  bool rsp_early = false;
  Rsp expect;
};

struct Marker {
  int tag = 0;
  uint64_t lpn = 0;
  bool packed = false;
  bool rewrite = false;        // an earlier write to its LPN was uncommitted
  bool maybe_rewrite = false;  // one had committed only a few cycles before
};

struct Excl {
  uint32_t lbn = 0;
  uint64_t accept_cycle = 0;
  bool entered = false;  // past the input skid buffer, waiting in the lock table
  uint64_t enter_cycle = 0;
  bool held = false;
  uint64_t gnt_cycle = 0;
};

// One LU on its way through the packer and the update engine
struct Lu {
  int tag = 0;
  uint64_t lpn = 0;
  uint32_t size = 0;
};

struct Group {
  uint32_t lbn = 0;
  std::vector<Lu> lus;
  bool dummy = false;
  int hold = 0;
  int state = 0;  // 0 queued, 1 requested, 2 held
  size_t next = 0;
  uint64_t done_cycle = 0;
};

// Port trace entries that directed tests look up
enum class Ev {
  kReqFire,
  kRspFirstValid,
  kRspFire,
  kLkReqFirstValid,
  kLkReqFire,
  kUnlockFire,
  kLkRspFire,
  kHostLuFirstValid,
  kSizeFire,
  kCommitFire,
  kExclReqFire,
  kExclGnt,
  kExclRel,
  kBgReqFire,
  kBgRspFire
};

struct TraceEntry {
  uint64_t cycle;
  Ev kind;
  int id;
  int cls;
};

struct Coverage {
  uint64_t lookups = 0;
  uint64_t writes = 0;
  uint64_t commits = 0;
  uint64_t err_tag = 0;
  uint64_t err_range = 0;
  uint64_t err_full = 0;
  uint64_t bad_size = 0;
  uint64_t bad_release = 0;
  uint64_t same_cycle_release = 0;
  uint64_t waited_behind_marker = 0;
  uint64_t excl_grants = 0;
  uint64_t excl_with_markers = 0;
  uint64_t excl_handover = 0;
  uint64_t excl_gnt_delay_max = 0;
  uint64_t bg_lookups = 0;
  uint64_t bg_past_marker = 0;
  uint64_t bg_past_waiting_excl = 0;
  uint64_t held_rewrites = 0;
  uint64_t held_for_lookup = 0;
  uint64_t flush_cycles = 0;
  uint64_t flush_closes = 0;
  uint64_t timeout_closes = 0;
  uint64_t full_closes = 0;
  uint64_t excl_ready_low = 0;
  uint64_t resets = 0;
  uint64_t clk_en_cycles = 0;
};

class Env {
 public:
  Env(int argc, char** argv, uint64_t seed, const Knobs& knobs);
  ~Env();

  // Clocking and reset
  void Tick();
  void Run(uint64_t cycles);
  void Reset(int cycles);
  bool Drain(uint64_t max_cycles);
  void CheckIdleClockOff(int settle, int window);

  // Directed stimulus
  void PushRequest(int op, int tag, uint64_t lpn);
  void PushSize(int tag, uint32_t size);
  void PushRelease(int tag);
  void PushBg(int id, uint64_t lpn);
  void PushExcl(uint32_t lbn, int hold);
  void SetEnable(bool enable) { enable_ = enable; }
  void HoldUnlocks(bool hold) { hold_unlocks_ = hold; }
  void ClosePacker() { force_close_ = true; }

  // Results
  void Fail(const std::string& msg);
  int errors() const { return errors_; }
  bool fatal() const { return fatal_; }
  uint64_t cycle() const { return cycle_; }
  const Coverage& cov() const { return cov_; }
  const TagRec& tag(int t) const { return tags_[t]; }
  const BgRec& bg(int id) const { return bgs_[id]; }
  bool Quiet() const;
  int64_t Find(Ev kind, int id, uint64_t after, int cls = 0) const;
  int64_t FindLast(Ev kind, int id, uint64_t after, uint64_t before, int cls = 0) const;
  void SetTrace(bool on) { trace_on_ = on; }
  void PrintCoverage() const;

  void SetDriveFull(bool full) { drive_full_ = full; }
  Knobs knobs;
  Rng rng;

 private:
  // Port values of one cycle
  struct In {
    bool xlt_req_valid = false;
    int xlt_req_op = 0;
    int xlt_req_tag = 0;
    uint64_t xlt_req_lpn = 0;
    bool xlt_rsp_ready = false;
    bool rel_valid = false;
    int rel_tag = 0;
    bool csz_valid = false;
    int csz_tag = 0;
    uint32_t csz_size = 0;
    bool lkreq_ready = false;
    bool lkrsp_valid = false;
    int lkrsp_cls = 0;
    int lkrsp_id = 0;
    Rsp lkrsp;
    bool unlock_valid = false;
    int unlock_cls = 0;
    int unlock_id = 0;
    bool bg_req_valid = false;
    int bg_req_id = 0;
    uint64_t bg_req_lpn = 0;
    bool bg_rsp_ready = false;
    bool host_lu_ready = false;
    bool commit_valid = false;
    int commit_tag = 0;
    Rsp commit;
    bool excl_req_valid = false;
    uint32_t excl_req_lbn = 0;
    bool excl_rel_valid = false;
    uint32_t excl_rel_lbn = 0;
  };
  struct Out {
    bool xlt_req_ready, xlt_rsp_valid, rel_ready, csz_ready;
    int rsp_tag;
    Rsp rsp;
    bool lkreq_valid;
    int lkreq_cls, lkreq_id;
    uint64_t lkreq_lpn;
    bool lkrsp_ready, unlock_ready, bg_req_ready, bg_rsp_valid;
    int bg_rsp_cls, bg_rsp_id;
    Rsp bg_rsp;
    bool host_lu_valid;
    int host_lu_tag;
    uint64_t host_lu_lpn;
    uint32_t host_lu_size;
    bool flush, commit_ready, excl_req_ready, excl_gnt;
    bool ev_lookup_done, ev_fe_err, ev_bad_size, ev_bad_release, ev_other;
    bool clk_en;
  };

  // Environment models, deciding this cycle's inputs
  void DriveHost();
  void DriveLookupEngine();
  void DriveBg();
  void DrivePacker();
  void DriveUpdateEngine();
  void DriveJunk();
  void Apply();
  void ReadOutputs();

  // Monitors and the reference model
  void Sample();
  void CheckResetOutputs(const char* where);
  void CheckStability();
  void CheckEvents();
  void OnRspFire();
  void CheckHostLu();
  void CheckLookupIssue();
  void OnExclGnt();
  void OnBgRspFire();
  void OnSize();
  void OnRequest();
  void OnRelease();
  void OnUnlock();
  void OnLookupRsp();
  void OnCommit();
  void OnBgReq();
  void OnExclReq();
  void OnExclRel();
  void CheckFlush();
  void CheckClockEnable();
  void CheckWatchdogs();
  void AfterCycle();
  void ClearModel();
  void Trace(Ev kind, int id, int cls = 0);
  void ExpectEvent(std::deque<uint64_t>& queue, uint64_t cycle) { queue.push_back(cycle); }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vthb_fe_tb> top_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  uint64_t reset_end_cycle_ = 0;
  bool enable_ = true;
  bool drive_full_ = false;
  bool drive_full_held_ = false;  // the front end's registered copy
  bool enable_prev_ = true;
  int errors_ = 0;
  bool fatal_ = false;
  uint64_t last_progress_ = 0;
  In in_;
  Out out_{};
  Out prev_out_{};
  In prev_in_;

  // Reference model
  TagRec tags_[kNumTags];
  int errtag_pending_[kNumTags] = {};
  BgRec bgs_[kNumBgIds];
  std::map<uint64_t, Marker> markers_;        // by arrival sequence
  std::map<uint64_t, int> waiting_lookups_;   // host lookups not yet issued
  std::map<uint32_t, uint64_t> lb_last_free_;  // LBN -> last unlock or exclusive release
  std::deque<Excl> excls_;
  uint64_t seq_ = 0;
  uint64_t lkreq_fires_ = 0;
  struct Obligation {
    int tag;
    uint64_t seq;
    uint64_t deadline;
  };
  std::vector<Obligation> fifo_obligations_;
  std::map<uint64_t, uint32_t> expect_exact_;  // cycle -> event bits
  std::deque<uint64_t> expect_bad_size_;
  std::deque<uint64_t> expect_bad_release_;
  std::deque<bool> flush_cond_hist_;
  std::map<uint64_t, uint64_t> behind_since_;  // request sequence -> first cycle behind a packed write
  std::map<uint64_t, uint64_t> last_commit_;   // LPN -> cycle of its last commit
  bool host_transfer_prev_ = false;
  bool work_prev_ = false;
  bool work_prev_first_ = false;
  std::vector<TraceEntry> trace_;
  bool trace_on_ = true;
  uint64_t debug_from_ = 1;
  uint64_t debug_to_ = 0;
  Coverage cov_;

  // Command engine state
  struct PendingRelease {
    int tag;
    uint64_t due;
  };
  struct PendingSize {
    int tag;
    uint64_t due;
    uint32_t size;
  };
  struct ScriptReq {
    int op;
    int tag;
    uint64_t lpn;
  };
  std::deque<ScriptReq> script_reqs_;
  std::vector<PendingRelease> releases_;
  std::vector<PendingSize> sizes_;
  bool size_scheduled_[kNumTags] = {};
  bool release_scheduled_[kNumTags] = {};
  bool rel_from_schedule_ = false;

  // Lookup engine state
  struct Context {
    int cls;
    int id;
    uint64_t unlock_due;
    bool unlock_presented;
    bool unlocked;
    uint64_t rsp_due;
  };
  std::vector<Context> contexts_;
  bool hold_unlocks_ = false;

  // Background requester state
  std::deque<std::pair<int, uint64_t>> script_bg_;

  // Packer and update engine state
  std::vector<Lu> open_batch_;
  uint64_t last_add_ = 0;
  uint64_t batch_timeout_ = 0;
  struct Programming {
    std::vector<Lu> lus;
    uint64_t ready;
  };
  std::deque<Programming> programming_;
  std::deque<Group> groups_;
  bool force_close_ = false;
  uint64_t flush_seen_ = 0;
  uint64_t flush_delay_ = 0;
};

}  // namespace fe
