// Descriptor cache testbench: clients, DRAM, reference model and checks
#ifndef THB_CACHE_BENCH_H
#define THB_CACHE_BENCH_H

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
class Vtb_cache_top;

namespace thb {

constexpr unsigned kClients = 6;
constexpr unsigned kLineBytes = 64;
constexpr unsigned kSets = 512;
constexpr unsigned kWays = 8;
constexpr unsigned kTagBits = 25;
constexpr unsigned kMshrs = 32;
constexpr unsigned kWbSlots = 8;
constexpr unsigned kStoredBits = 523;
constexpr unsigned kHitLatency = 5;
constexpr unsigned kClientLookup = 0;
constexpr unsigned kClientBlock = 3;
constexpr unsigned kClientScrub = 4;

enum Op : uint8_t { kRead = 0, kWriteMask = 1, kWriteFull = 2, kCas = 3, kFlushAll = 4, kInvalAll = 5 };
enum Status : uint8_t { kOk = 0, kErrEcc = 1, kErrAxi = 2 };

const char* op_name(unsigned op);

struct LineData {
  std::array<uint8_t, kLineBytes> bytes{};
  bool operator==(const LineData& other) const { return bytes == other.bytes; }
  bool operator!=(const LineData& other) const { return bytes != other.bytes; }
  uint32_t word(unsigned index) const;
  void set_word(unsigned index, uint32_t value);
  std::string text() const;
};

struct Request {
  Op op = kRead;
  uint64_t line = 0;
  uint64_t byte_en = 0;
  LineData data;
  unsigned cas_word = 0;
  uint32_t cas_expect = 0;
  uint32_t cas_new = 0;
};

struct Response {
  unsigned client = 0;
  unsigned id = 0;
  Status status = kOk;
  bool cas_ok = false;
  LineData data;
  uint64_t cycle = 0;
};

// Accepted request waiting for its response
struct Pending {
  Request request;
  unsigned client = 0;
  unsigned id = 0;
  uint64_t seq = 0;
  uint64_t accept_cycle = 0;
};

// Flat memory: the value of every line after the writes answered so far.
// Requests to one line answer in acceptance order, so their effects are
// applied when each response arrives and the expected result is known then.
class MemoryModel {
 public:
  explicit MemoryModel(const AxiDram& dram) : dram_(dram) {}
  LineData get(uint64_t line) const;
  void set(uint64_t line, const LineData& value) { lines_[line] = value; }
  void revert(uint64_t line);
  void revert_all();
  const std::unordered_map<uint64_t, LineData>& lines() const { return lines_; }

  // Result of one request on the current value; applies writes
  void apply(const Request& request, LineData& data, bool& cas_ok);

 private:
  const AxiDram& dram_;
  std::unordered_map<uint64_t, LineData> lines_;
};

// Thrown when a test cannot go on (watchdog, cycle limit, too many failures)
struct BenchAbort {};

struct EventCounts {
  uint64_t hit = 0;
  uint64_t miss = 0;
  uint64_t ecc_corrected = 0;
  uint64_t ecc_uncorrected = 0;
  uint64_t dirty_loss = 0;
  uint64_t axi_err = 0;
  uint64_t mem_err = 0;
};

class Bench {
 public:
  struct Options {
    uint64_t seed = 1;
    uint64_t max_cycles = 2000000;
    uint64_t watchdog = 20000;  // cycles without progress while work is open
    AxiDram::Config dram;
  };

  Bench(const std::string& name, const Options& options, int argc, char** argv);
  ~Bench();

  // DRAM contents known to the model as well
  void preload(uint64_t line, const LineData& data);

  // Clients
  using Source = std::function<bool(unsigned client, Request& request)>;
  void set_source(Source source) { source_ = std::move(source); }
  void push(unsigned client, const Request& request) { queues_[client].push_back(request); }
  void set_valid_rate(double rate) { valid_rate_ = rate; }
  bool clients_idle() const;

  // Time
  void cycle();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  void drain(uint64_t limit = 200000);  // every request answered and DRAM idle
  void wait_responses(uint64_t limit = 200000);
  void reset(unsigned cycles);
  uint64_t now() const { return cycle_; }

  // Errors injected into a resident line; false if the line is not cached
  bool find_way(uint64_t line, unsigned& way);
  bool flip(uint64_t line, unsigned bit);
  void poison(uint64_t line) { poisoned_.insert(line); }
  void unpoison(uint64_t line) { poisoned_.erase(line); }

  // A request to the line accepted before the given cycle may answer
  // CacheErrEcc, as after an uncorrectable error that no response reported
  void allow_ecc_error(uint64_t line, uint64_t accepted_before) { ecc_grace_[line] = accepted_before; }

  // Outcome
  void fail(const std::string& text);
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  int finish();
  bool failed() const { return failures_ != 0; }

  AxiDram& dram() { return dram_; }
  MemoryModel& model() { return model_; }
  const EventCounts& events() const { return events_; }
  Vtb_cache_top& top() { return *top_; }
  uint64_t random();
  bool chance(double probability);
  LineData random_line();

  // Record of every response and accept, for tests that measure
  std::vector<Response> responses;
  std::vector<Pending> accepted;
  bool record = false;
  uint64_t open_requests() const { return pending_.size(); }

  // Write-back stall as seen from AXI: every slot holds a line whose last
  // write was refused
  bool stall_model() const { return stall_model_; }
  uint64_t stall_cycles() const { return stall_cycles_; }
  uint64_t axi_errors_seen() const { return axi_errors_seen_; }
  uint64_t error_responses() const { return error_responses_; }
  uint64_t merges_seen = 0;       // accepted while a fill of the line was on AXI
  uint64_t buffer_hits_seen = 0;  // accepted while a write-back of the line was on AXI
  uint64_t line_requests = 0;     // accepted, other than flush and invalidate
  uint64_t barrier_requests = 0;  // accepted flush-all and invalidate-all
  uint64_t cache_enable_cycles = 0;
  uint64_t axi_enable_cycles = 0;
  std::function<void()> per_cycle;

 private:
  struct ReadInFlight {
    uint64_t line;
    unsigned resp;
  };

  void drive_inputs();
  void sample_outputs();
  void accept(unsigned client);
  void respond(const Response& response);
  void watch_axi(const AxiDram::MasterOut& master);
  bool error_allowed(const Pending& pending, Status status, uint64_t when);

  std::string name_;
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_cache_top> top_;
  AxiDram dram_;
  AxiDram::MasterOut master_;
  AxiDram::SlaveOut slave_;
  MemoryModel model_;
  uint64_t random_state_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool in_reset_ = false;
  bool trace_ = false;
  unsigned idle_ready_ = 0;  // req_ready_o with every valid low
  uint64_t reset_end_ = 0;
  int failures_ = 0;
  uint64_t seq_ = 0;
  double valid_rate_ = 1.0;
  Source source_;

  std::array<std::deque<Request>, kClients> queues_;
  std::array<bool, kClients> presenting_{};
  std::array<Request, kClients> presented_;
  std::array<unsigned, kClients> presented_id_{};
  std::array<unsigned, kClients> next_id_{};
  std::array<unsigned, kClients> waiting_grants_{};
  std::array<std::map<unsigned, uint64_t>, kClients> open_ids_;

  std::map<uint64_t, Pending> pending_;                          // by seq
  std::unordered_map<uint64_t, std::deque<uint64_t>> line_order_;  // seq per line
  bool barrier_open_ = false;
  uint64_t barrier_seq_ = 0;
  uint64_t barrier_write_errors_ = 0;

  // AXI side
  std::map<unsigned, ReadInFlight> reads_;        // by ARID
  std::map<unsigned, uint64_t> writes_;           // line by AWID, until B
  std::deque<unsigned> write_order_;              // AWIDs waiting for W data
  std::unordered_map<uint64_t, std::deque<uint64_t>> failed_fills_;
  std::unordered_map<uint64_t, bool> error_block_;
  std::set<uint64_t> poisoned_;
  std::unordered_map<uint64_t, uint64_t> ecc_grace_;
  unsigned read_beat_error_[64] = {};
  uint64_t axi_errors_seen_ = 0;
  uint64_t error_responses_ = 0;

  // Slots refused by DRAM. A slot given to another line, answered OKAY or
  // released by invalidate-all is no longer refused.
  std::array<bool, kWbSlots> refused_{};
  std::array<uint64_t, kWbSlots> slot_line_{};
  std::array<bool, kWbSlots> inval_released_{};
  bool stall_model_ = false;
  bool stall_in_barrier_ = false;
  uint64_t last_stall_cycle_ = 0;
  bool stall_ever_ = false;
  uint64_t stall_cycles_ = 0;

  EventCounts events_;
};

// Tests kept outside cache_tests.cpp, run by its main
struct TestArgs {
  int argc = 0;
  char** argv = nullptr;
  uint64_t seed = 0;  // from the command line, 0 for each test's own
  std::string command;
};

struct NamedTest {
  const char* name;
  int (*run)(const TestArgs& args);
};

const std::vector<NamedTest>& hazard_tests();

}  // namespace thb

#endif  // THB_CACHE_BENCH_H
