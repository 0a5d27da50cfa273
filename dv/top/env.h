// Top-level testbench environment around thb_top
#ifndef THB_TOP_ENV_H
#define THB_TOP_ENV_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "axi_dram.h"
#include "flash_model.h"
#include "heap_image.h"
#include "population.h"
#include "write_ref.h"

class VerilatedContext;
class Vthb_top;

namespace thb::top {

constexpr unsigned kTags = 64;
// Cycles from the rise of rst_ni until the block leaves reset (reset synchronizer)
constexpr unsigned kResetSyncCycles = 2;

enum RspStatus : unsigned {
  kRspOk = 0,
  kRspUnmapped = 1,
  kRspErrRange = 2,
  kRspErrTag = 3,
  kRspErrDesc = 4,
  kRspErrMem = 5,
  kRspErrHeap = 6,
  kRspErrWrite = 7,
  kRspErrFull = 8,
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
  unsigned size = 0;          // write: compressed size, 0 draws one from the compressor
};

// What a response may be: a set of statuses, and the location for RspOk
struct Want {
  unsigned allowed = 0;  // bit per status
  uint64_t pua = 0;
  unsigned slot = 0;
  std::string note;
  bool model = false;  // checked against the map model of a formatted drive
  bool allows(unsigned status) const { return (allowed >> status) & 1; }
};

struct Response {
  unsigned tag = 0;
  unsigned status = 0;
  unsigned slot = 0;
  uint64_t pua = 0;
};
Response unpack_response(uint64_t word);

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

    // Compressor: each size follows its write after a delay, out of order
    // across tags unless size_in_order, drawn from tiny, medium and
    // incompressible sizes in the given shares
    unsigned size_delay_min = 1;
    unsigned size_delay_max = 40;
    bool size_in_order = false;
    double size_valid = 1.0;  // chance per cycle of offering a due size
    double size_tiny = 0.3;
    double size_medium = 0.5;  // the rest are 4,096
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
  unsigned draw_size();

  bool idle() const;
  unsigned outstanding() const;
  bool tag_free(unsigned tag) const;
  bool tag_done(unsigned tag) const { return tags_[tag].state == kDone; }
  // A write the flash may program: size in, not yet answered
  FlashModel::HostLu host_lu(unsigned tag) const;
  unsigned sizes_pending() const { return static_cast<unsigned>(pending_sizes_.size()); }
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
    std::array<uint64_t, 16> status{};
    uint64_t latency_sum = 0;
    uint64_t latency_max = 0;
    uint64_t first_accept = 0;
    uint64_t last_response = 0;
    uint64_t lookup_responses = 0;  // lookups answered by the engine, not refused
    uint64_t writes_ok = 0;
    uint64_t write_errors = 0;  // writes answered with an error status of the write path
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
    uint64_t order = 0;       // acceptance order, for the map model
    uint64_t token = 0;       // write: identity of its data
    unsigned size = 0;
    bool size_sent = false;
  };
  struct PendingSize {
    unsigned tag;
    unsigned size;
    uint64_t due;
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
  std::vector<PendingSize> pending_sizes_;
  bool csz_raw_ = false;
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

// Configuration of a formatted drive, beyond the regions of the lookup tests
struct DriveConfig {
  uint32_t pb_count = 96;
  uint64_t heap_meta_base = 0x0030000000;
  uint64_t block_base = 0x0040000000;
  uint64_t ckpt_base = 0x0050000000;
  uint32_t gc_threshold = 8;
  uint32_t reserve = 4;
  uint32_t batch_timeout = 400;
  uint32_t ts_prescale = 256;
};

// What the end-of-test checks of a formatted drive cover
struct DriveCheck {
  uint64_t max_lookups = 4096;  // lookups of written LPNs, a random sample above this
  bool exact = false;           // descriptors word for word against the wave model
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
    double flash_ready = 0.5;  // command port readiness, copied into the flash model
    FlashModel::Config flash;
    DriveConfig drive;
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

  // Formatted drive: the write path with the map model
  void format(bool enable = true);  // configuration, FORMAT, then CTRL.ENABLE
  bool write_mode() const { return write_mode_; }
  FlashModel& flash() { return flash_; }
  const DriveConfig& drive_config() const { return options_.drive; }
  void allow_write_errors(unsigned mask) { write_errors_ = mask; }
  void allow_lookup_errors(unsigned mask) { lookup_errors_ = mask; }
  uint64_t accept_order() { return ++order_; }
  uint64_t write_accepted(uint64_t lpn, uint64_t order);
  void model_response(const Request& request, uint64_t order, uint64_t token, unsigned allowed,
                      const Response& response);
  ref::Location current(uint64_t lpn) const;
  std::vector<uint64_t> written_lpns() const;
  uint64_t kept_mappings() const;  // LPNs with a failed write after a committed one
  void apply_wave();  // the writes answered since the last wave, as one group per LB
  const std::optional<ref::LbState>& predicted(uint32_t lbn) { return predicted_[lbn]; }
  void check_drive(const DriveCheck& what);

  // DRAM as the design sees it: resident cache lines over the DRAM model
  bool cache_line(uint64_t addr, uint32_t* words);
  uint32_t coherent_word(uint64_t addr);
  std::vector<uint32_t> coherent_descriptor(uint32_t lbn, uint64_t* addr = nullptr);
  std::vector<uint32_t> descriptor_at(uint32_t entry);
  std::vector<uint32_t> directory();  // every entry below LB_COUNT
  void set_watchdog(uint64_t cycles) { options_.watchdog = cycles; }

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
  // Fails the test when a port would take or offer a transfer; called in reset
  void check_reset_quiet();
  const std::string& name() const { return name_; }

 private:
  void apb_drive();
  void apb_sample();
  void check_lookup(size_t index);
  bool find_cache_way(uint64_t addr, std::string& cache, int& way);
  bool cache_visible();
  void flush_to_dram();
  void check_block_table();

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
  FlashModel flash_;
  std::vector<uint32_t> flash_cpl_words_;

  // Map model of a formatted drive
  struct Version {
    uint64_t order = 0;
    uint64_t token = 0;
    int state = 0;  // 0 waiting, 1 committed, 2 failed
    ref::Location location;
  };
  struct PendingLookup {
    uint64_t lpn = 0;
    uint64_t order = 0;
    unsigned allowed = 0;
    Response response;
    std::string what;
  };
  bool write_mode_ = false;
  unsigned write_errors_ = 0;
  unsigned lookup_errors_ = 0;
  uint64_t order_ = 0;
  uint64_t tokens_ = 0;
  std::unordered_map<uint64_t, std::vector<Version>> versions_;
  std::vector<PendingLookup> pending_lookups_;
  std::vector<std::pair<uint64_t, uint64_t>> wave_;  // lpn, order of writes answered
  std::map<uint32_t, std::optional<ref::LbState>> predicted_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  int cache_visible_ = -1;  // unknown until first asked
  uint64_t flushed_at_ = ~uint64_t{0};
  bool reset_asserted_ = false;
  uint64_t reset_release_ = 0;
  bool keep_going_ = false;
  int failures_ = 0;
  std::string first_failure_;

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
