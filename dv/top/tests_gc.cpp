// Top-level tests of garbage collection on a small formatted drive
#include "tests_gc.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <unordered_map>
#include <unordered_set>

#include "Vthb_top.h"
#include "thb_regs.h"
#include "verilated.h"
#include "write_ref.h"

namespace thb::top {

namespace {

// Flash clients and OOB streams of doc/interface.rst and doc/flash.rst
constexpr unsigned kClientPacker = 0;
constexpr unsigned kClientGc = 1;
constexpr unsigned kStreamHost = 0;
constexpr unsigned kStreamGc = 1;
constexpr unsigned kCplOobBase = 11;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string place(uint64_t pua, unsigned slot) {
  return "PB " + std::to_string(pua >> 10) + " unit " + std::to_string(pua & 1023) + " slot " +
         std::to_string(slot);
}

std::string lpn_text(uint64_t lpn) {
  return hex(lpn) + " (LB " + std::to_string(lpn >> ref::kPosBits) + " p " +
         std::to_string(lpn & (ref::kLusPerLb - 1)) + ")";
}

uint64_t plusarg(const Args& args, const char* name, uint64_t fallback) {
  const std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < args.argc; ++i) {
    if (std::strncmp(args.argv[i], prefix.c_str(), prefix.size()) == 0) {
      return std::strtoull(args.argv[i] + prefix.size(), nullptr, 0);
    }
  }
  return fallback;
}

// ---------------------------------------------------------------------------
// Settings
// ---------------------------------------------------------------------------

struct Drive {
  uint32_t lb_count = 4;
  uint32_t pb_count = 8;
  uint32_t gc_threshold = 0;
  uint32_t reserve = 2;
  uint32_t batch_timeout = 200;
  uint32_t ts_prescale = 256;
  uint64_t max_cycles = 6000000;
  uint64_t watchdog = 60000;
  bool keep_going = false;  // run on past a $stop
};

// Host side: command engine, compressor and release timing
struct Traffic {
  double issue = 1.0;
  double rsp_ready = 1.0;
  double rel_valid = 1.0;
  unsigned release_min = 0;
  unsigned release_max = 20;
  unsigned size_delay_min = 1;
  unsigned size_delay_max = 40;
  double size_valid = 1.0;
  bool size_in_order = false;
  unsigned max_outstanding = kTags;
  double size_tiny = 0.2;
  double size_medium = 0.3;  // the rest are 4,096

  // Stretches with the response channel held not ready
  double stall_start = 0.0;
  unsigned stall_min = 0;
  unsigned stall_max = 0;
};

Env::Options gc_options(uint64_t seed, const Drive& drive) {
  Env::Options options = options_for(seed);
  options.regions.lb_count = drive.lb_count;
  options.flash_ready = 0.9;
  options.flash.cpl_valid = 0.9;
  options.flash.program_min = 20;
  options.flash.program_max = 120;
  options.flash.erase_min = 10;
  options.flash.erase_max = 80;
  options.flash.read_min = 10;
  options.flash.read_max = 60;
  options.watchdog = drive.watchdog;
  options.max_cycles = drive.max_cycles;
  options.drive.pb_count = drive.pb_count;
  options.drive.gc_threshold = drive.gc_threshold;
  options.drive.reserve = drive.reserve;
  options.drive.batch_timeout = drive.batch_timeout;
  options.drive.ts_prescale = drive.ts_prescale;
  return options;
}

// ---------------------------------------------------------------------------
// GC bench
// ---------------------------------------------------------------------------

// The Env holds the design, DRAM, flash and the cache views; the cycle loop
// and the host model are our own, because the env's map model pins every LPN
// to the location its write returned and GC moves LUs. We judge locations by
// the identity of the data the flash model holds there instead.
class Bench {
 public:
  struct Ask {
    unsigned op = kLookup;
    uint64_t lpn = 0;
    unsigned size = 0;  // write: 0 draws one
  };
  using Source = std::function<bool(Ask& ask)>;

  // A GC relocation seen at the flash port
  struct Copy {
    uint64_t lpn = 0;
    uint64_t pua = 0;
    unsigned slot = 0;
    uint64_t src_pua = 0;
    unsigned src_slot = 0;
    uint64_t token = 0;
    bool stale = false;  // the source was no longer the latest data
    uint64_t at = 0;
  };

  // An LU of a victim as GC read its OOB
  struct Read {
    uint64_t lpn = 0;
    uint64_t pua = 0;
    unsigned slot = 0;
    uint64_t token = 0;
    bool live = false;
    uint64_t at = 0;
  };

  struct Victim {
    uint64_t reads = 0;
    uint64_t live_lus = 0;  // LUs whose latest data it held at its first read
    uint64_t relocated = 0;
    bool erased = false;
  };

  Bench(Env& env, const Drive& drive);

  Env& env;
  Vthb_top& top;
  FlashModel& flash;
  Drive drive;
  Traffic traffic;

  // Time
  void tick(uint64_t cycles = 1);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  bool drain(uint64_t limit);
  void settle(uint64_t quiet, uint64_t limit);
  uint64_t now() const { return cycle_; }
  void fail(const std::string& text) {
    env.fail("cycle " + std::to_string(cycle_) + ": " + text);
  }
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }

  // Registers
  uint32_t read_reg(uint32_t addr);
  void write_reg(uint32_t addr, uint32_t data);
  void format();
  void set_gc_threshold(uint32_t value);

  // Host
  void write(uint64_t lpn, unsigned size = 0, bool front = false);
  void lookup(uint64_t lpn, bool front = false);
  void set_source(Source source, uint64_t count) {
    source_ = std::move(source);
    source_left_ = count;
  }
  bool host_idle() const;
  unsigned outstanding() const;
  uint64_t latest_token(uint64_t lpn) const;
  bool rewrite_waits(uint64_t lpn, uint64_t after_order) const;
  ref::Location committed(uint64_t lpn) const;  // location of the latest write's response
  std::vector<uint64_t> written() const;
  unsigned draw_size();
  uint64_t writes_ok() const { return writes_ok_; }
  uint64_t lookups_done() const { return lookups_done_; }
  int tag_of_last() const { return last_tag_; }
  bool tag_waits(int tag, uint64_t lpn) const {
    return tag >= 0 && tags_[tag].state == kOut && tags_[tag].op == kLookup &&
           tags_[tag].lpn == lpn;
  }
  // Lookups into a victim released after its first relocation, before its erase
  uint64_t fenced() const { return fenced_; }
  bool holds_waiting_write(uint64_t pb) const {
    const FlashModel::Pb* block = flash.pb(pb);
    if (block == nullptr) return false;
    for (const auto& [index, unit] : block->units) {
      for (unsigned slot = 0; slot < unit.oob.count && slot < 8; ++slot) {
        if (waiting_tokens_.count(unit.tokens[slot]) != 0) return true;
      }
    }
    return false;
  }

  // What the flash port showed
  std::function<void(const FlashCmd& cmd, const Oob& oob)> on_gc_read;
  std::function<void(const FlashCmd& cmd)> on_program;
  std::function<void(uint64_t pb)> on_erase;
  const std::vector<FlashCmd>& programs() const { return programs_; }
  const std::vector<Copy>& copies() const { return copies_; }
  std::map<uint64_t, Victim>& victims() { return victims_; }
  const std::vector<Victim>& history() const { return history_; }
  uint64_t gc_erases() const { return gc_erases_; }
  uint64_t gc_units() const { return gc_units_; }
  bool erased(uint64_t pb) const {
    auto found = victims_.find(pb);
    return found != victims_.end() && found->second.erased;
  }

  // Races of relocations with host writes, counted from the ports
  struct Races {
    uint64_t read_to_lookup = 0;   // rewritten after the OOB read, never relocated
    uint64_t lookup_to_program = 0;  // relocation of data already rewritten
    uint64_t program_to_commit = 0;  // rewritten after the relocation's program
  };
  Races races() const;

  // Locations that judged lookups returned, while collecting
  void collect(bool on) { collect_ = on; }
  const std::map<uint64_t, ref::Location>& seen() const { return seen_; }

  // The end checks: the three invariants on an idle drive
  void check_invariants(unsigned max_lookups = 4096);
  void report(const std::string& text) { env.note(text); }

 private:
  enum State : uint8_t { kFree, kOut, kDone, kReleasing };
  struct Tag {
    State state = kFree;
    unsigned op = kLookup;
    uint64_t lpn = 0;
    unsigned size = 0;
    bool size_sent = false;
    uint64_t order = 0;
    uint64_t token = 0;
    uint64_t release_at = 0;
    bool holds = false;  // a lookup answered with a location, not yet released
    uint64_t held_pua = 0;
  };
  struct Version {
    uint64_t order = 0;
    uint64_t token = 0;
    int state = 0;  // 0 waiting, 1 committed, 2 failed
    ref::Location location;
    uint64_t at = 0;
  };
  struct Pending {
    uint64_t lpn = 0;
    uint64_t order = 0;
    bool mapped = false;
    uint64_t token = 0;
    ref::Location location;
    unsigned tag = 0;
  };
  struct Size {
    unsigned tag;
    unsigned size;
    uint64_t due;
  };

  void host_drive();
  void host_sample();
  bool next_request(Ask& ask, unsigned& tag);
  int pick_tag();
  void response(unsigned tag, unsigned status, uint64_t pua, unsigned slot);
  void judge(size_t index);
  void apb_drive();
  void apb_sample();
  void flash_command(const FlashCmd& cmd);
  void flash_completion(const uint32_t* words);
  void check_erase(uint64_t pb);

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool in_reset_ = true;
  AxiDram::MasterOut master_;
  AxiDram::SlaveOut slave_;

  // Host
  std::deque<std::pair<Ask, bool>> directed_;
  Source source_;
  uint64_t source_left_ = 0;
  std::array<Tag, kTags> tags_{};
  std::vector<Size> sizes_;
  std::unordered_map<uint64_t, std::vector<Version>> versions_;
  std::vector<Pending> pending_;
  std::unordered_map<uint64_t, unsigned> waiting_tokens_;  // token of an unanswered write, tag
  uint64_t order_ = 0;
  uint64_t tokens_ = 0;
  uint64_t writes_ok_ = 0;
  uint64_t lookups_done_ = 0;
  int last_tag_ = -1;
  uint64_t fenced_ = 0;
  uint64_t stall_until_ = 0;
  bool req_valid_ = false;
  Ask req_;
  unsigned req_tag_ = 0;
  bool rsp_ready_ = false;
  bool rel_valid_ = false;
  unsigned rel_tag_ = 0;
  bool csz_valid_ = false;
  Size csz_{};

  // Final lookups: LPN to what the design answered
  bool collect_ = false;
  std::map<uint64_t, ref::Location> seen_;

  // Flash port
  bool flash_ready_ = false;
  bool flash_cpl_valid_ = false;
  std::vector<uint32_t> cpl_words_;
  std::map<unsigned, FlashCmd> inflight_;
  std::vector<FlashCmd> programs_;
  std::vector<Copy> copies_;
  std::vector<Read> reads_;
  std::map<uint64_t, Victim> victims_;
  std::vector<Victim> history_;  // earlier victims of PBs taken again
  uint64_t gc_erases_ = 0;
  uint64_t gc_units_ = 0;
  bool formatted_ = false;

  // APB
  enum class Apb { kIdle, kSetup, kAccess, kDone };
  Apb apb_ = Apb::kIdle;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0;
  uint32_t apb_data_ = 0;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;
};

Bench::Bench(Env& environment, const Drive& settings)
    : env(environment),
      top(environment.top()),
      flash(environment.flash()),
      drive(settings),
      cpl_words_(kFlashCplWords, 0) {
  flash.set_host_lookup([this](unsigned tag) {
    FlashModel::HostLu lu;
    const Tag& entry = tags_[tag & 63];
    lu.waiting = entry.state == kOut && entry.op == kWrite && entry.size_sent;
    lu.lpn = entry.lpn;
    lu.size = entry.size;
    lu.token = entry.token;
    return lu;
  });

  // Reset, released after a few cycles
  in_reset_ = true;
  tick(8 + env.random() % 8);
  in_reset_ = false;
  last_progress_ = cycle_;
}

// ---------------------------------------------------------------------------
// Cycle loop
// ---------------------------------------------------------------------------

void Bench::tick(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    top.rst_ni = !in_reset_;
    host_drive();
    apb_drive();
    axi_drive(top, slave_);
    bool cmd_ready = false;
    bool cpl_valid = false;
    flash.drive(cmd_ready, cpl_valid, cpl_words_.data());
    flash_ready_ = !in_reset_ && cmd_ready;
    flash_cpl_valid_ = !in_reset_ && cpl_valid;
    top.flash_cmd_ready_i = flash_ready_;
    top.flash_cpl_valid_i = flash_cpl_valid_;
    for (unsigned word = 0; word < kFlashCplWords; ++word) top.flash_cpl_i[word] = cpl_words_[word];

    top.clk_i = 0;
    top.eval();

    // Transfers of this cycle
    axi_sample(top, master_);
    env.dram().step(master_, slave_, in_reset_);
    if (in_reset_) {
      const bool quiet = !top.xlt_req_ready_o && !top.xlt_rsp_valid_o && !top.rel_ready_o &&
                         !top.csz_ready_o && !top.flash_cmd_valid_o && !top.flash_cpl_ready_o &&
                         !top.pready_o;
      if (!quiet) fail("a ready or valid output is high during reset");
    } else {
      host_sample();
      apb_sample();
      uint32_t cmd_words[kFlashCmdWords];
      for (unsigned word = 0; word < kFlashCmdWords; ++word) {
        cmd_words[word] = top.flash_cmd_o[word];
      }
      if (top.flash_cmd_valid_o && flash_ready_) flash_command(unpack_cmd(cmd_words));
      const bool completes = flash_cpl_valid_ && top.flash_cpl_ready_o;
      std::vector<uint32_t> completed;
      if (completes) completed = cpl_words_;
      const uint64_t events = flash.stats().commands + flash.stats().completions;
      flash.sample(top.flash_cmd_valid_o, cmd_words, top.flash_cpl_ready_o, cycle_);
      if (flash.stats().commands + flash.stats().completions != events) last_progress_ = cycle_;
      for (const std::string& error : flash.take_errors()) fail("flash: " + error);
      if (completes) flash_completion(completed.data());
      if (top.flash_cmd_valid_o && flash_ready_) {
        const FlashCmd cmd = unpack_cmd(cmd_words);
        if (cmd.op == kFlashProgram && on_program) on_program(cmd);
      }
    }

    top.clk_i = 1;
    top.eval();
    ++cycle_;
    top.contextp()->timeInc(1);

    if (top.contextp()->gotError()) {
      fail("assertion or $error in the design");
      top.contextp()->gotError(false);
    }
    if (top.contextp()->gotFinish()) {
      fail("$finish or $stop in the design");
      if (!drive.keep_going) throw TestAbort{};
      top.contextp()->gotFinish(false);
    }
    if (cycle_ >= drive.max_cycles) {
      fail("test ran past its cycle limit of " + std::to_string(drive.max_cycles));
      throw TestAbort{};
    }
    const bool busy = !host_idle() || apb_ != Apb::kIdle || !flash.idle();
    if (!busy) last_progress_ = cycle_;
    if (busy && cycle_ - last_progress_ > drive.watchdog) {
      fail("watchdog: no progress for " + std::to_string(drive.watchdog) + " cycles (" +
           std::to_string(outstanding()) + " requests outstanding, " +
           std::to_string(writes_ok_) + " writes committed, " +
           std::to_string(programs_.size()) + " programs, " + std::to_string(gc_erases_) +
           " GC erases, " +
           std::to_string(sizes_.size()) + " sizes unsent, flash " +
           std::to_string(flash.outstanding()) + " commands open, req_ready " +
           std::to_string(top.xlt_req_ready_o) + ", csz_ready " + std::to_string(top.csz_ready_o) +
           ")");
      throw TestAbort{};
    }
  }
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit) {
  const uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) return false;
    tick();
  }
  return true;
}

bool Bench::drain(uint64_t limit) {
  const bool done = run_until([this] { return host_idle(); }, limit);
  if (!done) {
    fail(std::to_string(outstanding()) + " requests still open after " + std::to_string(limit) +
         " cycles");
    throw TestAbort{};
  }
  tick(4);
  return done;
}

// Host idle, and no flash command for quiet cycles in a row: GC has nothing
// more to do or waits for a victim
void Bench::settle(uint64_t quiet, uint64_t limit) {
  drain(limit);
  const uint64_t span = std::min<uint64_t>(limit, 400000);
  const uint64_t end = cycle_ + span;
  uint64_t last = cycle_;
  uint64_t seen = flash.stats().commands;
  while (cycle_ - last < quiet) {
    if (cycle_ >= end) {
      fail("flash still busy " + std::to_string(span) + " cycles after the host went idle");
      return;
    }
    tick();
    if (flash.stats().commands != seen || !flash.idle()) {
      seen = flash.stats().commands;
      last = cycle_;
    }
  }
  run_until([this] { return env.dram().idle(); }, 20000);
}

// ---------------------------------------------------------------------------
// Host model
// ---------------------------------------------------------------------------

void Bench::write(uint64_t lpn, unsigned size, bool front) {
  Ask ask;
  ask.op = kWrite;
  ask.lpn = lpn;
  ask.size = size;
  if (front) {
    directed_.push_front({ask, true});
  } else {
    directed_.push_back({ask, true});
  }
}

void Bench::lookup(uint64_t lpn, bool front) {
  Ask ask;
  ask.lpn = lpn;
  if (front) {
    directed_.push_front({ask, true});
  } else {
    directed_.push_back({ask, true});
  }
}

bool Bench::host_idle() const {
  if (req_valid_ || rel_valid_ || csz_valid_ || !directed_.empty() || !sizes_.empty() ||
      (source_ && source_left_ != 0)) {
    return false;
  }
  for (const Tag& tag : tags_) {
    if (tag.state != kFree) return false;
  }
  return true;
}

unsigned Bench::outstanding() const {
  unsigned count = 0;
  for (const Tag& tag : tags_) count += tag.state == kOut;
  return count;
}

unsigned Bench::draw_size() {
  const double roll = static_cast<double>(env.random() % 1000000) / 1000000.0;
  if (roll < traffic.size_tiny) return 1 + static_cast<unsigned>(env.random() % 400);
  if (roll < traffic.size_tiny + traffic.size_medium) {
    return 400 + static_cast<unsigned>(env.random() % 3200);
  }
  return 4096;
}

int Bench::pick_tag() {
  unsigned free_tags[kTags];
  unsigned count = 0;
  for (unsigned tag = 0; tag < kTags; ++tag) {
    if (tags_[tag].state == kFree) free_tags[count++] = tag;
  }
  if (count == 0) return -1;
  return static_cast<int>(free_tags[env.random() % count]);
}

bool Bench::next_request(Ask& ask, unsigned& tag) {
  if (outstanding() >= traffic.max_outstanding) return false;
  const int pick = pick_tag();
  if (pick < 0) return false;
  if (!directed_.empty()) {
    ask = directed_.front().first;
    directed_.pop_front();
  } else {
    if (!source_ || source_left_ == 0) return false;
    if (!source_(ask)) return false;
    --source_left_;
  }
  tag = static_cast<unsigned>(pick);
  return true;
}

void Bench::host_drive() {
  if (in_reset_) {
    top.xlt_req_valid_i = 0;
    top.xlt_rsp_ready_i = 0;
    top.rel_valid_i = 0;
    top.csz_valid_i = 0;
    return;
  }

  // Request
  if (!req_valid_ && env.chance(traffic.issue)) {
    Ask ask;
    unsigned tag = 0;
    if (next_request(ask, tag)) {
      req_ = ask;
      req_tag_ = tag;
      req_valid_ = true;
      tags_[tag].state = kOut;  // claimed, so no other request picks it
      tags_[tag].op = ask.op;
      tags_[tag].lpn = ask.lpn;
      tags_[tag].size_sent = false;
    }
  }
  top.xlt_req_valid_i = req_valid_;
  top.xlt_req_i = req_valid_ ? (uint64_t{req_.op & 1} << 46) | (uint64_t{req_tag_} << 40) |
                                   (req_.lpn & ((uint64_t{1} << 40) - 1))
                             : (env.random() & ((uint64_t{1} << 47) - 1));

  // Response, with stretches of backpressure
  if (cycle_ >= stall_until_ && env.chance(traffic.stall_start)) {
    const unsigned span = traffic.stall_max - traffic.stall_min + 1;
    stall_until_ = cycle_ + traffic.stall_min + env.random() % span;
  }
  rsp_ready_ = cycle_ >= stall_until_ && env.chance(traffic.rsp_ready);
  top.xlt_rsp_ready_i = rsp_ready_;

  // Release
  if (!rel_valid_ && env.chance(traffic.rel_valid)) {
    const unsigned start = static_cast<unsigned>(env.random() % kTags);
    for (unsigned i = 0; i < kTags; ++i) {
      const unsigned tag = (start + i) % kTags;
      if (tags_[tag].state == kDone && tags_[tag].release_at <= cycle_) {
        rel_tag_ = tag;
        rel_valid_ = true;
        tags_[tag].state = kReleasing;
        break;
      }
    }
  }
  top.rel_valid_i = rel_valid_;
  top.rel_tag_i = rel_valid_ ? rel_tag_ : static_cast<unsigned>(env.random() & 63);

  // Compressed sizes
  if (!csz_valid_ && !sizes_.empty() && env.chance(traffic.size_valid)) {
    size_t pick = sizes_.size();
    if (traffic.size_in_order) {
      if (sizes_.front().due <= cycle_) pick = 0;
    } else {
      std::vector<size_t> due;
      for (size_t i = 0; i < sizes_.size(); ++i) {
        if (sizes_[i].due <= cycle_) due.push_back(i);
      }
      if (!due.empty()) pick = due[env.random() % due.size()];
    }
    if (pick < sizes_.size()) {
      csz_ = sizes_[pick];
      sizes_.erase(sizes_.begin() + static_cast<long>(pick));
      csz_valid_ = true;
    }
  }
  top.csz_valid_i = csz_valid_;
  top.csz_i = csz_valid_ ? ((csz_.tag & 63) << 13) | (csz_.size & 0x1fff)
                         : static_cast<uint32_t>(env.random() & 0x7ffff);
}

void Bench::host_sample() {
  if (req_valid_ && top.xlt_req_ready_o) {
    req_valid_ = false;
    Tag& tag = tags_[req_tag_];
    tag.state = kOut;
    tag.op = req_.op;
    tag.lpn = req_.lpn;
    tag.order = ++order_;
    tag.size_sent = false;
    tag.holds = false;
    tag.token = 0;
    last_tag_ = static_cast<int>(req_tag_);
    if (req_.op == kWrite) {
      tag.size = req_.size != 0 ? req_.size : draw_size();
      tag.token = ++tokens_;
      Version version;
      version.order = tag.order;
      version.token = tag.token;
      versions_[req_.lpn].push_back(version);
      waiting_tokens_[tag.token] = req_tag_;
      const unsigned span = traffic.size_delay_max - traffic.size_delay_min + 1;
      sizes_.push_back({req_tag_, tag.size, cycle_ + traffic.size_delay_min + env.random() % span});
    }
    last_progress_ = cycle_;
  }

  if (top.xlt_rsp_valid_o && rsp_ready_) {
    const uint64_t word = top.xlt_rsp_o;
    response(static_cast<unsigned>((word >> 47) & 63), static_cast<unsigned>((word >> 43) & 15),
             word & ref::kPuaMask, static_cast<unsigned>((word >> 40) & 7));
    last_progress_ = cycle_;
  }

  if (rel_valid_ && top.rel_ready_o) {
    rel_valid_ = false;
    const Tag& released = tags_[rel_tag_];
    if (released.holds) {
      auto victim = victims_.find(released.held_pua >> 10);
      if (victim != victims_.end() && victim->second.relocated != 0 && !victim->second.erased) {
        ++fenced_;
      }
    }
    tags_[rel_tag_].state = kFree;
    tags_[rel_tag_].holds = false;
    last_progress_ = cycle_;
  }

  if (csz_valid_ && top.csz_ready_o) {
    csz_valid_ = false;
    tags_[csz_.tag].size_sent = true;
    last_progress_ = cycle_;
  }
}

void Bench::response(unsigned tag_index, unsigned status, uint64_t pua, unsigned slot) {
  Tag& tag = tags_[tag_index];
  const std::string what = std::string(tag.op == kWrite ? "write" : "lookup") + " tag " +
                           std::to_string(tag_index) + " lpn " + lpn_text(tag.lpn);
  if (tag.state != kOut) {
    fail("response " + std::string(rsp_name(status)) + " for tag " + std::to_string(tag_index) +
         " with nothing outstanding");
    return;
  }
  tag.state = kDone;
  const unsigned span = traffic.release_max - traffic.release_min + 1;
  tag.release_at = cycle_ + traffic.release_min + env.random() % span;
  if (status != kRspOk && (pua != 0 || slot != 0)) {
    fail(what + ": " + rsp_name(status) + " with a location");
  }

  // The location must hold data the flash model can name
  uint64_t token = 0;
  const bool superseded = tag.op == kWrite && versions_[tag.lpn].back().order != tag.order;
  if (status == kRspOk && !superseded) {
    const FlashModel::Unit* unit = flash.unit(pua);
    const FlashModel::Pb* block = flash.pb(pua >> 10);
    if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed ||
        slot >= unit->oob.count || unit->oob.slots[slot].lpn != tag.lpn) {
      fail(what + ": answered with " + place(pua, slot) + ", which does not hold this LPN");
    } else {
      token = unit->tokens[slot];
    }
    if (block != nullptr && block->erase_pending) {
      fail(what + ": answered with " + place(pua, slot) + ", whose PB is being erased");
    }
  }

  if (tag.op == kWrite) {
    waiting_tokens_.erase(tag.token);
    Version* version = nullptr;
    for (Version& candidate : versions_[tag.lpn]) {
      if (candidate.order == tag.order) version = &candidate;
    }
    if (version == nullptr) {
      fail(what + ": no such write in the model");
      return;
    }
    if (status == kRspOk) {
      // A response held up by backpressure may name a copy that a later
      // write has replaced and GC has erased since
      if (!superseded && token != tag.token) {
        fail(what + ": answered with " + place(pua, slot) + ", which holds other data");
      }
      version->state = 1;
      version->location = ref::Location{true, pua, slot};
      version->at = cycle_;
      ++writes_ok_;
    } else {
      fail(what + ": got " + rsp_name(status));
      version->state = 2;
    }
    for (size_t i = pending_.size(); i-- > 0;) {
      if (pending_[i].lpn == tag.lpn) judge(i);
    }
    return;
  }

  ++lookups_done_;
  if (status != kRspOk && status != kRspUnmapped) {
    fail(what + ": got " + rsp_name(status));
    return;
  }
  if (status == kRspOk) {
    tag.holds = true;
    tag.held_pua = pua;
  }
  Pending pending;
  pending.lpn = tag.lpn;
  pending.order = tag.order;
  pending.mapped = status == kRspOk;
  pending.token = token;
  pending.location = ref::Location{status == kRspOk, pua, slot};
  pending.tag = tag_index;
  pending_.push_back(pending);
  judge(pending_.size() - 1);
}

// A lookup sees the data of the last write to its LPN accepted before it that
// committed, wherever GC has moved it; judged once those writes are answered
void Bench::judge(size_t index) {
  const Pending pending = pending_[index];
  uint64_t want = 0;
  auto found = versions_.find(pending.lpn);
  if (found != versions_.end()) {
    for (const Version& version : found->second) {
      if (version.order > pending.order) break;
      if (version.state == 0) return;
      if (version.state == 1) want = version.token;
    }
  }
  pending_.erase(pending_.begin() + static_cast<long>(index));
  const std::string what =
      "lookup tag " + std::to_string(pending.tag) + " lpn " + lpn_text(pending.lpn);
  if (want == 0 && pending.mapped) {
    fail(what + ": got " + place(pending.location.pua, pending.location.slot) + ", want unmapped");
  } else if (want != 0 && !pending.mapped) {
    fail(what + ": got RspUnmapped, want its written data");
  } else if (want != pending.token) {
    fail(what + ": " + place(pending.location.pua, pending.location.slot) +
         " holds an older version of the LPN");
  }
  if (collect_) seen_[pending.lpn] = pending.location;
}

uint64_t Bench::latest_token(uint64_t lpn) const {
  auto found = versions_.find(lpn);
  uint64_t token = 0;
  if (found == versions_.end()) return token;
  for (const Version& version : found->second) {
    if (version.state == 1) token = version.token;
  }
  return token;
}

// A write to the LPN accepted after the given one and not yet answered: the
// design may have committed it already, so older data may be gone
bool Bench::rewrite_waits(uint64_t lpn, uint64_t after_order) const {
  auto found = versions_.find(lpn);
  if (found == versions_.end()) return false;
  for (const Version& version : found->second) {
    if (version.order > after_order && version.state == 0) return true;
  }
  return false;
}

ref::Location Bench::committed(uint64_t lpn) const {
  auto found = versions_.find(lpn);
  ref::Location location;
  if (found == versions_.end()) return location;
  for (const Version& version : found->second) {
    if (version.state == 1) location = version.location;
  }
  return location;
}

std::vector<uint64_t> Bench::written() const {
  std::vector<uint64_t> lpns;
  for (const auto& [lpn, chain] : versions_) {
    if (latest_token(lpn) != 0) lpns.push_back(lpn);
  }
  std::sort(lpns.begin(), lpns.end());
  return lpns;
}

// ---------------------------------------------------------------------------
// Flash port
// ---------------------------------------------------------------------------

void Bench::flash_command(const FlashCmd& cmd) {
  inflight_[cmd.id] = cmd;
  const unsigned client = cmd.id >> 6;
  const uint64_t pb = cmd.pua >> 10;
  if (cmd.op == kFlashErase) {
    if (formatted_ && client != kClientGc) {
      fail("erase of PB " + std::to_string(pb) + " from flash client " + std::to_string(client));
    }
    if (client == kClientGc) {
      check_erase(pb);
      if (on_erase) on_erase(pb);
    }
    return;
  }
  if (cmd.op == kFlashReadOob && client == kClientGc) {
    // A PB taken again after its erase starts a new record
    if (victims_[pb].erased) {
      history_.push_back(victims_[pb]);
      victims_[pb] = Victim{};
    }
    Victim& victim = victims_[pb];
    if (victim.reads == 0) {
      // LUs whose latest data the victim held when GC started on it
      const FlashModel::Pb* block = flash.pb(pb);
      if (block != nullptr) {
        for (const auto& [index, unit] : block->units) {
          if (unit.state != FlashModel::UnitState::kProgrammed) continue;
          for (unsigned slot = 0; slot < unit.oob.count; ++slot) {
            victim.live_lus += unit.tokens[slot] == latest_token(unit.oob.slots[slot].lpn);
          }
        }
      }
    }
    ++victim.reads;
    return;
  }
  if (cmd.op != kFlashProgram) return;
  programs_.push_back(cmd);
  if (cmd.oob.stream != kStreamGc) return;
  ++gc_units_;
  check(client == kClientPacker, "GC-stream program from flash client " + std::to_string(client));
  for (unsigned slot = 0; slot < cmd.oob.count && slot < 8; ++slot) {
    const OobSlot& entry = cmd.oob.slots[slot];
    Copy copy;
    copy.lpn = entry.lpn;
    copy.pua = cmd.pua;
    copy.slot = slot;
    copy.src_pua = entry.src_pua;
    copy.src_slot = entry.src_slot;
    const FlashModel::Unit* source = flash.unit(entry.src_pua);
    if (source != nullptr && entry.src_slot < 8) copy.token = source->tokens[entry.src_slot];
    copy.stale = copy.token != latest_token(entry.lpn);
    copy.at = cycle_;
    copies_.push_back(copy);
    ++victims_[entry.src_pua >> 10].relocated;
  }
}

void Bench::flash_completion(const uint32_t* words) {
  const unsigned id = static_cast<unsigned>(get_field(words, 0, 8));
  const unsigned status = static_cast<unsigned>(get_field(words, 8, 3));
  auto found = inflight_.find(id);
  if (found == inflight_.end()) return;
  const FlashCmd cmd = found->second;
  inflight_.erase(found);
  const unsigned client = cmd.id >> 6;
  const uint64_t pb = cmd.pua >> 10;
  if (cmd.op == kFlashErase && client == kClientGc) {
    Victim& victim = victims_[pb];
    victim.erased = true;
    ++gc_erases_;
  }
  if (cmd.op == kFlashReadOob && client == kClientGc && status == kFlashOk) {
    const Oob oob = unpack_oob(words, kCplOobBase);
    const FlashModel::Unit* unit = flash.unit(cmd.pua);
    for (unsigned slot = 0; slot < oob.count && slot < 8; ++slot) {
      Read read;
      read.lpn = oob.slots[slot].lpn;
      read.pua = cmd.pua;
      read.slot = slot;
      read.token = unit != nullptr ? unit->tokens[slot] : 0;
      read.live = read.token != 0 && read.token == latest_token(read.lpn);
      read.at = cycle_;
      reads_.push_back(read);
    }
    if (on_gc_read) on_gc_read(cmd, oob);
  }
}

// An erase by GC must lose no data the host can still reach: the latest
// committed data of an LPN, a write not yet answered, or the location of a
// lookup whose tag has not been released
void Bench::check_erase(uint64_t pb) {
  const std::string what = "GC erase of PB " + std::to_string(pb);
  for (unsigned index = 0; index < kTags; ++index) {
    const Tag& tag = tags_[index];
    if ((tag.state == kDone || tag.state == kReleasing) && tag.op == kLookup && tag.holds &&
        (tag.held_pua >> 10) == pb) {
      fail(what + " while tag " + std::to_string(index) + " holds its lookup of " +
           lpn_text(tag.lpn) + " at unit " + std::to_string(tag.held_pua & 1023) + " (" +
           (tag.state == kReleasing ? "release offered" : "not released") + ")");
    }
  }
  const FlashModel::Pb* block = flash.pb(pb);
  if (block == nullptr) return;
  std::unordered_set<uint64_t> elsewhere;
  for (const auto& [number, other] : flash.pbs()) {
    if (number == pb) continue;
    for (const auto& [index, unit] : other.units) {
      if (unit.state != FlashModel::UnitState::kProgrammed &&
          unit.state != FlashModel::UnitState::kPending) {
        continue;
      }
      for (unsigned slot = 0; slot < unit.oob.count && slot < 8; ++slot) {
        elsewhere.insert(unit.tokens[slot]);
      }
    }
  }
  unsigned reported = 0;
  for (const auto& [index, unit] : block->units) {
    if (unit.state != FlashModel::UnitState::kProgrammed) continue;
    for (unsigned slot = 0; slot < unit.oob.count && slot < 8; ++slot) {
      const uint64_t token = unit.tokens[slot];
      if (token == 0 || elsewhere.count(token) != 0 || reported >= 4) continue;
      const uint64_t lpn = unit.oob.slots[slot].lpn;
      const uint64_t pua = (pb << 10) | index;
      auto waiting = waiting_tokens_.find(token);
      const uint64_t order = waiting != waiting_tokens_.end() ? tags_[waiting->second].order : 0;
      if (rewrite_waits(lpn, order)) continue;
      if (token == latest_token(lpn)) {
        fail(what + " drops the latest data of LPN " + lpn_text(lpn) + " at " + place(pua, slot));
        ++reported;
      }
      if (waiting != waiting_tokens_.end()) {
        fail(what + " drops the write of tag " + std::to_string(waiting->second) + " to " +
             lpn_text(lpn) + " at " + place(pua, slot) + ", programmed and not yet committed");
        ++reported;
      }
    }
  }
}

Bench::Races Bench::races() const {
  Races races;
  auto rewritten_after = [this](uint64_t lpn, uint64_t at) {
    auto found = versions_.find(lpn);
    if (found == versions_.end()) return false;
    for (const Version& version : found->second) {
      if (version.state == 1 && version.at > at) return true;
    }
    return false;
  };
  std::set<std::pair<uint64_t, unsigned>> sources;
  for (const Copy& copy : copies_) {
    sources.insert({copy.src_pua, copy.src_slot});
    if (copy.stale) ++races.lookup_to_program;
    if (!copy.stale && rewritten_after(copy.lpn, copy.at)) ++races.program_to_commit;
  }
  for (const Read& read : reads_) {
    if (read.live && sources.count({read.pua, read.slot}) == 0 &&
        rewritten_after(read.lpn, read.at)) {
      ++races.read_to_lookup;
    }
  }
  return races;
}

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------

void Bench::apb_drive() {
  switch (apb_) {
    case Apb::kIdle:
    case Apb::kDone:
      top.psel_i = 0;
      top.penable_i = 0;
      top.paddr_i = static_cast<uint32_t>(env.random() & 0xffc);
      top.pwrite_i = env.random() & 1;
      top.pwdata_i = static_cast<uint32_t>(env.random());
      break;
    case Apb::kSetup:
      top.psel_i = 1;
      top.penable_i = 0;
      top.paddr_i = apb_addr_;
      top.pwrite_i = apb_write_;
      top.pwdata_i = apb_write_ ? apb_data_ : 0;
      top.pstrb_i = apb_write_ ? 0xf : 0;
      top.pprot_i = 0;
      break;
    case Apb::kAccess:
      top.penable_i = 1;
      break;
  }
}

void Bench::apb_sample() {
  if (apb_ == Apb::kSetup) {
    apb_ = Apb::kAccess;
  } else if (apb_ == Apb::kAccess && top.pready_o) {
    apb_rdata_ = top.prdata_o;
    apb_error_ = top.pslverr_o;
    apb_ = Apb::kDone;
  }
}

uint32_t Bench::read_reg(uint32_t addr) {
  apb_write_ = false;
  apb_addr_ = addr;
  apb_ = Apb::kSetup;
  if (!run_until([this] { return apb_ == Apb::kDone; }, 1000)) fail("APB read never completed");
  apb_ = Apb::kIdle;
  check(!apb_error_, "PSLVERR on read of " + hex(addr));
  return apb_rdata_;
}

void Bench::write_reg(uint32_t addr, uint32_t data) {
  apb_write_ = true;
  apb_addr_ = addr;
  apb_data_ = data;
  apb_ = Apb::kSetup;
  if (!run_until([this] { return apb_ == Apb::kDone; }, 1000)) fail("APB write never completed");
  apb_ = Apb::kIdle;
  check(!apb_error_, "PSLVERR on write of " + hex(addr));
}

void Bench::format() {
  const ref::Regions& regions = env.regions();
  const DriveConfig& config = env.drive_config();
  write_reg(THB_REG_CTRL, 0);
  write_reg(THB_REG_DIR_BASE_LO, static_cast<uint32_t>(regions.dir_base));
  write_reg(THB_REG_DIR_BASE_HI, static_cast<uint32_t>(regions.dir_base >> 32));
  write_reg(THB_REG_HEAP_BASE_LO, static_cast<uint32_t>(regions.heap_base));
  write_reg(THB_REG_HEAP_BASE_HI, static_cast<uint32_t>(regions.heap_base >> 32));
  write_reg(THB_REG_HEAP_SIZE_LO, static_cast<uint32_t>(regions.heap_size));
  write_reg(THB_REG_HEAP_SIZE_HI, static_cast<uint32_t>(regions.heap_size >> 32));
  write_reg(THB_REG_HEAP_META_BASE_LO, static_cast<uint32_t>(config.heap_meta_base));
  write_reg(THB_REG_HEAP_META_BASE_HI, static_cast<uint32_t>(config.heap_meta_base >> 32));
  write_reg(THB_REG_BLOCK_BASE_LO, static_cast<uint32_t>(config.block_base));
  write_reg(THB_REG_BLOCK_BASE_HI, static_cast<uint32_t>(config.block_base >> 32));
  write_reg(THB_REG_CKPT_BASE_LO, static_cast<uint32_t>(config.ckpt_base));
  write_reg(THB_REG_CKPT_BASE_HI, static_cast<uint32_t>(config.ckpt_base >> 32));
  write_reg(THB_REG_LB_COUNT, regions.lb_count);
  write_reg(THB_REG_PB_COUNT, drive.pb_count);
  write_reg(THB_REG_GC_THRESHOLD, drive.gc_threshold);
  write_reg(THB_REG_RESERVE, drive.reserve);
  write_reg(THB_REG_BATCH_TIMEOUT, drive.batch_timeout);
  write_reg(THB_REG_TS_PRESCALE, drive.ts_prescale);
  write_reg(THB_REG_IRQ_ENABLE, THB_IRQ_ALL_MASK);

  write_reg(THB_REG_CMD, THB_CMD_FORMAT_MASK);
  const uint64_t start = cycle_;
  const uint64_t limit = 50000 + 400 * uint64_t{drive.pb_count};
  bool busy = true;
  while (busy && cycle_ - start < limit) {
    tick(64);
    busy = read_reg(THB_REG_STATUS) & THB_STATUS_FORMAT_BUSY_MASK;
  }
  if (busy) {
    fail("format still busy after " + std::to_string(limit) + " cycles");
    throw TestAbort{};
  }
  run_until([this] { return flash.idle(); }, 10000);
  const std::map<uint64_t, unsigned> erased = flash.take_erase_log();
  for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
    auto found = erased.find(pb);
    check(found != erased.end() && found->second == 1,
          "format did not erase PB " + std::to_string(pb) + " once");
  }
  const uint32_t free_pbs = read_reg(THB_REG_FREE_PBS);
  check(free_pbs == drive.pb_count, "FREE_PBS " + std::to_string(free_pbs) +
                                        " after the format, want " +
                                        std::to_string(drive.pb_count));
  write_reg(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
  formatted_ = true;
  write_reg(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
}

// GC_THRESHOLD is locked while the block is enabled
void Bench::set_gc_threshold(uint32_t value) {
  write_reg(THB_REG_CTRL, 0);
  write_reg(THB_REG_GC_THRESHOLD, value);
  write_reg(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
}

// ---------------------------------------------------------------------------
// Invariants
// ---------------------------------------------------------------------------

void Bench::check_invariants(unsigned max_lookups) {
  settle(4000, 3000000);
  check(pending_.empty(),
        std::to_string(pending_.size()) + " lookups wait for writes ahead of them");

  // Invariant 1: a lookup of every written LPN gives its latest data
  std::vector<uint64_t> lpns = written();
  std::vector<uint64_t> sample = lpns;
  if (sample.size() > max_lookups) {
    for (size_t i = 0; i < max_lookups; ++i) {
      std::swap(sample[i], sample[i + env.random() % (sample.size() - i)]);
    }
    sample.resize(max_lookups);
    report("looking up " + std::to_string(sample.size()) + " of " + std::to_string(lpns.size()) +
           " written LPNs");
  }
  const Traffic saved = traffic;
  traffic.rsp_ready = 1.0;
  traffic.stall_start = 0.0;
  traffic.release_min = 0;
  traffic.release_max = 4;
  seen_.clear();
  collect_ = true;
  for (uint64_t lpn : sample) lookup(lpn);
  drain(2000000);
  collect_ = false;
  traffic = saved;
  run_until([this] { return env.dram().idle(); }, 20000);

  // Invariant 2: each valid unit belongs to exactly one LPN, and curpgs is the count.
  // DRAM is read as the design sees it: cache lines resident in the data macros,
  // DRAM for the rest, after every write-back has landed.
  std::map<std::pair<uint64_t, unsigned>, uint64_t> owners;
  std::map<uint64_t, unsigned> referenced;
  std::map<uint32_t, ref::FlatLb> flats;
  for (const auto& [lpn, location] : seen_) {
    if (!location.mapped) continue;
    auto [owner, fresh] = owners.emplace(std::make_pair(location.pua, location.slot), lpn);
    if (!fresh) {
      fail("LPNs " + lpn_text(owner->second) + " and " + lpn_text(lpn) + " both map to " +
           place(location.pua, location.slot));
    }
    ++referenced[location.pua >> 10];
    flats[static_cast<uint32_t>(lpn >> ref::kPosBits)][lpn & (ref::kLusPerLb - 1)] = location;
  }
  const DriveConfig& config = env.drive_config();
  uint32_t free_entries = 0;
  for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
    const uint64_t entry = config.block_base + 32 * pb;
    const uint32_t word0 = env.coherent_word(entry);
    const uint32_t word1 = env.coherent_word(entry + 4);
    const unsigned curpgs = word0 & 0x3fff;
    const unsigned maxpgs = (word0 >> 16) & 0x3fff;
    const unsigned pending = word1 & 0x3fff;
    const unsigned state = (word1 >> 16) & 7;
    const FlashModel::Pb* block = flash.pb(pb);
    const std::string at = "block table entry of PB " + std::to_string(pb);
    if (block != nullptr && block->bad) {
      check(state == 5, at + ": state " + std::to_string(state) + ", want 5 (bad)");
      continue;
    }
    const unsigned want = referenced.count(pb) ? referenced[pb] : 0;
    const uint64_t lus = block == nullptr ? 0 : block->lus;
    check(curpgs == want, at + ": curpgs " + std::to_string(curpgs) + ", " + std::to_string(want) +
                              " LPNs resolve to it");
    check(maxpgs == lus, at + ": maxpgs " + std::to_string(maxpgs) + ", " + std::to_string(lus) +
                             " LUs programmed since its erase");
    check(pending == 0, at + ": pending " + std::to_string(pending) + " at idle");
    if (lus == 0) {
      check(state <= 1, at + ": PB with nothing programmed in state " + std::to_string(state));
    } else {
      check(state >= 1 && state <= 3, at + ": programmed PB in state " + std::to_string(state));
    }
    free_entries += state == 0;
  }
  const uint32_t free_pbs = read_reg(THB_REG_FREE_PBS);
  check(free_pbs == free_entries, "FREE_PBS " + std::to_string(free_pbs) + ", " +
                                      std::to_string(free_entries) + " block table entries free");

  // Invariant 3: every descriptor decodes to the flat map
  const std::vector<uint32_t> entries = env.directory();
  unsigned reported = 0;
  for (uint32_t lbn = 0; lbn < env.regions().lb_count; ++lbn) {
    const std::vector<uint32_t> words = env.descriptor_at(entries[lbn]);
    auto flat = flats.find(lbn);
    const std::string where = "LB " + std::to_string(lbn) + " descriptor";
    if (words.empty()) {
      check(flat == flats.end(), where + ": LB has written LUs but directory entry 0");
      continue;
    }
    const ref::StoredDescriptor stored = ref::read_stored(ref::vector_reader(words), lbn);
    for (const std::string& fault : stored.faults) fail(where + ": " + fault);
    if (!stored.faults.empty()) continue;
    const ref::FlatLb got = ref::flat_of(stored.parsed.state);
    const ref::FlatLb want = flat == flats.end() ? ref::FlatLb{} : flat->second;
    for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
      if (got[p] != want[p]) {
        const std::string decoded = got[p].mapped ? place(got[p].pua, got[p].slot) : "unmapped";
        const std::string looked = want[p].mapped ? place(want[p].pua, want[p].slot) : "unmapped";
        fail(where + ": p " + std::to_string(p) + " decodes to " + decoded + ", lookups gave " +
             looked);
        if (reported++ < 2) report(where + ": " + ref::to_hex(words));
        break;
      }
    }
  }

  // Counters
  const uint32_t writes = read_reg(THB_REG_WRITES);
  check(writes == writes_ok_,
        "WRITES " + std::to_string(writes) + ", want " + std::to_string(writes_ok_));
  const uint32_t lookups = read_reg(THB_REG_LOOKUPS);
  check(lookups == lookups_done_, "LOOKUPS " + std::to_string(lookups) + ", want " +
                                      std::to_string(lookups_done_));
}

// ---------------------------------------------------------------------------
// Shared steps
// ---------------------------------------------------------------------------

// A test body on its own bench
template <typename Body>
int run_gc_test(const std::string& name, const Args& args, Drive& drive, Body body) {
  drive.pb_count = static_cast<uint32_t>(plusarg(args, "pbs", drive.pb_count));
  drive.reserve = static_cast<uint32_t>(plusarg(args, "reserve", drive.reserve));
  for (int i = 1; i < args.argc; ++i) {
    drive.keep_going = drive.keep_going || std::strcmp(args.argv[i], "+keep_going") == 0;
  }
  const Env::Options options = gc_options(args.seed, drive);
  Env env(name, options, args.argc, args.argv);
  try {
    Bench bench(env, drive);
    body(bench);
  } catch (const TestAbort&) {
  } catch (const std::exception& error) {
    env.fail(std::string("exception: ") + error.what());
  }
  return env.finish();
}

// Writes of every LPN of the LBs in order, one size for all (0 draws)
void sequential_source(Bench& bench, uint32_t first_lb, uint32_t lbs, unsigned size) {
  auto next = std::make_shared<uint64_t>(0);
  bench.set_source(
      [next, first_lb, size](Bench::Ask& ask) {
        ask.op = kWrite;
        ask.lpn = lpn_of(first_lb, 0) + (*next)++;
        ask.size = size;
        return true;
      },
      uint64_t{lbs} * ref::kLusPerLb);
}

// Random rewrites and lookups over the LBs
void random_source(Bench& bench, uint32_t lbs, double writes, unsigned size, uint64_t count) {
  bench.set_source(
      [&bench, lbs, writes, size](Bench::Ask& ask) {
        ask.op = bench.env.chance(writes) ? kWrite : kLookup;
        ask.lpn = lpn_of(static_cast<uint32_t>(bench.env.random() % lbs),
                         static_cast<unsigned>(bench.env.random() % ref::kLusPerLb));
        ask.size = size;
        return true;
      },
      count);
}

void report_gc(Bench& bench) {
  const Bench::Races races = bench.races();
  uint64_t live = 0;
  for (const auto& [pb, victim] : bench.victims()) live += victim.erased ? victim.live_lus : 0;
  for (const Bench::Victim& victim : bench.history()) live += victim.live_lus;
  uint64_t relocated = 0;
  for (const Bench::Copy& copy : bench.copies()) relocated += !copy.stale;
  char text[400];
  std::snprintf(text, sizeof(text),
                "%llu victims erased holding %llu live LUs at their first read, %llu GC units "
                "programmed, %zu LUs relocated (%llu already stale), races hit: rewritten between OOB read and lookup %llu, between lookup "
                "and program %llu, between program and commit %llu",
                static_cast<unsigned long long>(bench.gc_erases()),
                static_cast<unsigned long long>(live),
                static_cast<unsigned long long>(bench.gc_units()), bench.copies().size(),
                static_cast<unsigned long long>(bench.copies().size() - relocated),
                static_cast<unsigned long long>(races.read_to_lookup),
                static_cast<unsigned long long>(races.lookup_to_program),
                static_cast<unsigned long long>(races.program_to_commit));
  bench.report(text);
}

}  // namespace

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Host overwrites aimed at the LUs GC is moving: the host's data always wins
int test_gc_race(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  drive.batch_timeout = 150;
  return run_gc_test("gc_race", args, drive, [&args](Bench& bench) {
    bench.traffic.size_tiny = 0.0;
    bench.traffic.size_medium = 0.3;
    bench.format();

    // Every GC read and relocation draws host rewrites of some of its LPNs
    uint64_t aimed = 0;
    const uint64_t aim_limit = plusarg(args, "aimed", 1000);
    bench.on_gc_read = [&bench, &aimed, aim_limit](const FlashCmd&, const Oob& oob) {
      for (unsigned slot = 0; slot < oob.count && slot < 8; ++slot) {
        if (aimed < aim_limit && bench.env.chance(0.3)) {
          bench.write(oob.slots[slot].lpn, 0, true);
          ++aimed;
        }
      }
    };
    bench.on_program = [&bench, &aimed, aim_limit](const FlashCmd& cmd) {
      if (cmd.oob.stream != kStreamGc) return;
      for (unsigned slot = 0; slot < cmd.oob.count && slot < 8; ++slot) {
        if (aimed < aim_limit && bench.env.chance(0.3)) {
          bench.write(cmd.oob.slots[slot].lpn, 0, true);
          ++aimed;
        }
      }
    };

    sequential_source(bench, 0, 2, 0);
    bench.drain(2000000);
    random_source(bench, 2, 0.85, 0, plusarg(args, "requests", 1500));
    bench.drain(3000000);
    bench.on_gc_read = nullptr;
    bench.on_program = nullptr;

    // The threshold is above what the live data leaves free, so GC would go
    // on copying full victims; it finishes the one in hand and stops
    bench.set_gc_threshold(0);
    bench.check_invariants();

    report_gc(bench);
    bench.report(std::to_string(aimed) + " host writes aimed at LUs GC had just read or relocated");
    const Bench::Races races = bench.races();
    bench.check(bench.gc_erases() >= 2, "GC erased " + std::to_string(bench.gc_erases()) +
                                            " victims, want at least 2");
    bench.check(races.read_to_lookup + races.lookup_to_program + races.program_to_commit > 0,
                "no relocation raced a host rewrite");
  });
}

// DR1: a shared PU cut in the middle keeps every remnant through GC
int test_gc_dr1(const Args& args) {
  Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 8;
  drive.gc_threshold = 0;
  drive.reserve = 2;
  drive.batch_timeout = 100;
  return run_gc_test("gc_dr1", args, drive, [&drive](Bench& bench) {
    bench.traffic.size_in_order = true;
    bench.format();

    // LPNs 10..12 of LB 0 in one PU at slots 0..2
    for (unsigned p = 10; p <= 12; ++p) bench.write(lpn_of(0, p), 1000);
    bench.drain(200000);
    const ref::Location first = bench.committed(lpn_of(0, 10));
    bench.check(first.mapped && first.slot == 0, "LPN 10 not committed at slot 0");
    bool shared = first.mapped && first.slot == 0;
    for (unsigned p = 11; p <= 12; ++p) {
      const ref::Location location = bench.committed(lpn_of(0, p));
      const bool in_place = location.mapped && location.pua == first.pua && location.slot == p - 10;
      bench.check(in_place, "LPN " + std::to_string(p) + " not at slot " + std::to_string(p - 10) +
                                " of the PU of LPN 10");
      shared = shared && in_place;
    }
    if (!shared) return;
    const uint64_t victim = first.pua >> 10;

    // Overwrite 11, then look every remnant up
    bench.write(lpn_of(0, 11), 1000);
    bench.drain(200000);
    for (unsigned p = 10; p <= 12; ++p) bench.lookup(lpn_of(0, p));
    bench.drain(200000);

    // Fill the PB with LB 1 and rewrite it, so only 10 and 12 stay valid
    sequential_source(bench, 1, 1, 4096);
    bench.drain(2000000);
    sequential_source(bench, 1, 1, 4096);
    bench.drain(2000000);
    bench.settle(2000, 200000);

    // GC takes the PB with the lowest valid fraction
    bench.set_gc_threshold(drive.pb_count);
    bench.run_until([&] { return bench.erased(victim); }, 100000);
    bench.check(bench.erased(victim), "PB " + std::to_string(victim) + " was not collected");
    bench.set_gc_threshold(0);

    // Lookups after the erase give the relocated copies
    for (unsigned p = 10; p <= 12; p += 2) {
      const uint64_t lpn = lpn_of(0, p);
      const Bench::Copy* copy = nullptr;
      for (const Bench::Copy& candidate : bench.copies()) {
        if (candidate.lpn == lpn && (candidate.src_pua >> 10) == victim) copy = &candidate;
      }
      if (copy == nullptr) {
        bench.fail("LPN " + std::to_string(p) + " was not relocated out of PB " +
                   std::to_string(victim));
        continue;
      }
      bench.check(copy->src_pua == first.pua && copy->src_slot == p - 10,
                  "relocation of LPN " + std::to_string(p) + " names source " +
                      place(copy->src_pua, copy->src_slot) + ", want " + place(first.pua, p - 10));
      bench.collect(true);
      bench.lookup(lpn);
      bench.drain(200000);
      bench.collect(false);
      auto seen = bench.seen().find(lpn);
      const ref::Location moved{true, copy->pua, copy->slot};
      bench.check(seen != bench.seen().end() && seen->second == moved,
                  "lookup of LPN " + std::to_string(p) +
                      " after the erase does not give its relocated copy at " +
                      place(copy->pua, copy->slot));
    }
    bench.check_invariants();
    report_gc(bench);
  });
}

// DR4: a host batch across a PB end, the pool at the reserve, GC running
int test_gc_dr4(const Args& args) {
  Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 6;
  drive.gc_threshold = 3;
  drive.reserve = 2;
  drive.batch_timeout = 300;
  return run_gc_test("gc_dr4", args, drive, [&args](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.format();

    // Three small LUs first, so that batches of 64 incompressible LUs cross PB ends
    for (unsigned p = 0; p < 3; ++p) bench.write(lpn_of(2, 1000 + p), 900);
    bench.drain(200000);

    // Straddles: a host program to a new PB while writes programmed into the
    // previous one are unanswered
    uint64_t straddles = 0;
    uint64_t last_pb = ~uint64_t{0};
    bench.on_program = [&](const FlashCmd& cmd) {
      if (cmd.oob.stream != kStreamHost) return;
      const uint64_t pb = cmd.pua >> 10;
      if (last_pb != ~uint64_t{0} && pb != last_pb && bench.holds_waiting_write(last_pb)) {
        ++straddles;
      }
      last_pb = pb;
    };

    random_source(bench, 1, 1.0, 4096, plusarg(args, "requests", 4500));
    uint64_t stall_reads = 0;
    uint64_t erases_while_stalled = 0;
    while (!bench.host_idle()) {
      bench.tick(256);
      const uint64_t erases = bench.gc_erases();
      const bool stalled = bench.read_reg(THB_REG_STATUS) & THB_STATUS_HOST_STALL_MASK;
      stall_reads += stalled;
      if (stalled) {
        bench.tick(512);
        erases_while_stalled += bench.gc_erases() > erases;
      }
    }
    bench.on_program = nullptr;
    bench.check_invariants();
    report_gc(bench);
    bench.report(std::to_string(straddles) + " host batches crossed a PB end, " +
                 std::to_string(stall_reads) + " STATUS reads saw HOST_STALL, " +
                 std::to_string(erases_while_stalled) + " GC erases while the host was stalled");
    bench.check(stall_reads > 0, "the host never stalled at the reserve");
    bench.check(straddles > 0, "no host batch crossed a PB end");
    bench.check(erases_while_stalled > 0, "GC never erased while the host was stalled");
  });
}

// DR8: response backpressure and late releases while GC collects the PB the
// lookups point into
int test_gc_dr8(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  drive.batch_timeout = 150;
  drive.watchdog = 100000;
  return run_gc_test("gc_dr8", args, drive, [&args](Bench& bench) {
    bench.traffic.size_tiny = 0.0;
    bench.format();
    sequential_source(bench, 0, 1, 0);
    bench.drain(2000000);

    // Lookups of the LPNs GC has just read from its victim
    bench.on_gc_read = [&bench](const FlashCmd&, const Oob& oob) {
      for (unsigned slot = 0; slot < oob.count && slot < 8; ++slot) {
        if (bench.env.chance(0.25)) bench.lookup(oob.slots[slot].lpn, true);
      }
    };
    bench.traffic.rsp_ready = 0.5;
    bench.traffic.stall_start = 0.0005;
    bench.traffic.stall_min = 200;
    bench.traffic.stall_max = 3000;
    bench.traffic.release_min = 100;
    bench.traffic.release_max = 3000;
    random_source(bench, 2, 0.7, 0, plusarg(args, "requests", 1500));
    bench.drain(4000000);
    bench.on_gc_read = nullptr;
    bench.set_gc_threshold(0);

    // Lookups into a victim that were answered before its erase and released
    // after its first relocation: the fence had to wait for them
    bench.check_invariants();
    report_gc(bench);
    bench.report(std::to_string(bench.fenced()) + " lookups into a victim were released after its "
                 "first relocation and before its erase");
    bench.check(bench.gc_erases() >= 1, "GC erased no victim");
    bench.check(bench.fenced() >= 1, "no lookup into a victim was held across its relocation");
  });
}

// DR9: a victim whose every PU keeps two non-consecutive live LUs
int test_gc_dr9(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 8;
  drive.gc_threshold = 0;
  drive.reserve = 2;
  drive.batch_timeout = 400;
  return run_gc_test("gc_dr9", args, drive, [&drive](Bench& bench) {
    bench.traffic.size_in_order = true;
    bench.traffic.size_delay_max = 4;
    bench.format();

    // 4,096 LUs of 1,000 bytes: four to a PU, the first PB exactly
    sequential_source(bench, 0, 4, 1000);
    bench.drain(3000000);
    std::map<uint64_t, std::vector<uint64_t>> units;  // PUA to LPNs by slot
    uint64_t victim = ~uint64_t{0};
    for (const FlashCmd& cmd : bench.programs()) {
      if (victim == ~uint64_t{0}) victim = cmd.pua >> 10;
      if ((cmd.pua >> 10) != victim) continue;
      for (unsigned slot = 0; slot < cmd.oob.count; ++slot) {
        units[cmd.pua].push_back(cmd.oob.slots[slot].lpn);
      }
    }
    bench.check(units.size() == kUnitsPerPb,
                "the first PB holds " + std::to_string(units.size()) + " PUs");

    // Keep slots 0 and 2 of every PU, rewrite the rest elsewhere
    uint64_t kept = 0;
    uint64_t two_kept = 0;
    for (const auto& [pua, lpns] : units) {
      two_kept += lpns.size() >= 3;
      for (unsigned slot = 0; slot < lpns.size(); ++slot) {
        if (slot == 0 || slot == 2) {
          ++kept;
        } else {
          bench.write(lpns[slot], 1000);
        }
      }
    }
    bench.drain(3000000);
    bench.settle(2000, 200000);
    bench.report(std::to_string(two_kept) + " of " + std::to_string(units.size()) +
                 " PUs of PB " + std::to_string(victim) + " keep two non-consecutive LUs, " +
                 std::to_string(kept) + " survivors in all");
    bench.check(two_kept == units.size(), "not every PU of the victim keeps two LUs");

    // Collect it
    const uint64_t units_before = bench.gc_units();
    bench.set_gc_threshold(drive.pb_count);
    bench.run_until([&] { return bench.erased(victim); }, 400000);
    bench.check(bench.erased(victim), "PB " + std::to_string(victim) + " was not collected");
    bench.set_gc_threshold(0);
    bench.check_invariants();

    // Expected: the packing rule puts four of the 1,000-byte survivors in a PU
    const uint64_t used = bench.gc_units() - units_before;
    const uint64_t ideal = (kept + 3) / 4;
    const unsigned freed = bench.erased(victim) ? 1 : 0;
    const double gain = freed - static_cast<double>(used) / kUnitsPerPb;
    char text[240];
    std::snprintf(text, sizeof(text),
                  "net free-block gain %.3f PB per victim (%u PB erased, %llu GC units "
                  "for %llu survivors, %.3f PB; the packing rule needs %llu units, gain %.3f)",
                  gain, freed, static_cast<unsigned long long>(used),
                  static_cast<unsigned long long>(kept),
                  static_cast<double>(used) / kUnitsPerPb, static_cast<unsigned long long>(ideal),
                  1.0 - static_cast<double>(ideal) / kUnitsPerPb);
    bench.report(text);
    bench.check(used * 10 <= ideal * 11, "relocation took " + std::to_string(used) +
                                             " units, the packing rule needs " +
                                             std::to_string(ideal));
    if (freed != 0) bench.check(gain > 0.0, "GC of the victim consumed more than it freed");
  });
}

// R2: at the reserve, a lookup waiting behind a stalled host write must not
// hold up the erase that frees the PB the write needs
int test_gc_r2(const Args& args) {
  Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 4;
  drive.gc_threshold = 0;
  drive.reserve = 1;
  drive.batch_timeout = 100;
  drive.watchdog = 300000;
  return run_gc_test("gc_r2", args, drive, [&drive](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.traffic.max_outstanding = 40;
    bench.format();

    // LB 1 p 0..15 stay valid; LB 0 is written over and over until the host stalls
    for (unsigned p = 0; p < 16; ++p) bench.write(lpn_of(1, p), 4096);
    bench.drain(200000);
    auto next = std::make_shared<uint64_t>(0);
    bench.set_source(
        [next](Bench::Ask& ask) {
          ask.op = kWrite;
          ask.lpn = lpn_of(0, static_cast<unsigned>((*next)++ % ref::kLusPerLb));
          ask.size = 4096;
          return true;
        },
        5 * uint64_t{kUnitsPerPb});
    uint64_t last_ok = 0;
    uint64_t quiet_since = bench.now();
    while (bench.now() - quiet_since < 4000) {
      bench.tick(256);
      if (bench.writes_ok() != last_ok) {
        last_ok = bench.writes_ok();
        quiet_since = bench.now();
      }
      if (bench.now() > 3000000) break;
    }
    const bool stalled = bench.read_reg(THB_REG_STATUS) & THB_STATUS_HOST_STALL_MASK;
    bench.check(stalled, "writes stopped without STATUS.HOST_STALL");
    bench.set_source(nullptr, 0);
    if (!stalled) return;
    bench.traffic.max_outstanding = kTags;

    // Lookups that hold translations into LB 1's PB, then a write and a lookup behind it
    bench.traffic.release_min = 3000;
    bench.traffic.release_max = 6000;
    for (unsigned p = 0; p < 16; ++p) bench.lookup(lpn_of(1, p));
    bench.run_until([&] { return bench.lookups_done() >= 16; }, 20000);
    const uint64_t target = lpn_of(2, 5);
    bench.write(target, 4096);
    bench.tick(200);
    bench.lookup(target);
    bench.tick(200);
    const int waiting_tag = bench.tag_of_last();
    bench.check(bench.tag_waits(waiting_tag, target),
                "the lookup of the stalled write's LPN was answered");

    // GC on: the erase must come while that lookup still waits
    bool erase_with_waiting = false;
    bench.on_erase = [&](uint64_t) {
      erase_with_waiting = erase_with_waiting || bench.tag_waits(waiting_tag, target);
    };
    bench.set_gc_threshold(2);
    if (!bench.run_until([&] { return bench.host_idle(); }, 200000)) {
      std::string states;
      for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
        const uint64_t entry = bench.env.drive_config().block_base + 32 * pb;
        const uint32_t word0 = bench.env.coherent_word(entry);
        const uint32_t word1 = bench.env.coherent_word(entry + 4);
        states += " PB " + std::to_string(pb) + " state " + std::to_string((word1 >> 16) & 7) +
                  " curpgs " + std::to_string(word0 & 0x3fff) + ",";
      }
      bench.report("stuck after " + std::to_string(bench.gc_erases()) + " GC erases: FREE_PBS " +
                   std::to_string(bench.read_reg(THB_REG_FREE_PBS)) + ", HOST_STALL " +
                   std::to_string((bench.read_reg(THB_REG_STATUS) & THB_STATUS_HOST_STALL_MASK) !=
                                  0) +
                   "," + states);
      bench.fail("the stalled write and the lookup behind it never completed");
      return;
    }
    bench.on_erase = nullptr;
    bench.check(bench.gc_erases() >= 1, "GC erased nothing");
    bench.check(erase_with_waiting,
                "no erase happened while the lookup behind the stalled write waited");
    bench.set_gc_threshold(0);
    bench.traffic.release_min = 0;
    bench.traffic.release_max = 20;
    bench.check_invariants();
    report_gc(bench);
  });
}

// Everything at once on a small drive, then the three invariants
int test_gc_soak(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  drive.batch_timeout = 200;
  return run_gc_test("gc_soak", args, drive, [&args](Bench& bench) {
    Traffic& traffic = bench.traffic;
    traffic.issue = 0.9;
    traffic.rsp_ready = 0.8;
    traffic.rel_valid = 0.8;
    traffic.release_max = 100;
    traffic.size_delay_max = 60;
    traffic.size_valid = 0.8;
    traffic.size_tiny = 0.1;
    traffic.size_medium = 0.2;
    traffic.stall_start = 0.0002;
    traffic.stall_min = 50;
    traffic.stall_max = 400;
    bench.flash.config().cmd_ready = 0.7;
    bench.flash.config().cpl_valid = 0.8;
    bench.format();

    // Hot LPNs get a quarter of the writes
    bench.set_source(
        [&bench](Bench::Ask& ask) {
          ask.op = bench.env.chance(0.65) ? kWrite : kLookup;
          const bool hot = bench.env.chance(0.25);
          const uint32_t lb = static_cast<uint32_t>(bench.env.random() % 2);
          const uint64_t span = hot ? 32 : ref::kLusPerLb;
          const unsigned p = static_cast<unsigned>(bench.env.random() % span);
          ask.lpn = lpn_of(hot ? 0 : lb, p);
          return true;
        },
        plusarg(args, "requests", 3000));
    bench.drain(6000000);
    bench.set_gc_threshold(0);
    bench.check_invariants();
    report_gc(bench);
    bench.check(bench.gc_erases() >= 1, "GC erased no victim");
  });
}

}  // namespace thb::top
