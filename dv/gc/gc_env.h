// GC testbench: models of the block table, flash, front end, fence tags and packer
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

class Vthb_gc_tb;
class VerilatedContext;

namespace gc {

constexpr int kUnits = 1024;
constexpr int kTags = 64;
constexpr int kGcIds = 8;
constexpr uint64_t kPollBackoff = 256;
constexpr uint32_t kDestPbn = 0x100000;  // relocations and host writes land at and above this PB

struct Knobs {
  // Block table
  double victim_ready = 1.0;
  int victim_delay_min = 1, victim_delay_max = 4;
  double pgs_ready = 1.0;
  int pgs_delay_min = 1, pgs_delay_max = 4;
  double blk_ready = 1.0;
  // Flash
  double cmd_ready = 1.0;
  int read_lat_min = 20, read_lat_max = 40;
  int erase_lat_min = 50, erase_lat_max = 100;
  double cpl_gap = 0.0;  // chance of not offering a due completion in a cycle
  double p_erased = 0.0;
  double p_uncorrectable = 0.0;  // per unit
  double p_erase_fail = 0.0;
  // Front end
  double bg_ready = 1.0;
  int bg_lat_min = 8, bg_lat_max = 16;
  double p_lookup_err = 0.0;
  uint64_t lookup_err_nth = 0;  // this answer (counted from 1) fails in any case
  // Packer and update engine
  double lu_ready = 1.0;
  int upd_delay_min = 20, upd_delay_max = 60;
  double p_upd_fail = 0.0;
  // Host traffic on the victim's LPNs, per cycle
  double p_overwrite = 0.0;
  double p_trim = 0.0;
  // Fence tags
  double p_tag_grant = 0.0;
  int hold_min = 1, hold_max = 100;
  // Victim contents
  double p_valid = 0.7;  // LU still mapped where its OOB says
  double p_dup = 0.05;   // LU repeats an LPN already in the victim
  double p_single = 0.1;  // PU with one uncompressed LU
  double p_short = 0.0;   // victim programmed only up to a random unit, as after recovery
  // Checkpoints: a request is served after a delay; hold then stays high
  // until GC is quiet and for a while after, and the floors move up
  int ckpt_lat_min = 20, ckpt_lat_max = 400;
  int quiet_stay_min = 10, quiet_stay_max = 300;
  double p_hold = 0.0;  // chance per idle cycle of a checkpoint GC did not ask for
  double p_ckpt_fail = 0.0;  // chance that a checkpoint ends without a commit
  int release_gap_max = 4;   // cycles between the checkpoint release's takes
  // Scrub fence: cycles to the acknowledge, and pending after the close
  int ack_lat_min = 0, ack_lat_max = 0;
  int pending_min = 0, pending_max = 0;
  double p_pending = 0.0;  // chance per cycle that unrelated scrub programs are pending
};

constexpr uint64_t kNoFloor = ~0ull;
constexpr uint64_t kDefaultSerial = 0x5e41a1u;

struct Loc {
  uint64_t pua = 0;
  int slot = 0;
  bool operator==(const Loc& o) const { return pua == o.pua && slot == o.slot; }
  bool operator<(const Loc& o) const { return pua != o.pua ? pua < o.pua : slot < o.slot; }
};

struct OobLu {
  uint64_t lpn;
  int offset;
  int size;
};

struct Unit {
  int kind = 0;  // 0 programmed, 1 never programmed, 2 uncorrectable
  std::vector<OobLu> lus;
  int end = 0;
};

struct Victim {
  uint32_t pbn = 0;
  uint64_t serial = kDefaultSerial;
  int ckpt_reqs = 0;
  bool fence_raised = false;
  bool fence_acked = false;
  int closes = 0;
  bool pending_low_after_close = false;
  bool erase_done = false;
  std::vector<Unit> units;
  int end_unit = 0;  // one past the last programmed unit
  int maxpgs = 0;    // LUs in the programmed units
  bool uncorrectable = false;
  bool erase_fail = false;
  bool erased = false;
  bool blk_op_seen = false;
  bool abandoned = false;  // given up with no erase and no block-table operation
  bool err_in_scan = false;  // a lookup of the current scan was answered with an error
  int err_scans = 0;         // earlier scans with a failed lookup
  bool parked = false;       // returned with BlkClose
  bool read_failed = false;  // an OOB read came back uncorrectable
  uint64_t fail_cycle = 0;   // the first uncorrectable completion
  uint64_t last_read_cycle = 0;
  bool retired = false;      // BlkBad without an erase
  // Set aside with checkpoints on: when the block table took BlkAside, whether
  // it was below its floor then, released by a checkpoint's end, and taken by
  // the release (or erased by GC with checkpoints off)
  bool set_aside = false;
  uint64_t aside_cycle = 0;
  bool low = false;
  bool released = false;
  bool taken = false;
  bool interrupted = false;  // a reset cut the last scan short
  // Resolution: tags held when curpgs reached zero, with their release counts then
  bool resolved = false;
  std::vector<std::pair<int, uint64_t>> fence;
  // Per scan
  int scans = 0;
  std::set<int> units_read;
  std::map<Loc, int> relocated;
  std::map<Loc, int> answered;          // lookups answered with this location
  std::map<uint64_t, int> lookups;      // lookups per LPN
  uint64_t first_read_cycle = 0, last_reloc_cycle = 0;
};

struct Stats {
  uint64_t cycles = 0, clk_en_cycles = 0;
  uint64_t reads = 0, lookups = 0, relocations = 0, applied = 0, erases = 0, blk_ops = 0;
  uint64_t stale_expected = 0, ambiguous = 0, mem_err = 0, overwrites = 0;
  int max_reads_out = 0, max_lookups_out = 0;
  uint64_t sum_reads_out = 0, sum_lookups_out = 0, busy_cycles = 0;
  uint64_t scan_cycles = 0, scan_relocs = 0;
  uint64_t polls = 0, polls_after_scan = 0, polls_after_answer = 0;
  uint64_t min_scan_gap = UINT64_MAX, min_answer_gap = UINT64_MAX;
  uint64_t ckpt_reqs = 0, ckpts = 0, hold_cycles = 0, quiet_cycles = 0;
  uint64_t commits = 0, fails = 0, set_aside = 0, aside_taken = 0, own_releases = 0;
  uint64_t max_batch = 0;
  uint64_t hold_dropped = 0;  // cycles with set-aside PBs and aside_o low
  uint64_t parked = 0, scan_closes = 0;
  uint64_t work_in_hold = 0;  // reads, lookups and relocations taken while hold was high
  uint64_t fences = 0, closes = 0, fence_wait_cycles = 0;
  uint64_t uncorrectable_cpls = 0, erased_ops = 0;
  uint64_t ev_victim_done = 0, ev_relocated = 0, ev_uncorrectable = 0;
  // Latencies of the last victim: answer to first read, zero poll to erase
  uint64_t victim_to_read = 0, zero_to_erase = 0;
};

class Env {
 public:
  Env(int argc, char** argv, uint64_t seed, const Knobs& knobs);
  ~Env();

  Knobs knobs;
  Stats stats;
  bool gc_needed = false;
  bool enable = true;
  bool ckpt_on = false;
  bool host_stall = false;
  bool pool_dry = false;
  bool lost = false;  // the block table's counts are lost

  // Adds a victim to the block table's list, filled from the knobs
  int AddVictim(uint32_t pbn, uint64_t serial = kDefaultSerial);
  // Floors in force, and the ones the next checkpoint gives
  uint64_t floor[3] = {kNoFloor, kNoFloor, kNoFloor};
  uint64_t next_floor[3] = {kNoFloor, kNoFloor, kNoFloor};
  bool hold() const { return hold_; }
  Victim& victim(int i) { return victims_[i]; }
  int num_victims() const { return static_cast<int>(victims_.size()); }

  void Reset(int cycles);
  void Tick();
  // Runs until every listed victim is done and GC is idle, or the bound
  bool RunVictims(uint64_t bound);
  // Runs checkpoints until every set-aside victim has been taken for its erase
  bool DrainAside(uint64_t bound);
  // Set-aside victims not yet taken
  int AsideLeft() const;
  // Final checks of every victim
  void CheckEnd();

  void Error(const std::string& what);
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  bool busy() const;
  bool clk_en() const;
  bool first_cycle_quiet() const { return first_cycle_quiet_; }
  void SetGcNeeded(bool v) { gc_needed = v; }

 private:
  struct Pending {
    uint64_t due;
    int id;
    uint64_t a;  // flash: pua; front end: LPN
    int op;
  };

  double Uniform();
  int Range(int lo, int hi);
  void Drive();
  void Sample();
  void Settle();
  void SetMap(uint64_t lpn, const Loc* loc);
  void Overwrite();
  void OnRead(int tag, uint64_t pua);
  void OnErase(int tag, uint64_t pua);
  void OnReloc();
  void OnBlkOp();
  void SampleCkpt();
  void SampleFence();
  void CheckScan(Victim& v, bool final);
  void ScanEvent();
  void CheckPoll();
  void StartScan(Victim& v);
  Victim* current();
  uint32_t PbOf(uint64_t pua) const { return static_cast<uint32_t>(pua >> 10); }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthb_gc_tb> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool in_reset_ = false;
  bool first_cycle_quiet_ = true;
  int after_reset_ = 0;

  // Directory and referenced LUs per PB
  std::unordered_map<uint64_t, Loc> map_;
  std::unordered_map<uint32_t, int> curpgs_;
  uint64_t next_lpn_ = 0x1000;
  uint64_t next_dest_ = 0;

  std::vector<Victim> victims_;
  std::deque<int> victim_list_;
  int current_ = -1;

  // Block table ports
  int victim_rsp_delay_ = -1;
  int pgs_rsp_delay_ = -1;
  uint32_t pgs_pbn_ = 0;
  bool pgs_req_prev_ = false;
  bool victim_ready_ = false, pgs_ready_ = false, blk_ready_ = false;
  int erase_status_ = -1;  // status of the last erase of the current victim

  // Flash
  bool cmd_ready_ = false;
  std::vector<Pending> flash_pending_;
  bool cpl_valid_ = false;
  std::vector<uint32_t> cpl_words_;
  int cpl_tag_ = 0;
  int cpl_op_ = 0;
  std::vector<bool> tag_out_;
  int reads_out_ = 0;

  // Front end
  bool bg_ready_ = false;
  std::vector<Pending> bg_pending_;
  bool rsp_valid_ = false;
  uint64_t rsp_word_ = 0;
  int rsp_id_ = 0;
  std::vector<bool> id_out_;
  uint64_t answers_ = 0;
  uint64_t victim_answer_cycle_ = 0, zero_answer_cycle_ = 0;
  bool first_read_due_ = false;

  // Packer and update engine
  bool lu_ready_ = false;
  struct Reloc {
    uint64_t due;
    uint64_t lpn;
    Loc src;
  };
  std::deque<Reloc> upd_queue_;

  // Last scan event at the ports and last curpgs answer
  bool scan_event_seen_ = false, poll_answered_ = false, polled_since_scan_ = false;
  uint64_t scan_event_cycle_ = 0, poll_answer_cycle_ = 0;

  // Fence tags: held until hold_until, then released; the bit falls two cycles later
  std::vector<int> tag_state_;  // 0 low, 1 held, 2 released
  std::vector<uint64_t> tag_time_;
  std::vector<uint64_t> release_count_;

  // Checkpoint model: 0 idle, 1 requested, 2 hold until quiet, 3 quiet
  int ckpt_state_ = 0;
  uint64_t ckpt_time_ = 0;
  bool ckpt_again_ = false;
  bool hold_ = false;
  bool prev_hold_ = false;
  bool ckpt_done_ = false;
  bool prev_erase_valid_ = false;
  bool prev_blk_valid_ = false;
  bool erase_out_ = false;
  uint64_t hold_start_ = 0;
  bool quiet_seen_ = false;
  bool Barred(const Victim& v) const;
  bool ckpt_commit_ = false, ckpt_fail_ = false;
  uint64_t quiet_cycle_ = 0;
  bool asked_ = false;         // GC asked and no checkpoint has ended since
  bool release_phase_ = false;  // the checkpoint unit's release takes released PBs
  int release_wait_ = 0;
  bool take_ = false;
  bool take_next_ = false;
  bool prev_take_ = false;
  unsigned fails_in_row_ = 0;
  unsigned hold_history_ = 0;
  uint32_t take_pbn_ = 0;
  int ckpt_off_cycles_ = 0;
  int releasing_ = -1;          // victim whose released PB GC erases itself
  bool releasing_fail_ = false;
  std::map<uint32_t, int> aside_;  // PBN of a set-aside victim, not yet taken
  void SampleAside();

  // Scrub model
  bool fence_ack_ = false;
  int ack_delay_ = -1;
  bool scrub_pending_ = false;
  uint64_t pending_until_ = 0;
  bool prev_fence_ = false;
  uint32_t prev_fence_pbn_ = 0;
  uint64_t fence_ = 0;
  bool rel_fire_ = false;
  int rel_tag_ = 0;
};

}  // namespace gc
