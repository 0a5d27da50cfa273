// Update engine testbench: the units around the engine, and its checks
#ifndef THB_UPDATE_BENCH_H
#define THB_UPDATE_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "axi_dram.h"
#include "thb_ref.h"
#include "update_ref.h"

class VerilatedContext;
class Vtb_update_top;

namespace thb {

using ref::LbState;
using ref::UpdLu;

// Thrown when a test cannot go on (watchdog, cycle limit, too many failures)
struct BenchAbort {};

enum CacheOp : unsigned { kRead = 0, kWriteMask = 1, kWriteFull = 2, kCas = 3, kFlushAll = 4, kInvalAll = 5 };
enum CacheStatus : unsigned { kCacheOk = 0, kCacheErrEcc = 1, kCacheErrAxi = 2 };

struct Line {
  std::array<uint32_t, 16> words{};
};

struct BenchRsp {
  unsigned status = kCacheOk;
  Line data;
};

class UpdateBench {
 public:
  struct Options {
    uint64_t seed = 1;
    uint64_t max_cycles = 20000000;
    uint64_t watchdog = 20000;
    AxiDram::Config dram;

    // DRAM regions
    uint64_t dir_base = 0x0010000000;
    uint64_t heap_base = 0x0020000000;
    uint64_t heap_size = 0x0001000000;
    uint64_t heap_meta_base = 0x0030000000;
    uint32_t lb_count = 4096;

    // Environment pace
    double lu_valid = 1.0;
    double commit_ready = 1.0;
    double blk_ready = 1.0;
    double excl_ready = 1.0;
    unsigned grant_delay_min = 1;
    unsigned grant_delay_max = 1;
    unsigned timestamp_period = 16;

    // Check the whole block past the descriptor for zeros, not only the rest
    // of its last line
    bool whole_block_tail = false;
  };

  // What the model knows of one LB
  struct LbModel {
    std::optional<LbState> state;          // nullopt: no descriptor
    std::vector<uint32_t> words;           // as it must be in DRAM
    bool raw = false;                      // preloaded words the model does not parse
    std::vector<std::vector<uint32_t>> history;  // every image since the last reset check
  };

  UpdateBench(const std::string& name, const Options& options, int argc, char** argv);
  ~UpdateBench();

  // Setup
  void init_heap();  // init pulse, then wait for the heap to settle
  void preload(uint32_t lbn, uint32_t granule, const std::vector<uint32_t>& words);
  void preload_state(uint32_t lbn, uint32_t granule, const LbState& state);
  void preload_raw(uint32_t lbn, uint32_t granule, const std::vector<uint32_t>& words);
  uint64_t desc_addr(uint32_t entry) const { return options_.heap_base + 16 * uint64_t{entry}; }
  uint64_t dir_addr(uint32_t lbn) const { return options_.dir_base + 4 * uint64_t{lbn}; }

  // Groups: queued for the packer port; last is set on the final LU
  void submit(std::vector<UpdLu> group);
  size_t groups_submitted() const { return groups_.size(); }
  bool quiet() const;
  bool heap_idle() const;
  void wait_quiet(uint64_t limit = 400000);

  // Outcomes the model cannot predict: heap exhaustion and memory errors. A
  // commit with one of these statuses then turns its group into a failure.
  std::set<unsigned> allowed_errors;
  std::set<uint32_t> error_lbns;  // when not empty, only these LBs may fail so

  // Bench cache client
  BenchRsp cache_op(unsigned op, uint64_t line, uint64_t byte_en = 0, const Line& data = Line());
  void flush();
  void invalidate();

  // Flush and invalidate with the engine quiet and the heap settled, since an
  // invalidate drops any line a client writes after the flush
  void drop_cache();
  void settle_heap();
  uint32_t read_entry(uint32_t lbn);  // through the cache

  // Checks at a quiet point
  void check_blocks();
  void check_heap();
  void check_dram();  // flushes, then decodes every LB in DRAM
  void check_all() {
    check_blocks();
    check_heap();
    check_dram();
  }

  // Reset in mid-traffic: DRAM is checked for each LB holding one of the
  // images of its history, then memory and model start afresh
  void reset_and_check(unsigned cycles);

  // Time
  void cycle();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  uint64_t now() const { return cycle_; }
  void reset(unsigned cycles);

  // Error injection into a cached line; false if it is not resident
  bool flip(uint64_t line, unsigned bit);

  // Outcome
  void fail(const std::string& text);
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  int finish();
  bool failed() const { return failures_ != 0; }

  AxiDram& dram() { return dram_; }
  Options& options() { return options_; }
  LbModel& lb(uint32_t lbn) { return model_[lbn]; }
  const std::map<uint32_t, LbModel>& model() const { return model_; }
  uint64_t random();
  bool chance(double probability);
  unsigned below(unsigned bound) { return static_cast<unsigned>(random() % bound); }

  // Measurements
  struct GroupTiming {
    uint64_t first_lu = 0;
    uint64_t last_lu = 0;
    uint64_t released = 0;
    uint64_t last_commit = 0;
  };
  std::vector<GroupTiming> timings;
  uint64_t update_enable_cycles = 0;
  uint64_t heap_enable_cycles = 0;
  uint64_t measured_cycles = 0;

  // Cycles per sequencer state while phase_count is set: all, with the
  // engine's enable high, with the cache's enable high. Fetch and Emit are
  // split by the decoder's and the writer's own state.
  static constexpr unsigned kStates = 32 * 16;
  bool phase_count = false;
  std::array<uint64_t, kStates> phase_cycles{};
  std::array<uint64_t, kStates> phase_enabled{};
  std::array<uint64_t, kStates> phase_cache_enabled{};
  void clear_phases();
  uint64_t free_count = 0;
  uint64_t alloc_count = 0;
  uint64_t alloc_failures = 0;
  uint64_t commits_seen = 0;
  uint64_t error_commits = 0;
  uint64_t cas_seen = 0;
  std::array<uint64_t, 3> groups_by_stream{};
  std::array<unsigned, 8> widths_checked{};    // stored maps per width code, at check_dram
  std::array<unsigned, 10> classes_checked{};  // descriptors per size class, at check_dram
  void print_forms() const;
  uint64_t relocations_applied = 0;
  uint64_t relocations_stale = 0;
  uint64_t cas_failures_expected = 0;

  // Events of the update engine, and the group outcomes they stand for
  std::array<uint64_t, 32> rsp_err_states{};  // sequencer state at each error response to it
  uint64_t desc_err_events = 0;
  uint64_t mem_err_events = 0;
  uint64_t heap_exhausted_events = 0;
  uint64_t desc_err_groups = 0;
  uint64_t mem_err_groups = 0;
  uint64_t heap_err_groups = 0;
  std::function<void()> per_cycle;

 private:
  struct Group {
    std::vector<UpdLu> lus;
    uint32_t lbn = 0;
    bool started = false;
    std::optional<LbState> before;
    std::vector<uint32_t> before_words;
    bool before_raw = false;
    ref::GroupResult result;
    unsigned commits_left = 0;
    bool failed = false;
    bool tagged = false;
    bool swapped = false;  // its directory CAS succeeded
    bool dropped = false;  // cut by a reset
    size_t next_commit = 0;
    bool allocated = false;
  };

  struct Lock {
    uint32_t lbn;
    uint64_t grant_at;
    bool granted;
  };

  void drive_inputs();
  void sample_outputs();
  void trace_cycle();
  void start_group(size_t index);
  void on_commit(unsigned tag, unsigned status, uint64_t pua, unsigned slot);
  void remodel_failed(size_t index, unsigned status);
  void clear_traffic();

  std::string name_;
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_update_top> top_;
  AxiDram dram_;
  AxiDram::MasterOut master_;
  AxiDram::SlaveOut slave_;
  uint64_t random_state_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool in_reset_ = false;
  std::set<std::string> reset_reported_;
  bool trace_ = false;
  unsigned traced_states_ = 0;
  int failures_ = 0;
  std::string first_failure_;
  uint32_t timestamp_ = 0;
  bool heap_init_ = false;
  int64_t heap_outstanding_ = 0;  // heap cache requests not yet answered
  uint64_t heap_quiet_since_ = 0;

  // Model
  std::map<uint32_t, LbModel> model_;
  ref::BlockCounts expected_blocks_;
  ref::BlockCounts seen_blocks_;
  std::vector<Group> groups_;
  size_t groups_checked_ = 0;
  std::map<uint32_t, std::deque<size_t>> open_groups_;  // by LBN, started and not finished

  // Packer port. Host tags are handed out when a group is about to be sent
  // and come back with their commit, as the front end does.
  std::deque<std::pair<size_t, size_t>> lu_queue_;  // group, LU index
  bool lu_presenting_ = false;
  std::set<unsigned> free_tags_;
  bool assign_tags(size_t index);

  // Commits expected per tag
  std::map<unsigned, std::deque<size_t>> tag_groups_;
  bool commit_ready_ = false;
  bool blk_ready_ = false;

  // Front end exclusive port
  std::deque<Lock> locks_;  // accepted, in order
  bool excl_ready_ = false;
  bool excl_gnt_ = false;
  uint64_t excl_requests_ = 0;
  uint64_t excl_releases_ = 0;

  // Directory entries and heap blocks
  std::map<uint32_t, uint32_t> entries_;       // LBN to entry, as the model knows it
  std::map<uint32_t, unsigned> live_;          // live block offset to class
  std::map<uint32_t, unsigned> allocated_;     // handed out, not yet live or freed
  std::deque<unsigned> alloc_classes_;         // requested, answer outstanding
  struct CacheSnoop {
    unsigned op;
    uint64_t line;
    unsigned word;
    uint32_t expect;
    uint32_t value;
  };
  std::map<unsigned, std::deque<CacheSnoop>> update_requests_;  // by id

  // Bench cache client
  struct BenchReq {
    unsigned op;
    uint64_t line;
    uint64_t byte_en;
    Line data;
    unsigned id;
  };
  std::deque<BenchReq> bench_queue_;
  bool bench_presenting_ = false;
  BenchReq bench_current_;
  std::map<unsigned, BenchRsp> bench_done_;
  std::set<unsigned> bench_open_;
  unsigned bench_next_id_ = 0;
};

}  // namespace thb

#endif  // THB_UPDATE_BENCH_H
