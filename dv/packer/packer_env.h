// Write packer testbench: drivers, environment models and checkers
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vthb_packer_tb.h"
#include "packer_model.h"
#include "verilated.h"

namespace packer {

// Environment settings; rates are probabilities per cycle
struct Knobs {
  double lu_rate[kNumStreams] = {0.5, 0.0, 0.0};
  double size_full = 0.15;   // share of 4,096-byte LUs
  double size_tiny = 0.15;   // share of LUs of 1 to 64 bytes
  std::vector<int> size_set; // when set, sizes are drawn from it alone
  int lb_span = 8;           // LBs that host and GC LPNs are drawn from
  int scrub_run_max = 40;    // LUs per scrub LB
  double cmd_ready = 1.0;
  int cpl_delay_min = 5;
  int cpl_delay_max = 60;
  double cpl_valid = 1.0;    // chance to present a due completion
  double fail_rate = 0.0;
  double upd_ready = 1.0;
  double blk_ready = 1.0;
  double pb_req_ready = 1.0;
  int grant_delay_min = 2;
  int grant_delay_max = 20;
  bool host_stall = false;   // block table holds host grants (free pool at the reserve)
  // After a stream's first two grants, only replacements are granted (pool at
  // the reserve for every stream)
  bool repl_only = false;
  int timeout = 0;
  double flush_rate = 0.0;
  double close_rate = 0.0;
  // Checkpoint holds of hold_min to hold_max cycles, started at hold_rate per
  // cycle; a hold of hold_live or more cycles must reach the quiet point
  double hold_rate = 0.0;
  int hold_min = 50;
  int hold_max = 2000;
  int hold_live = 1000;
  double arm_rate = 0.0;       // chance per cycle to flip scrub_arm_i
  int pending_lag = -1;        // cycles scrub_pending_o may trail the model, -1 unchecked
  bool room_exact = false;     // scrub_room_o must equal the model, not only imply it
  bool fail_pu0_once = false;  // the first completion of PU 0 of every batch fails
};

struct Program {
  int stream = 0;
  int batch = 0;  // batch id
  int pu = 0;
  uint64_t pua = 0;
  uint64_t due = 0;
  int local_tag = 0;
};

struct Batch {
  int id = 0;
  int stream = 0;
  std::vector<Lu> lus;  // sorted
  std::vector<PuPlan> pus;
  std::vector<int> lu_pu;
  std::vector<int> lu_slot;
  std::vector<bool> last;
  std::vector<int> pu_state;  // 0 not issued, 1 in flight, 2 done, 3 failed, 4 dropped (scrub)
  std::vector<uint64_t> pu_pua;
  std::vector<uint64_t> pu_seq;     // sequence number of the PU's first program
  std::vector<uint64_t> pu_serial;  // serial of the PB of that program
  int next_first = 0;
  int done = 0;
  size_t out_pos = 0;
  uint64_t close_edge = 0;
  bool full_close = false;
};

struct PbModel {
  uint64_t pbn = 0;
  uint64_t serial = 0;
  int stream = 0;
  int units = 0;
  bool used = false;
  bool left = false;
  bool bad = false;
  bool closed = false;
  bool taken = false;  // the packer has taken a failure of this PB
  int grace = 0;       // programs still allowed after that
  int in_flight = 0;
};

struct Stats {
  uint64_t accepted[kNumStreams] = {0, 0, 0};
  uint64_t programs = 0;
  uint64_t retries = 0;
  uint64_t failures = 0;
  uint64_t scrub_dropped_lus = 0;  // scrub LUs left out of their groups
  uint64_t beats = 0;
  uint64_t batches[kNumStreams] = {0, 0, 0};
  uint64_t full_closes = 0;
  uint64_t other_closes = 0;
  uint64_t pb_closes = 0;
  uint64_t bad_ops = 0;
  uint64_t clk_en_cycles = 0;
  uint64_t cycles = 0;
  uint64_t stream_programs[kNumStreams] = {0, 0, 0};
  uint64_t first_program_edge = 0;
  uint64_t last_completion_edge = 0;
  uint64_t first_beat_edge = 0;
  uint64_t hold_cycles = 0;
  uint64_t holds = 0;
  uint64_t quiet_cycles = 0;
  uint64_t quiet_points = 0;
  uint64_t snapshot_banks = 0;      // stream starts checked against a batch
  uint64_t snapshot_fallbacks = 0;  // stream starts checked against held PBs
  uint64_t pb_requests[kNumStreams] = {0, 0, 0};
  uint64_t replacements[kNumStreams] = {0, 0, 0};
  uint64_t room_cycles = 0;
  uint64_t pending_cycles = 0;
};

// One stream's start in the snapshot
struct Start {
  bool valid = false;
  uint64_t serial = 0;
  uint64_t seq = 0;
  int slot = 0;
};

class Env {
 public:
  Env(int argc, char** argv, uint64_t seed, const Knobs& knobs);
  ~Env();

  Knobs knobs;
  Stats stats;

  void Reset(int cycles);
  void Tick();
  void Run(uint64_t cycles);
  // Every LU taken programmed and sent, with the PB requests left as they are
  bool Settle(uint64_t max_cycles, bool skip_scrub = false);
  bool Drain(uint64_t max_cycles);
  void Fail(const std::string& msg);

  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  bool fatal() const { return fatal_; }
  bool idle() const;
  bool clk_en() const { return top_->clk_en_o; }
  bool host_ready() const { return top_->host_lu_ready_o; }
  uint64_t pending(int stream) const { return pending_[stream].size(); }
  uint64_t open_batches(int stream) const;
  void set_traffic(bool on) { traffic_ = on; }
  void Pulse(bool flush, bool close);
  void set_arm(bool on) { arm_ = on; }
  // A directed hold stays until released; Drain releases it
  void set_hold(bool on) {
    hold_directed_ = on;
    hold_ = on;
  }
  void LoadSeq(uint64_t seq) { seq_load_ = seq, seq_load_valid_ = true; }
  bool quiet() const { return top_->quiet_o; }
  bool room() const { return top_->scrub_room_o; }
  bool scrub_pending() const { return top_->scrub_pending_o; }
  bool scrub_drain() const { return top_->scrub_drain_o; }
  bool ModelScrubPending() const;
  int ModelScrubSpare() const;
  Start SnapshotStart(int stream) const;
  // Start the model expects; a next unit in any PB of also is accepted too
  Start ModelStart(int stream, std::vector<uint64_t>* also) const;
  // Lowest sequence number of a unit issued for an LU not yet sent, in the
  // oldest batch with a program issued; false when there is none
  bool ModelOldestUnit(int stream, uint64_t* seq) const;
  uint64_t SnapshotSeqNext() const;
  uint64_t next_seq() const { return next_seq_; }
  // Position of the first LU not yet sent in the stream's oldest batch, -1 for none
  int out_pos(int stream) const {
    return batches_[stream].empty() ? -1 : static_cast<int>(batches_[stream].front().out_pos);
  }
  uint64_t held_pbs(int stream) const { return stream_pbs_[stream].size(); }
  // Offers one LU of a stream with a given LPN and size on the next cycles
  void Offer(int stream, uint64_t lpn, int size, bool lb_last = false);
  void SkipDroppedScrub(bool final);
  bool scrub_lost_ = false;  // a scrub program failed since the stream's last grant
  uint64_t last_close_edge(int stream) const { return last_close_edge_[stream]; }
  uint64_t last_accept_edge(int stream) const { return last_accept_edge_[stream]; }
  int last_close_size(int stream) const { return last_close_size_[stream]; }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vthb_packer_tb> top_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool fatal_ = false;
  bool in_reset_ = false;
  bool traffic_ = true;

  // Drivers
  struct Offered {
    bool valid = false;
    Lu lu;
  };
  Offered offer_[kNumStreams];
  std::deque<Lu> directed_[kNumStreams];
  uint64_t scrub_lbn_ = 0;
  int scrub_pos_ = 0;
  int scrub_left_ = 0;
  int next_tag_ = 0;
  bool flush_ = false;
  bool close_ = false;
  int flush_hold_ = 0;
  bool arm_ = false;
  bool hold_ = false;
  bool hold_directed_ = false;
  int hold_left_ = 0;
  bool seq_load_valid_ = false;
  uint64_t seq_load_ = 0;

  // Flash, block table and update engine
  std::map<int, Program> flash_;  // by local tag
  bool cpl_valid_ = false;
  int cpl_tag_ = 0;
  bool cpl_fail_ = false;
  struct Grant {
    uint64_t due;
    int stream;
    bool repl;
  };
  std::deque<Grant> grants_;
  int grant_waiting_[kNumStreams] = {0, 0, 0};
  int grants_taken_[kNumStreams] = {0, 0, 0};
  bool repl_owed_[kNumStreams] = {false, false, false};
  uint64_t next_pbn_ = 100;
  uint64_t next_serial_ = 7000;
  bool upd_ready_ = false;
  bool blk_ready_ = false;
  bool cmd_ready_ = false;
  bool pb_ready_[kNumStreams] = {false, false, false};
  int gnt_stream_ = -1;
  uint64_t gnt_pbn_ = 0;
  uint64_t gnt_serial_ = 0;

  // Reference state
  std::vector<Lu> pending_[kNumStreams];
  std::deque<Batch> batches_[kNumStreams];
  std::map<int, Batch*> batch_by_id_;
  int next_batch_id_ = 0;
  std::set<uint64_t> live_lpns_[kNumStreams];
  std::map<uint64_t, PbModel> pbs_;
  std::deque<uint64_t> stream_pbs_[kNumStreams];  // granted, not yet left, in grant order
  std::deque<std::pair<int, uint64_t>> expect_ops_[kNumStreams];  // op, pbn (count checked apart)
  std::deque<int> expect_counts_[kNumStreams];
  uint64_t next_seq_ = 0;
  uint64_t last_cmd_edge_ = 0;
  uint64_t prev_cmd_edge_ = 0;
  int group_stream_ = -1;
  int bad_events_due_ = 0;
  std::deque<uint64_t> failed_pbns_;
  bool trigger_[kNumStreams] = {false, false, false};
  uint64_t last_accept_edge_[kNumStreams] = {0, 0, 0};
  uint64_t last_close_edge_[kNumStreams] = {0, 0, 0};
  int last_close_size_[kNumStreams] = {0, 0, 0};

  // Checkpoint state seen by the checkers
  bool prev_hold_ = false;
  uint64_t hold_since_ = 0;
  int cmds_in_hold_ = 0;
  bool quiet_in_hold_ = false;
  bool was_quiet_ = false;
  bool prev_upd_valid_ = false;
  bool prev_upd_taken_ = false;
  uint64_t pending_low_since_ = 0;
  std::set<int> failed_pu0_;  // batches whose PU 0 has failed once

  uint32_t Timestamp() const { return static_cast<uint32_t>((cycle_ / 4) & 0xfffffff); }
  bool Chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }
  int Range(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  int RandomSize();
  Lu NewLu(int stream);

  void Drive();
  void DriveJunk();
  void Apply();
  void Observe();
  void CheckResetOutputs();
  void ClearModel();
  void CheckScrub();
  void CheckHold(bool cmd, bool upd);
  void CheckQuiet();

  void OnClose(int stream);
  void OnAccept(int stream);
  void OnCommand();
  void OnCompletion();
  void OnBlockOp();
  void OnUpdate();
  void OnGrantRequest(int stream);
  void OnGrant();
};

}  // namespace packer
