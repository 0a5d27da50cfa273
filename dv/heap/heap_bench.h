// Heap allocator testbench: ports, DRAM, reference model and checks
#ifndef THB_HEAP_BENCH_H
#define THB_HEAP_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "axi_dram.h"

class VerilatedContext;
class Vtb_heap_top;

namespace thb {

constexpr unsigned kClasses = 10;
constexpr unsigned kTopClass = 9;
constexpr uint32_t kChunkGranules = 512;
constexpr uint64_t kMaxChunks = uint64_t{1} << 23;
constexpr unsigned kStateMagic = 0x48454150;
constexpr unsigned kStateMagicBump = 0x48454142;  // lists given up
constexpr unsigned kStateWordBump = 10;
constexpr unsigned kStateWordMagic = 15;

inline uint32_t granules(unsigned cls) { return uint32_t{1} << cls; }

// First buddy bit of class c in a chunk's metadata line
inline unsigned meta_base_bit(unsigned cls) { return 512 - (512 >> cls); }

struct Block {
  uint32_t offset = 0;
  unsigned cls = 0;
};

// Every live block. Blocks are live
// from their allocation response to the acceptance of their free.
class HeapModel {
 public:
  void configure(uint64_t heap_size);
  uint64_t limit() const { return limit_; }
  uint64_t chunks() const { return chunks_; }

  // Empty string when the block may be handed out
  std::string check_alloc(uint32_t offset, unsigned cls) const;
  void add(uint32_t offset, unsigned cls);
  void remove(uint32_t offset);
  bool live(uint32_t offset) const { return live_.count(offset) != 0; }
  unsigned live_class(uint32_t offset) const { return live_.at(offset); }
  size_t live_count() const { return order_.size(); }
  uint32_t live_at(size_t index) const { return order_[index]; }
  uint64_t live_granules() const { return live_granules_; }
  const std::map<uint32_t, unsigned>& blocks() const { return live_; }
  void clear();

  // Is any granule of [begin, end) live?
  bool occupied(uint64_t begin, uint64_t end) const;

  // Is there an aligned block of the class with no live granule?
  bool slot_free(unsigned cls) const;

 private:
  uint64_t limit_ = 0;
  uint64_t chunks_ = 0;
  std::map<uint32_t, unsigned> live_;
  std::vector<uint32_t> order_;
  std::unordered_map<uint32_t, size_t> index_;
  uint64_t live_granules_ = 0;
};

struct BenchAbort {};

class Bench {
 public:
  struct Options {
    uint64_t seed = 1;
    // Bases just below a power of two, so the line address add carries
    uint64_t heap_base = 0x003fffffc0;
    uint64_t heap_size = 4ull << 20;
    uint64_t meta_base = 0x000fffffc0;
    uint64_t max_cycles = 3000000;
    uint64_t watchdog = 20000;
    bool init = true;
    AxiDram::Config dram;
  };

  Bench(const std::string& name, const Options& options, int argc, char** argv);
  ~Bench();

  // Traffic: the testbench presents these in order, each held until taken
  void alloc(unsigned cls) { alloc_queue_.push_back(cls); }
  void free_block(uint32_t offset, unsigned cls) { free_queue_.push_back(Block{offset, cls}); }
  void free_random(unsigned count = 1);  // blocks chosen when presented
  void init() { init_pending_ = true; }
  void reload() { reload_pending_ = true; }
  void set_alloc_rate(double rate) { alloc_rate_ = rate; }
  void set_free_rate(double rate) { free_rate_ = rate; }
  void set_noise(double rate) { noise_rate_ = rate; }
  bool traffic_idle() const;
  bool free_idle() const { return !free_presenting_; }
  size_t queued() const { return alloc_queue_.size() + free_queue_.size() + random_frees_; }

  // Time
  void cycle();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  void drain(uint64_t limit = 400000);  // every request answered, heap and DRAM quiet
  void settle();                        // drained, then the allocator's clock off
  void reset(unsigned cycles, bool keep_state);
  uint64_t now() const { return cycle_; }

  // Checkpoint: spill, flush the cache, compare DRAM with the model
  bool spill();
  void flush_cache();
  void evict_cache();
  void drop_cache();  // CacheInvalAll alone, as recovery sends it
  void check_dram();

  void fail(const std::string& text);
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  int finish();
  bool failed() const { return failures_ != 0; }

  uint64_t random();
  bool chance(double probability);
  unsigned pick_class(unsigned max_class);

  HeapModel& model() { return model_; }
  AxiDram& dram() { return dram_; }
  Vtb_heap_top& top() { return *top_; }
  const Options& options() const { return options_; }

  // Outcome counts and records
  uint64_t allocs_ok = 0;
  uint64_t allocs_failed = 0;
  uint64_t frees_accepted = 0;
  uint64_t frees_dropped = 0;  // taken with a reload pulse
  uint64_t exhausted_events = 0;
  uint64_t mem_err_events = 0;
  uint64_t unchecked_failures = 0;
  uint64_t heap_enable_cycles = 0;
  uint64_t heap_requests = 0;
  unsigned heap_in_flight = 0;
  unsigned heap_in_flight_max = 0;
  bool record = false;
  std::vector<uint64_t> latencies;
  std::vector<uint64_t> response_cycles;
  std::vector<uint64_t> accept_cycles;
  bool expect_assertion = false;
  bool check_exhaustion = true;  // off where blocks may have leaked
  uint64_t assertions_seen = 0;
  std::function<void(uint32_t offset, unsigned cls, bool ok)> on_alloc;
  std::function<void()> per_cycle;

 private:
  struct Pending {
    unsigned cls;
    uint64_t accept_cycle;
  };

  void drive_inputs();
  void sample_outputs();
  void respond(bool ok, uint32_t offset);
  void watch_axi(const AxiDram::MasterOut& master);

  std::string name_;
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_heap_top> top_;
  AxiDram dram_;
  AxiDram::MasterOut master_;
  AxiDram::SlaveOut slave_;
  HeapModel model_;
  uint64_t random_state_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool in_reset_ = false;
  uint64_t reset_end_ = 0;
  int failures_ = 0;
  bool trace_ = false;

  std::deque<unsigned> alloc_queue_;
  std::deque<Block> free_queue_;
  unsigned random_frees_ = 0;
  bool alloc_presenting_ = false;
  unsigned alloc_presented_ = 0;
  bool free_presenting_ = false;
  Block free_presented_;
  std::set<uint32_t> freeing_;
  std::deque<Pending> pending_;
  double alloc_rate_ = 1.0;
  double free_rate_ = 1.0;
  double noise_rate_ = 0.0;

  bool init_pending_ = false;
  bool init_now_ = false;
  bool reload_pending_ = false;
  bool spill_now_ = false;
  bool spill_open_ = false;
  uint64_t spill_done_seen_ = 0;

  // Second cache client
  std::deque<unsigned> other_queue_;  // ops
  bool other_presenting_ = false;
  unsigned other_op_ = 0;
  uint64_t other_line_ = 0;
  unsigned other_id_ = 0;
  unsigned other_open_ = 0;
  uint64_t flush_answers_ = 0;
  uint64_t other_errors_ = 0;

  std::map<unsigned, uint64_t> reads_;
  std::map<unsigned, uint64_t> writes_;
};

}  // namespace thb

#endif  // THB_HEAP_BENCH_H
