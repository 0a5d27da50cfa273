// Block table testbench: model of the table, lists and pool, and the harness
#ifndef THB_BLOCKS_BENCH_H
#define THB_BLOCKS_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "axi_dram.h"

class VerilatedContext;
class Vtb_blocks_top;

namespace thb {

constexpr unsigned kSources = 4;
constexpr unsigned kStreams = 3;
constexpr unsigned kLists = 1024;
constexpr uint32_t kCountMask = 0x3fff;
constexpr uint32_t kPbnNull = 0x3fffffff;
constexpr unsigned kEntryBytes = 32;

enum Source : unsigned { kSrcPacker = 0, kSrcUpdate = 1, kSrcGc = 2, kSrcFormat = 3 };
enum Stream : unsigned { kHost = 0, kGcStream = 1, kScrub = 2, kCkptWriter = 3 };
constexpr unsigned kRequesters = 4;  // the three streams and the checkpoint unit
enum BlkOp : unsigned {
  kProgrammed = 0,
  kCommitted = 1,
  kInvalidate = 2,
  kClose = 3,
  kBad = 4,
  kErased = 5,
  kFormat = 6,
  kFormatBad = 7,
  kRecover = 8,
  kAside = 9
};
enum PbState : int { kUnknown = -1, kFree = 0, kOpen = 1, kClosed = 2, kListed = 3, kVictim = 4, kBadPb = 5, kImage = 6, kAsidePb = 7 };

const char* state_name(int state);
const char* op_name(unsigned op);

struct Op {
  unsigned op = kProgrammed;
  uint32_t pbn = 0;
  uint32_t count = 0;
  uint64_t serial = 0;
};

constexpr uint64_t kSerialCountMask = (uint64_t{1} << 62) - 1;
inline uint64_t make_serial(unsigned stream, uint64_t count) {
  return (uint64_t{stream} << 62) | (count & kSerialCountMask);
}

// The table as the specification defines it, applied in issue order
class TableModel {
 public:
  struct Pb {
    uint32_t maxpgs = 0;
    uint32_t curpgs = 0;
    uint32_t pending = 0;
    int state = kUnknown;
    uint64_t serial = 0;
    int list = -1;
  };

  explicit TableModel(uint32_t count) : pbs(count) {}

  // max(ceil(1024 * curpgs / maxpgs), 1) - 1, with a full or empty PB pinned
  static int list_of(uint32_t curpgs, uint32_t maxpgs);

  void apply(const Op& op);
  void grant(uint32_t pbn, unsigned stream);
  // Entries as found in DRAM, before the walk
  void rebuild(const std::vector<std::array<uint32_t, 8>>& entries, const std::array<uint64_t, kStreams>& serial_next);
  uint64_t serial_total() const { return serial_count[0] + serial_count[1] + serial_count[2]; }
  void make_victim(uint32_t pbn);
  int lowest_list() const;  // lowest non-empty list that GC may take a victim from
  uint64_t avail(uint32_t need) const { return pool.size() > need ? pool.size() - need : 0; }
  uint64_t pushes = 0;  // PBs appended to the pool

  std::vector<Pb> pbs;
  std::set<uint32_t> pool;  // free PBs that can be granted
  std::set<uint32_t> lazy;  // PBs marked bad while free, still linked in the pool
  std::array<std::set<uint32_t>, kLists> lists;
  std::array<uint64_t, kStreams> serial_count{};  // grants per stream since format

 private:
  void relist(uint32_t pbn);
  void unlist(uint32_t pbn);
};

struct BenchAbort {};

class BlocksBench {
 public:
  struct Options {
    uint64_t seed = 1;
    uint32_t pb_count = 1024;
    uint64_t block_base = 0x10000000;
    uint32_t gc_threshold = 0;
    uint32_t reserve = 0;
    uint64_t max_cycles = 20000000;
    uint64_t watchdog = 20000;
    double valid_rate = 1.0;  // chance per cycle that a source starts presenting
    AxiDram::Config dram;
  };

  struct Victim {
    bool found = false;
    uint32_t pbn = 0;
    uint32_t curpgs = 0;
    uint32_t maxpgs = 0;
    uint64_t serial = 0;
    uint64_t latency = 0;
  };

  BlocksBench(const std::string& name, const Options& options, int argc, char** argv);
  ~BlocksBench();

  // Time
  void cycle();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  void reset(unsigned cycles);
  uint64_t now() const { return cycle_; }

  // Operations: the model takes each one when it is queued
  void push(unsigned source, const Op& op);
  void push(unsigned source, unsigned op, uint32_t pbn, uint32_t count = 0) { push(source, Op{op, pbn, count}); }
  bool sources_idle() const;
  void drop_queues();
  void format(uint32_t count, const std::set<uint32_t>& bad = {});

  // Rebuild: pulses rebuild_i with the counters, checks the ports stay closed
  // and idle_o low until the walk ends, and applies the walk to the model
  // from the entries in DRAM
  void rebuild(const std::array<uint64_t, kStreams>& serial_next);
  uint64_t rebuild_cycles = 0;
  void check_serials();  // serial_next_o against the model

  // Everything queued applied, no victim, poll or harness request open, and
  // the table idle with its enable low for a while (grant requests may still
  // wait at the reserve)
  void quiesce(uint64_t limit = 400000);

  // Free PBs and victims
  void request_grant(unsigned stream) { want_grant_[stream] = true; }
  bool grant_open(unsigned stream) const { return want_grant_[stream]; }
  uint32_t grant(unsigned stream);  // waits for it
  void request_victim(bool exact);
  bool victim_open() const { return want_victim_; }
  Victim victim(bool exact = true);  // waits for it

  // curpgs polls. The answer must match the model less the count operations
  // on that PB still queued when the request is taken.
  void request_pgs(uint32_t pbn);
  bool pgs_open() const { return want_pgs_ || pgs_taken_; }
  uint32_t pgs(uint32_t pbn);  // waits for the answer
  uint64_t pgs_answers = 0;
  uint64_t pgs_latency = 0;  // of the last answer, from the request
  std::function<void(unsigned stream, uint32_t pbn)> on_grant;

  // A grant of a PB whose bad mark was queued while it was free is taken as
  // the grant coming first, with the mark applied to the open PB after it
  bool grant_may_precede_bad = false;
  std::function<void(const Victim&)> on_victim;

  // Checks
  void check_status();  // free count and GC flag against the model
  void flush();         // flush-all through the harness client
  void invalidate_cache();
  void check_dram();    // every entry against the model, then the lists and pool

  void fail(const std::string& text);
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  int finish();
  bool failed() const { return failures_ != 0; }

  uint64_t random();
  uint32_t below(uint32_t bound) { return bound == 0 ? 0 : static_cast<uint32_t>(random() % bound); }
  bool chance(double probability);

  TableModel& model() { return model_; }
  AxiDram& dram() { return dram_; }
  Vtb_blocks_top& top() { return *top_; }
  Options& options() { return options_; }
  uint64_t entry_addr(uint32_t pbn) const { return options_.block_base + uint64_t{kEntryBytes} * pbn; }

  // Packer and GC inputs of the reserve rule, set by the tests. A replacement
  // request clears with its grant, as the packer does it.
  unsigned gc_held = 0;
  uint32_t ckpt_need = 0;    // PBs kept in the pool for the checkpoint's image
  uint32_t ckpt_pbs = 0;     // the image size I, cfg.ckpt_pbs
  bool ckpt_release = false;  // the checkpoint unit releases its previous image
  unsigned gc_units = 4095;   // a victim fits while curpgs <= gc_units + 1024 * avail
  std::array<bool, kStreams> repl{};
  bool gc_busy = false;
  bool gc_aside = false;  // GC holds set-aside PBs, which keeps the drive from full
  bool host_low = false;

  // Counters
  uint64_t drive_full_events = 0;
  uint64_t full_grants = 0;
  uint64_t lent_grants = 0;
  // With checkpoints on the pool keeps a spare beyond the image's PBs, and a
  // retry PB while GC holds set-aside PBs
  uint32_t kept() const { return ckpt_need + (ckpt_pbs >= 1 ? 1 : 0) + (ckpt_pbs >= 1 && gc_aside ? 1 : 0); }
  // The spare is lent while the pool holds exactly the image and the spare, no
  // checkpoint holds grants, GC holds no set-aside PB, and no PB was lent since
  // a PB last joined the pool
  bool lendable(uint64_t free_pbs) const {
    return ckpt_pbs >= 1 && !gc_aside && free_pbs == kept() && ckpt_need == ckpt_pbs && lent_at_ != model_.pushes;
  }
  uint64_t bad_block_events = 0;
  uint64_t reserve_stall_events = 0;
  uint64_t mem_err_events = 0;
  uint64_t cache_mem_err_events = 0;
  uint64_t enable_cycles = 0;
  uint64_t port_busy_cycles = 0;   // cache request valid
  uint64_t port_stall_cycles = 0;  // cache request valid and not ready
  uint64_t host_stall_cycles = 0;
  uint64_t ops_taken = 0;
  uint64_t last_op_taken_cycle = 0;
  uint64_t grants = 0;
  uint64_t victims = 0;
  uint64_t refusals = 0;  // victim requests answered without one because the head did not fit

 private:
  void drive_inputs();
  void sample_outputs();
  void take_grant(unsigned stream);
  void take_victim();

  std::string name_;
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_blocks_top> top_;
  AxiDram dram_;
  AxiDram::MasterOut master_;
  AxiDram::SlaveOut slave_;
  TableModel model_;
  uint64_t lent_at_ = ~uint64_t{0};  // pushes when a PB was last lent
  uint64_t random_state_;

  uint64_t cycle_ = 0;
  uint64_t reset_end_ = 0;
  uint64_t last_progress_ = 0;
  bool in_reset_ = false;
  bool full_grant_used_ = false;
  uint64_t full_seen_ = 0;
  int failures_ = 0;
  bool trace_ = false;

  std::array<std::deque<Op>, kSources> queues_;
  std::array<bool, kSources> presenting_{};
  std::array<bool, kRequesters> want_grant_{};
  bool want_victim_ = false;
  bool victim_exact_ = true;
  uint64_t victim_start_ = 0;
  Victim last_victim_;
  bool victim_done_ = false;
  uint32_t last_grant_ = 0;
  bool grant_done_ = false;
  bool want_pgs_ = false;
  bool pgs_taken_ = false;
  uint32_t pgs_pbn_ = 0;
  uint32_t pgs_expected_ = 0;
  bool pgs_exact_ = true;
  uint64_t pgs_start_ = 0;
  uint64_t pgs_taken_cycle_ = 0;
  uint32_t last_pgs_ = 0;

  bool rebuild_pulse_ = false;
  std::array<uint64_t, kStreams> rebuild_serials_{};

  bool harness_valid_ = false;
  unsigned harness_op_ = 0;
  bool harness_done_ = false;
  unsigned harness_status_ = 0;
};

}  // namespace thb

#endif  // THB_BLOCKS_BENCH_H
