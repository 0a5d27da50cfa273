// Top-level testbench environment around thb_top
#ifndef THB_TOP_ENV_H
#define THB_TOP_ENV_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "axi_dram.h"
#include "heap_image.h"
#include "population.h"

class VerilatedContext;
class Vthb_top;

namespace thb::top {

constexpr unsigned kTags = 64;

enum RspStatus : unsigned {
  kRspOk = 0,
  kRspUnmapped = 1,
  kRspErrRange = 2,
  kRspErrTag = 3,
  kRspErrDesc = 4,
  kRspErrMem = 5,
  kRspErrHeap = 6,
  kRspErrWrite = 7,
};
const char* rsp_name(unsigned status);

enum Op : unsigned { kLookup = 0, kWrite = 1 };

struct Request {
  unsigned op = kLookup;
  int tag = -1;  // -1 picks a free tag
  uint64_t lpn = 0;
  bool with_release = false;  // offer the tag's own release in the same cycle
  bool dup = false;           // send even while the tag is in use
  int force_status = -1;      // expected status where the image alone cannot tell
};

// What a response may be: a set of statuses, and the location for RspOk
struct Want {
  unsigned allowed = 0;  // bit per status
  uint64_t pua = 0;
  unsigned slot = 0;
  std::string note;
  bool allows(unsigned status) const { return (allowed >> status) & 1; }
};

struct Response {
  unsigned tag = 0;
  unsigned status = 0;
  unsigned slot = 0;
  uint64_t pua = 0;
};

class Env;

// NVMe command engine: owns the 64 tags, issues requests, takes responses
// with backpressure and releases each tag after a random delay
class CommandEngine {
 public:
  struct Config {
    double issue = 1.0;        // chance per cycle of offering a request
    double rsp_ready = 1.0;    // chance per cycle of taking a response
    double rel_valid = 1.0;    // chance per cycle of offering a due release
    unsigned release_min = 0;  // cycles from response to release
    unsigned release_max = 20;
    double release_same_cycle = 0.1;
    unsigned max_outstanding = kTags;
  };

  explicit CommandEngine(Env& env) : env_(env) {}
  Config& config() { return config_; }

  // Requests: a directed queue first, then the random source
  // A source gives count requests at most; with count 0 it runs until replaced
  using Source = std::function<bool(Request& request)>;
  void set_source(Source source, uint64_t count = 0) {
    source_ = std::move(source);
    source_left_ = count == 0 ? ~uint64_t{0} : count;
  }
  void push(const Request& request) { directed_.push_back(request); }
  // Raw transfers that the design must drop
  void push_release(unsigned tag) { raw_releases_.push_back(tag); }
  void push_size(unsigned tag, unsigned size) { sizes_.push_back({tag, size}); }

  bool idle() const;
  unsigned outstanding() const;
  bool tag_free(unsigned tag) const;
  bool tag_done(unsigned tag) const { return tags_[tag].state == kDone; }
  // Reserved tags are never picked for random or auto-tagged requests
  void reserve(unsigned tag, bool reserved = true) { reserved_[tag] = reserved; }
  void hold_releases(bool hold) { hold_releases_ = hold; }
  void clear();  // every tag free, nothing on the channels (reset); queues stay

  void drive(Vthb_top& top);
  void sample(const Vthb_top& top);

  struct Stats {
    uint64_t accepted = 0;
    uint64_t responses = 0;
    uint64_t releases = 0;
    uint64_t sizes = 0;
    uint64_t raw_releases = 0;
    std::array<uint64_t, 8> status{};
    uint64_t latency_sum = 0;
    uint64_t latency_max = 0;
    uint64_t first_accept = 0;
    uint64_t last_response = 0;
    uint64_t lookup_responses = 0;  // lookups answered by the engine, not refused
    uint64_t same_cycle_pairs = 0;  // request and release of one tag in one cycle
    std::vector<uint64_t> response_cycles;
  };
  Stats& stats() { return stats_; }

 private:
  enum State : uint8_t { kFree, kOutstanding, kDone, kReleasing };
  struct Tag {
    State state = kFree;
    Request request;
    Want want;
    uint64_t accepted = 0;
    uint64_t release_at = 0;
    unsigned tag_errors = 0;  // RspErrTag responses still due
  };

  bool next_request(Request& request);
  int pick_tag();
  void check_response(const Response& response);

  Env& env_;
  Config config_;
  Source source_;
  uint64_t source_left_ = 0;
  std::deque<Request> directed_;
  std::deque<unsigned> raw_releases_;
  std::deque<std::pair<unsigned, unsigned>> sizes_;
  std::array<Tag, kTags> tags_{};
  std::array<bool, kTags> reserved_{};
  bool hold_releases_ = false;

  // Channel state
  bool req_valid_ = false;
  Request req_;
  bool rsp_ready_ = false;
  bool rel_valid_ = false;
  unsigned rel_tag_ = 0;
  bool rel_raw_ = false;
  bool csz_valid_ = false;
  std::pair<unsigned, unsigned> csz_{};
  Stats stats_;
};

// APB4 master with blocking accesses
struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
};

class Env {
 public:
  struct Options {
    uint64_t seed = 1;
    uint64_t max_cycles = 3000000;
    uint64_t watchdog = 30000;
    ref::Regions regions;
    AxiDram::Config dram;
    double flash_ready = 0.5;
  };

  Env(const std::string& name, const Options& options, int argc, char** argv);
  ~Env();

  // Time
  void tick(uint64_t cycles = 1);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  bool drain(uint64_t limit = 200000);  // every tag answered and released
  void reset(unsigned cycles = 8);      // checks that no port accepts
  uint64_t now() const { return cycle_; }
  void progress() { last_progress_ = cycle_; }

  // Memory and expectations
  AxiDram& dram() { return dram_; }
  ref::DramImage& image() { return image_; }
  ref::Oracle& oracle() { return *oracle_; }
  const ref::Regions& regions() const { return options_.regions; }
  void load_image();  // copies the image into the DRAM model
  std::string check_dram_unchanged();
  void inject_line_error(uint64_t addr, AxiDram::Resp resp);
  void clear_line_errors();
  Want want(const Request& request, bool tag_in_use);

  // Registers
  ApbResult apb(bool write, uint32_t addr, uint32_t data = 0, uint32_t strb = 0xf);
  uint32_t read_reg(uint32_t addr);
  void write_reg(uint32_t addr, uint32_t data);
  void configure(bool enable = true);  // regions, counts, then CTRL.ENABLE
  bool irq() const;

  // Models
  CommandEngine& cmd() { return cmd_; }
  Vthb_top& top() { return *top_; }
  uint64_t random();
  bool chance(double probability);

  // Cache line error injection through the macro models
  bool flip_cache_bit(uint64_t addr, unsigned bit);

  // Outcome
  void fail(const std::string& text);
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  void note(const std::string& text);
  void describe(uint64_t lpn);  // prints the LB's descriptor once, for failure reports
  bool failed() const { return failures_ != 0; }
  int finish();
  const std::string& name() const { return name_; }

 private:
  void apb_drive();
  void apb_sample();
  void check_reset_quiet();

  std::string name_;
  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vthb_top> top_;
  AxiDram dram_;
  AxiDram::MasterOut master_;
  AxiDram::SlaveOut slave_;
  ref::DramImage image_;
  std::unique_ptr<ref::Oracle> oracle_;
  std::set<uint64_t> error_lines_;
  std::set<uint32_t> described_;
  CommandEngine cmd_;
  uint64_t random_state_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool reset_asserted_ = false;
  int failures_ = 0;

  // APB
  enum class ApbPhase { kIdle, kSetup, kAccess, kDone };
  ApbPhase apb_phase_ = ApbPhase::kIdle;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0;
  uint32_t apb_wdata_ = 0;
  uint32_t apb_strb_ = 0;
  ApbResult apb_result_;
};

// Thrown when a test cannot go on
struct TestAbort {};

}  // namespace thb::top

#endif  // THB_TOP_ENV_H
