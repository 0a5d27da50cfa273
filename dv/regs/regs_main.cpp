// Register unit tests through APB, against a cycle model of the register map
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vthb_regs_tb.h"
#include "thb_regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kNumEvents = 19;
constexpr int kNumActive = 12;
constexpr int kNumCounters = 19;  // CYCLES, then the eighteen event counters
constexpr int kMaxMessages = 40;
constexpr int kNumBases = 6;

// Event bits in the order the wrapper takes them
enum EventBit : int {
  kLookupDone = 0,
  kFeErrRsp,
  kLookupErrRsp,
  kBadSize,
  kBadRelease,
  kDescErr,
  kMemErr,
  kCacheHit,
  kCacheMiss,
  kEccCorrected,
  kEccUncorrected,
  kAxiErr,
  kDirtyLoss,
  kWriteDone,
  kHeapExhausted,
  kBadBlock,
  kFlashUnknownCpl,
  kReserveStall,
  kFormatDone
};

constexpr uint64_t kAddrMask = (1ull << 40) - 1;
constexpr uint32_t kCountMask = (1u << 30) - 1;
constexpr uint32_t kTimerMask = 0xffffu;
constexpr uint32_t kIrqMask = 0x1ffu;
constexpr uint32_t kTimestampMask = (1u << 28) - 1;

std::string Fmt(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string Fmt(const char* fmt, ...) {
  char buf[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buf, sizeof buf, fmt, args);
  va_end(args);
  return buf;
}

// ---------------------------------------------------------------------------
// Register model, written from the register document
// ---------------------------------------------------------------------------

enum class Kind { kUnmapped, kRo, kRw, kRwLocked, kW1c, kCounter, kWo };

struct Model {
  bool enable = false;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint64_t base[kNumBases] = {};  // dir, heap base, heap size, block, ckpt, heap meta
  uint32_t lb_count = 0;
  uint32_t pb_count = 0;
  uint32_t gc_threshold = 0;
  uint32_t reserve = 0;
  uint32_t batch_timeout = 0x100;
  uint32_t ts_prescale = 0;
  uint32_t counters[kNumCounters] = {};
  uint32_t active[kNumActive] = {};
  uint32_t events_q = 0;
  uint32_t active_q = 0;
  bool format_pulse = false;

  // Timestamp: advances when the prescaler reaches TS_PRESCALE
  uint32_t prescale_count = 0;
  uint32_t timestamp = 0;

  // Status inputs of the current cycle
  bool format_busy_in = false;
  bool host_stall_in = false;
  uint32_t free_count_in = 0;

  static Kind Decode(uint32_t addr) {
    const uint32_t a = addr & 0xffcu;
    if (a == 0x000 || a == 0x004 || a == 0x00c || a == 0x088) return Kind::kRo;
    if (a == 0x008 || a == 0x014) return Kind::kRw;
    if (a == 0x010) return Kind::kW1c;
    if (a == 0x018) return Kind::kWo;
    if (a >= 0x040 && a <= 0x084) return Kind::kRwLocked;
    if (a >= 0x100 && a <= 0x148) return Kind::kCounter;
    if (a >= 0x180 && a <= 0x1ac) return Kind::kCounter;
    return Kind::kUnmapped;
  }

  bool irq() const { return (irq_status & irq_enable & kIrqMask) != 0; }
  bool format_running() const { return format_busy_in || format_pulse; }

  uint32_t Value(uint32_t addr) const {
    const uint32_t a = addr & 0xffcu;
    switch (a) {
      case 0x000: return 0x54484231u;
      case 0x004: return 0x00010000u;
      case 0x008: return enable ? 1u : 0u;
      case 0x00c: return (enable ? 1u : 0u) | (format_running() ? 2u : 0u) | (host_stall_in ? 4u : 0u);
      case 0x010: return irq_status;
      case 0x014: return irq_enable;
      case 0x018: return 0;
      case 0x068: return lb_count;
      case 0x06c: return pb_count;
      case 0x070: return static_cast<uint32_t>(base[5]);
      case 0x074: return static_cast<uint32_t>(base[5] >> 32);
      case 0x078: return gc_threshold;
      case 0x07c: return reserve;
      case 0x080: return batch_timeout;
      case 0x084: return ts_prescale;
      case 0x088: return free_count_in;
      default: break;
    }
    if (a >= 0x040 && a <= 0x064) {
      const uint64_t v = base[(a - 0x040) / 8];
      return (a & 4u) ? static_cast<uint32_t>(v >> 32) : static_cast<uint32_t>(v);
    }
    if (a >= 0x100 && a <= 0x148) return counters[(a - 0x100) / 4];
    if (a >= 0x180 && a <= 0x1ac) return active[(a - 0x180) / 4];
    return 0;
  }

  // Refusal is decided from the state of the setup cycle
  bool Refused(bool write, uint32_t addr, uint32_t strb) const {
    const Kind k = Decode(addr);
    if (k == Kind::kUnmapped) return true;
    if (!write) return false;
    if (strb != 0xfu) return true;
    if (k == Kind::kRo) return true;
    if (k == Kind::kRwLocked && enable) return true;
    if (k == Kind::kWo && (enable || format_running())) return true;
    return false;
  }

  static void SetAddr(uint64_t& v, uint32_t a, uint32_t data) {
    if (a & 4u) {
      v = (v & 0xffffffffull) | (static_cast<uint64_t>(data & 0xffu) << 32);
    } else {
      v = (v & ~0xffffffffull) | data;
    }
  }

  // One clock edge: registered events count, the timer steps with the
  // configuration of this cycle, then the write of an access phase that ends
  // here lands
  void Edge(uint32_t events_in, uint32_t active_in, bool write, uint32_t addr, uint32_t data) {
    const uint32_t e = events_q;
    auto bit = [e](int b) { return (e >> b) & 1u; };
    uint32_t inc[kNumCounters];
    inc[0] = 1;
    inc[1] = bit(kLookupDone);
    inc[2] = bit(kFeErrRsp) + bit(kLookupErrRsp);
    inc[3] = bit(kBadSize);
    inc[4] = bit(kBadRelease);
    inc[5] = bit(kDescErr);
    inc[6] = bit(kMemErr);
    inc[7] = bit(kCacheHit);
    inc[8] = bit(kCacheMiss);
    inc[9] = bit(kEccCorrected);
    inc[10] = bit(kEccUncorrected);
    inc[11] = bit(kAxiErr);
    inc[12] = bit(kDirtyLoss);
    inc[13] = bit(kWriteDone);
    inc[14] = bit(kHeapExhausted);
    inc[15] = bit(kBadBlock);
    inc[16] = bit(kFlashUnknownCpl);
    inc[17] = bit(kReserveStall);
    inc[18] = bit(kFormatDone);
    uint32_t set = 0;
    if (bit(kFeErrRsp) || bit(kBadSize) || bit(kBadRelease)) set |= 1u << 0;
    if (bit(kDescErr)) set |= 1u << 1;
    if (bit(kMemErr) || bit(kEccUncorrected) || bit(kAxiErr)) set |= 1u << 2;
    if (bit(kDirtyLoss)) set |= 1u << 3;
    if (bit(kEccCorrected)) set |= 1u << 4;
    if (bit(kHeapExhausted)) set |= 1u << 5;
    if (bit(kBadBlock) || bit(kFlashUnknownCpl)) set |= 1u << 6;
    if (bit(kReserveStall)) set |= 1u << 7;
    if (bit(kFormatDone)) set |= 1u << 8;

    if (prescale_count >= ts_prescale) {
      prescale_count = 0;
      timestamp = (timestamp + 1) & kTimestampMask;
    } else {
      ++prescale_count;
    }

    bool clear_counter[kNumCounters] = {};
    bool clear_active[kNumActive] = {};
    uint32_t w1c = 0;
    format_pulse = false;
    if (write) {
      const uint32_t a = addr & 0xffcu;
      if (a == 0x008) {
        enable = (data & 1u) != 0;
        if (data & 2u) {
          for (bool& c : clear_counter) c = true;
          for (bool& c : clear_active) c = true;
        }
      } else if (a == 0x010) {
        w1c = data & kIrqMask;
      } else if (a == 0x014) {
        irq_enable = data & kIrqMask;
      } else if (a == 0x018) {
        format_pulse = (data & 1u) != 0;
      } else if (a >= 0x040 && a <= 0x064) {
        SetAddr(base[(a - 0x040) / 8], a, data);
      } else if (a == 0x068) {
        lb_count = data & kCountMask;
      } else if (a == 0x06c) {
        pb_count = data & kCountMask;
      } else if (a == 0x070 || a == 0x074) {
        SetAddr(base[5], a, data);
      } else if (a == 0x078) {
        gc_threshold = data & kCountMask;
      } else if (a == 0x07c) {
        reserve = data & kCountMask;
      } else if (a == 0x080) {
        batch_timeout = data & kTimerMask;
      } else if (a == 0x084) {
        ts_prescale = data & kTimerMask;
      } else if (a >= 0x100 && a <= 0x148) {
        clear_counter[(a - 0x100) / 4] = true;
      } else if (a >= 0x180 && a <= 0x1ac) {
        clear_active[(a - 0x180) / 4] = true;
      }
    }

    for (int i = 0; i < kNumCounters; ++i) counters[i] = (clear_counter[i] ? 0u : counters[i]) + inc[i];
    for (int i = 0; i < kNumActive; ++i) {
      active[i] = (clear_active[i] ? 0u : active[i]) + ((active_q >> i) & 1u);
    }
    irq_status = (irq_status & ~w1c) | set;
    events_q = events_in;
    active_q = active_in;
  }
};

// ---------------------------------------------------------------------------
// Harness
// ---------------------------------------------------------------------------

struct Transfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  uint32_t strb = 0xf;
  uint32_t prot = 0;
};

struct Result {
  bool error = false;
  uint32_t data = 0;
};

class Env {
 public:
  Env(int argc, char** argv, uint64_t seed) : rng_(seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    ctx_->fatalOnError(false);
    ctx_->randReset(2);
    uint64_t init_seed = seed;
  for (int i = 1; i < argc; ++i) {
    if (strncmp(argv[i], "+initseed=", 10) == 0) init_seed = strtoull(argv[i] + 10, nullptr, 10);
  }
  ctx_->randSeed(static_cast<int>(init_seed & 0x7fffffff));
    top_ = std::make_unique<Vthb_regs_tb>(ctx_.get());
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
  }
  ~Env() {
    top_->final();
#if VM_COVERAGE
    ctx_->coveragep()->write();
#endif
  }

  void Fail(const std::string& msg) {
    ++errors_;
    if (errors_ <= kMaxMessages) printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), msg.c_str());
  }
  int errors() const { return errors_; }
  uint64_t cycle() const { return cycle_; }
  const Model& model() const { return model_; }
  std::mt19937_64& rng() { return rng_; }

  // Event and activity inputs: random pulses, plus any scheduled ones
  double event_rate = 0.0;
  double active_rate = 0.0;
  void PulseAt(uint64_t cycle, uint32_t events) { scheduled_[cycle] |= events; }

  // Status inputs. The format unit is stood in for: busy rises the cycle after
  // the command pulse and stays high for format_cycles cycles.
  bool host_stall = false;
  uint32_t free_count = 0;
  bool random_status = false;
  uint64_t format_cycles = 20;
  bool format_busy() const { return cycle_ >= busy_from_ && cycle_ < busy_until_; }
  uint64_t format_busy_left() const { return format_busy() ? busy_until_ - cycle_ : 0; }
  uint64_t format_pulses() const { return format_pulses_; }

  // Reset asserted in the middle of the next cycle, after the master drives it
  void Reset(int cycles) {
    DriveApb(true);
    DriveEvents();
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    in_reset_ = true;
    CheckResetOutputs("at reset assertion");
    model_ = Model{};
    busy_from_ = 0;
    busy_until_ = 0;
    phase_ = Phase::kIdle;
    queue_.clear();
    for (int i = 0; i < cycles; ++i) Tick();
    top_->rst_ni = 1;
    top_->eval();
    in_reset_ = false;
    reset_end_ = cycle_;
  }

  void Tick() {
    if (in_reset_) {
      DriveJunk();
    } else {
      DriveApb(true);
      DriveEvents();
    }
    top_->eval();
    if (in_reset_) {
      CheckResetOutputs("before the clock edge");
    } else {
      CheckOutputs();
      if (top_->cmd_format_o) {
        ++format_pulses_;
        busy_from_ = cycle_ + 1;
        busy_until_ = cycle_ + 1 + format_cycles;
      }
    }

    // Model of this edge, from this cycle's inputs
    bool write = false;
    if (!in_reset_ && phase_ == Phase::kAccess) write = current_.write && !captured_.error;
    const uint32_t events_in = top_->events_i;
    const uint32_t active_in = top_->unit_active_i;

    top_->clk_i = 1;
    ctx_->timeInc(1);
    top_->eval();
    if (ctx_->gotError() && !assert_seen_) {
      Fail("concurrent assertion failed (message above)");
      assert_seen_ = true;
    }
    if (in_reset_) CheckResetOutputs("after the clock edge");
    top_->clk_i = 0;
    ctx_->timeInc(1);
    top_->eval();

    if (!in_reset_) {
      model_.Edge(events_in, active_in, write, current_.addr, current_.data);
      AdvanceApb();
    }
    ++cycle_;
  }

  void Run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) Tick();
  }

  // Queue a transfer; idle cycles before its setup phase
  void Queue(const Transfer& t, int idle = 0) { queue_.push_back({t, idle}); }

  Result Do(const Transfer& t, int idle = 0) {
    Queue(t, idle);
    const size_t done = results_.size() + queue_.size() + (phase_ != Phase::kIdle ? 1 : 0);
    for (int i = 0; i < 10000 && results_.size() < done; ++i) Tick();
    if (results_.size() < done) {
      Fail("APB transfer never completed");
      return {};
    }
    return results_.back();
  }
  uint32_t Read(uint32_t addr, bool* error = nullptr) {
    const Result r = Do({false, addr, 0, 0xf, 0});
    if (error != nullptr) *error = r.error;
    return r.data;
  }
  bool Write(uint32_t addr, uint32_t data, uint32_t strb = 0xf) { return !Do({true, addr, data, strb, 0}).error; }
  void Drain() {
    for (int i = 0; i < 100000 && (phase_ != Phase::kIdle || !queue_.empty()); ++i) Tick();
  }
  size_t transfers() const { return results_.size(); }
  const Result& last() const { return results_.back(); }

 private:
  enum class Phase { kIdle, kSetup, kAccess };

  void DriveApb(bool advance_queue) {
    Vthb_regs_tb& d = *top_;
    if (phase_ == Phase::kIdle && advance_queue && !queue_.empty()) {
      if (queue_.front().second > 0) {
        --queue_.front().second;
      } else {
        current_ = queue_.front().first;
        queue_.erase(queue_.begin());
        phase_ = Phase::kSetup;
      }
    }
    if (phase_ == Phase::kIdle) {
      // Idle bus: address and data lines carry noise
      d.psel_i = 0;
      d.penable_i = 0;
      d.pwrite_i = rng_() & 1;
      d.paddr_i = rng_() & 0xfff;
      d.pwdata_i = static_cast<uint32_t>(rng_());
      d.pstrb_i = rng_() & 0xf;
      d.pprot_i = rng_() & 7;
      return;
    }
    d.psel_i = 1;
    d.penable_i = phase_ == Phase::kAccess;
    d.pwrite_i = current_.write;
    d.paddr_i = current_.addr & 0xfff;
    d.pwdata_i = current_.data;
    d.pstrb_i = current_.strb;
    d.pprot_i = current_.prot;
  }

  void DriveEvents() {
    uint32_t events = 0;
    uint32_t active = 0;
    std::uniform_real_distribution<double> u(0.0, 1.0);
    for (int i = 0; i < kNumEvents; ++i) {
      if (u(rng_) < event_rate) events |= 1u << i;
    }
    for (int i = 0; i < kNumActive; ++i) {
      if (u(rng_) < active_rate) active |= 1u << i;
    }
    auto it = scheduled_.find(cycle_);
    if (it != scheduled_.end()) {
      events |= it->second;
      scheduled_.erase(it);
    }
    top_->events_i = events;
    top_->unit_active_i = active;

    if (random_status) {
      host_stall = (rng_() & 7) == 0;
      free_count = static_cast<uint32_t>(rng_()) & kCountMask;
    }
    top_->format_busy_i = format_busy();
    top_->host_stall_i = host_stall;
    top_->free_count_i = free_count & kCountMask;
    model_.format_busy_in = format_busy();
    model_.host_stall_in = host_stall;
    model_.free_count_in = free_count & kCountMask;
  }

  void DriveJunk() {
    Vthb_regs_tb& d = *top_;
    d.psel_i = rng_() & 1;
    d.penable_i = rng_() & 1;
    d.pwrite_i = rng_() & 1;
    d.paddr_i = rng_() & 0xfff;
    d.pwdata_i = static_cast<uint32_t>(rng_());
    d.pstrb_i = rng_() & 0xf;
    d.pprot_i = rng_() & 7;
    d.events_i = rng_() & 0x7ffff;
    d.unit_active_i = rng_() & 0xfff;
    d.format_busy_i = rng_() & 1;
    d.host_stall_i = rng_() & 1;
    d.free_count_i = rng_() & kCountMask;
  }

  // Setup captures the result from the state of this cycle; the access phase
  // ends at this edge
  void AdvanceApb() {
    if (phase_ == Phase::kSetup) {
      phase_ = Phase::kAccess;
    } else if (phase_ == Phase::kAccess) {
      results_.push_back(captured_);
      phase_ = Phase::kIdle;
    }
  }

  void CheckOutputs() {
    const Vthb_regs_tb& d = *top_;
    // pready_o is set by the first rising edge after reset
    const bool ready_expected = cycle_ - reset_end_ + 1 >= 2;
    if (d.pready_o != ready_expected) {
      Fail(Fmt("pready_o %d in cycle %llu after reset, expected %d", d.pready_o,
               static_cast<unsigned long long>(cycle_ - reset_end_ + 1), ready_expected));
    }

    if (phase_ == Phase::kSetup) {
      captured_.error = model_.Refused(current_.write, current_.addr, current_.strb);
      captured_.data = captured_.error || current_.write ? 0u : model_.Value(current_.addr);
    }
    if (phase_ == Phase::kAccess) {
      if (d.pslverr_o != captured_.error) {
        Fail(Fmt("%s 0x%03x: pslverr_o %d, expected %d", current_.write ? "write" : "read", current_.addr,
                 d.pslverr_o, captured_.error));
      }
      if (!current_.write && d.prdata_o != captured_.data) {
        Fail(Fmt("read 0x%03x: prdata_o 0x%08x, expected 0x%08x", current_.addr, d.prdata_o, captured_.data));
      }
    }

    if (d.irq_o != model_.irq()) {
      Fail(Fmt("irq_o %d, expected %d (status 0x%x enable 0x%x)", d.irq_o, model_.irq(), model_.irq_status,
               model_.irq_enable));
    }
    const uint64_t bases[kNumBases] = {d.cfg_dir_base_o,   d.cfg_heap_base_o, d.cfg_heap_size_o,
                                       d.cfg_block_base_o, d.cfg_ckpt_base_o, d.cfg_heap_meta_base_o};
    static const char* const kNames[kNumBases] = {"dir_base",   "heap_base", "heap_size",
                                                  "block_base", "ckpt_base", "heap_meta_base"};
    for (int i = 0; i < kNumBases; ++i) {
      if ((bases[i] & kAddrMask) != model_.base[i]) {
        Fail(Fmt("cfg_o.%s 0x%010llx, expected 0x%010llx", kNames[i], static_cast<unsigned long long>(bases[i]),
                 static_cast<unsigned long long>(model_.base[i])));
      }
    }
    if (d.cfg_enable_o != model_.enable) Fail(Fmt("cfg_o.enable %d, expected %d", d.cfg_enable_o, model_.enable));
    if (d.cfg_lb_count_o != model_.lb_count) Fail(Fmt("cfg_o.lb_count 0x%x, expected 0x%x", d.cfg_lb_count_o, model_.lb_count));
    if (d.cfg_pb_count_o != model_.pb_count) Fail(Fmt("cfg_o.pb_count 0x%x, expected 0x%x", d.cfg_pb_count_o, model_.pb_count));
    const struct {
      const char* name;
      uint32_t got;
      uint32_t expected;
    } fields[] = {
        {"gc_threshold", d.cfg_gc_threshold_o, model_.gc_threshold},
        {"reserve", d.cfg_reserve_o, model_.reserve},
        {"batch_timeout", d.cfg_batch_timeout_o, model_.batch_timeout},
        {"ts_prescale", d.cfg_ts_prescale_o, model_.ts_prescale},
        {"cmd.format", d.cmd_format_o, model_.format_pulse ? 1u : 0u},
        {"timestamp", d.timestamp_o, model_.timestamp},
    };
    for (const auto& f : fields) {
      if (f.got != f.expected) Fail(Fmt("%s 0x%x, expected 0x%x", f.name, f.got, f.expected));
    }
  }

  void CheckResetOutputs(const char* where) {
    const Vthb_regs_tb& d = *top_;
    if (d.pready_o) Fail(Fmt("pready_o high in reset (%s)", where));
    if (d.irq_o) Fail(Fmt("irq_o high in reset (%s)", where));
    if (d.cfg_enable_o) Fail(Fmt("cfg_o.enable high in reset (%s)", where));
    if (d.cmd_format_o) Fail(Fmt("cmd_o.format high in reset (%s)", where));
    if (d.timestamp_o != 0) Fail(Fmt("timestamp_o not 0 in reset (%s)", where));
    if (d.cfg_batch_timeout_o != THB_BATCH_TIMEOUT_RESET) Fail(Fmt("batch_timeout not at its reset value (%s)", where));
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vthb_regs_tb> top_;
  std::mt19937_64 rng_;
  Model model_;
  uint64_t cycle_ = 0;
  uint64_t reset_end_ = 0;
  bool in_reset_ = false;
  bool assert_seen_ = false;
  int errors_ = 0;
  Phase phase_ = Phase::kIdle;
  Transfer current_;
  Result captured_;
  std::vector<std::pair<Transfer, int>> queue_;
  std::vector<Result> results_;
  std::map<uint64_t, uint32_t> scheduled_;
  uint64_t busy_from_ = 0;
  uint64_t busy_until_ = 0;
  uint64_t format_pulses_ = 0;
};

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

void Expect(Env& env, bool cond, const std::string& msg) {
  if (!cond) env.Fail(msg);
}

struct RegInfo {
  uint32_t addr;
  const char* name;
  Kind kind;
  uint32_t reset;
  uint32_t mask;  // bits that hold a value
};

// The map as the header gives it: offset, access type, reset value and width
Kind KindOf(uint32_t access) {
  switch (access) {
    case THB_ACCESS_RO: return Kind::kRo;
    case THB_ACCESS_RW: return Kind::kRw;
    case THB_ACCESS_RW_L: return Kind::kRwLocked;
    case THB_ACCESS_W1C: return Kind::kW1c;
    case THB_ACCESS_RO_WC: return Kind::kCounter;
    case THB_ACCESS_WO: return Kind::kWo;
    default: return Kind::kUnmapped;
  }
}

std::vector<RegInfo> MapFromHeader() {
  std::vector<RegInfo> r;
#define THB_REG_INFO(name, offset, access, reset, bits) r.push_back({offset, #name, KindOf(access), reset, bits});
  THB_REG_MAP(THB_REG_INFO)
#undef THB_REG_INFO
  return r;
}

// Reset values, access types and the whole address space
int TestMap(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(3);
  const std::vector<RegInfo> map = MapFromHeader();

  // Header and document agree on every register's place and type
  for (const RegInfo& r : map) {
    if (Model::Decode(r.addr) != r.kind) env.Fail(Fmt("%s at 0x%03x: header and document disagree", r.name, r.addr));
  }

  // Reset values, counters aside (they run from the first cycle); the header
  // and the document's model agree on them too
  const Model fresh;
  for (const RegInfo& r : map) {
    if (r.kind != Kind::kCounter) {
      Expect(env, fresh.Value(r.addr) == r.reset, Fmt("%s: header and document disagree on the reset value", r.name));
    }
  }
  for (const RegInfo& r : map) {
    bool error = true;
    const uint32_t v = env.Read(r.addr, &error);
    Expect(env, !error, Fmt("read of %s refused", r.name));
    if (r.kind != Kind::kCounter || r.addr != THB_REG_CYCLES) {
      Expect(env, v == r.reset, Fmt("%s reset value 0x%08x, expected 0x%08x", r.name, v, r.reset));
    }
  }

  // Every word of the space, at every byte offset; the model flags the holes
  int mapped = 0;
  for (uint32_t a = 0; a < 0x1000; a += 4) {
    bool error = false;
    env.Read(a | static_cast<uint32_t>(env.rng()() & 3), &error);
    if (!error) ++mapped;
  }
  Expect(env, mapped == static_cast<int>(map.size()), Fmt("%d readable words, expected %zu", mapped, map.size()));

  // Writes to holes change nothing and are refused
  for (uint32_t a = 0; a < 0x1000; a += 4) {
    if (Model::Decode(a) == Kind::kUnmapped) env.Write(a, static_cast<uint32_t>(env.rng()()));
  }
  for (const RegInfo& r : map) {
    if (r.kind != Kind::kCounter) env.Read(r.addr);
  }
  return env.errors();
}

// Each register's access type, field widths and strobes
int TestAccess(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  const std::vector<RegInfo> map = MapFromHeader();
  const uint32_t patterns[] = {0xffffffffu, 0x00000000u, 0xa5a5a5a5u, 0x5a5a5a5au};

  for (const RegInfo& r : map) {
    if (r.addr == THB_REG_CTRL || r.addr == THB_REG_IRQ_STATUS || r.addr == THB_REG_CMD) continue;
    for (uint32_t p : patterns) {
      const bool ok = env.Write(r.addr, p);
      Expect(env, ok == (r.kind != Kind::kRo), Fmt("write to %s %s", r.name, ok ? "taken" : "refused"));
      const uint32_t v = env.Read(r.addr);
      if (r.kind == Kind::kRw || r.kind == Kind::kRwLocked) {
        Expect(env, v == (p & r.mask), Fmt("%s wrote 0x%08x, read 0x%08x", r.name, p, v));
      }
    }
  }

  // CTRL: ENABLE holds, CNT_CLEAR reads 0; STATUS.ONLINE follows ENABLE
  env.Write(THB_REG_CTRL, 0xffffffffu);
  Expect(env, env.Read(THB_REG_CTRL) == THB_CTRL_ENABLE_MASK, "CTRL after writing all ones");
  Expect(env, env.Read(THB_REG_STATUS) == THB_STATUS_ONLINE_MASK, "STATUS.ONLINE with ENABLE set");
  env.Write(THB_REG_CTRL, 0);
  Expect(env, env.Read(THB_REG_STATUS) == 0, "STATUS.ONLINE with ENABLE clear");

  // Partial strobes are refused on writes and ignored on reads
  for (uint32_t strb = 0; strb < 15; ++strb) {
    Expect(env, !env.Write(THB_REG_LB_COUNT, 0x12345678u + strb, strb), Fmt("write with pstrb 0x%x taken", strb));
    Expect(env, !env.Write(THB_REG_IRQ_ENABLE, 0x1fu, strb), "IRQ_ENABLE write with partial strobes taken");
  }
  bool error = true;
  env.Do({false, THB_REG_ID, 0, 0x3, 5});
  Expect(env, env.Read(THB_REG_ID, &error) == THB_ID_VALUE && !error, "ID read");

  // pprot is ignored
  for (uint32_t prot = 0; prot < 8; ++prot) {
    env.Do({true, THB_REG_PB_COUNT, 0x100u + prot, 0xf, prot});
    const Result r = env.Do({false, THB_REG_PB_COUNT, 0, 0xf, 7 - prot});
    Expect(env, !r.error && r.data == 0x100u + prot, "pprot changed a transfer");
  }

  // Back to back transfers see each other's writes
  env.Queue({true, THB_REG_DIR_BASE_LO, 0xdeadbeefu, 0xf, 0});
  env.Queue({false, THB_REG_DIR_BASE_LO, 0, 0xf, 0});
  env.Queue({true, THB_REG_DIR_BASE_HI, 0x1234u, 0xf, 0});
  env.Queue({false, THB_REG_DIR_BASE_HI, 0, 0xf, 0});
  env.Drain();
  return env.errors();
}

// Configuration locked while enabled, and cfg_o
int TestLock(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  const uint32_t config[] = {THB_REG_DIR_BASE_LO,   THB_REG_DIR_BASE_HI,   THB_REG_HEAP_BASE_LO, THB_REG_HEAP_BASE_HI,
                             THB_REG_HEAP_SIZE_LO,  THB_REG_HEAP_SIZE_HI,  THB_REG_BLOCK_BASE_LO, THB_REG_BLOCK_BASE_HI,
                             THB_REG_CKPT_BASE_LO,  THB_REG_CKPT_BASE_HI,  THB_REG_LB_COUNT,      THB_REG_PB_COUNT};

  // Bring-up sequence of the document's example
  env.Write(THB_REG_DIR_BASE_LO, 0);
  env.Write(THB_REG_DIR_BASE_HI, 0x10);
  env.Write(THB_REG_HEAP_BASE_HI, 0x20);
  env.Write(THB_REG_HEAP_SIZE_HI, 0x01);
  env.Write(THB_REG_BLOCK_BASE_HI, 0x30);
  env.Write(THB_REG_CKPT_BASE_HI, 0x40);
  env.Write(THB_REG_LB_COUNT, 4096);
  env.Write(THB_REG_PB_COUNT, 8192);
  env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
  env.Run(2);

  for (int round = 0; round < 4; ++round) {
    // Locked: every configuration write refused, nothing changes
    for (uint32_t a : config) {
      const uint32_t before = env.Read(a);
      Expect(env, !env.Write(a, static_cast<uint32_t>(env.rng()())), Fmt("write to 0x%03x taken while enabled", a));
      Expect(env, env.Read(a) == before, Fmt("0x%03x changed while locked", a));
    }

    // CTRL itself is never locked, CNT_CLEAR included
    Expect(env, env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK | THB_CTRL_CNT_CLEAR_MASK), "CTRL write refused");

    // Unlocked: new values reach cfg_o
    Expect(env, env.Write(THB_REG_CTRL, 0), "CTRL write refused");
    for (uint32_t a : config) {
      Expect(env, env.Write(a, static_cast<uint32_t>(env.rng()())), Fmt("write to 0x%03x refused while disabled", a));
    }
    env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
    env.Run(3);
  }
  return env.errors();
}

// Interrupt status from each event, enables, write-one-to-clear and the race
int TestIrq(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  struct Source {
    int event;
    uint32_t bit;
  };
  const Source sources[] = {
      {kFeErrRsp, THB_IRQ_REQ_ERR_MASK},       {kBadSize, THB_IRQ_REQ_ERR_MASK},
      {kBadRelease, THB_IRQ_REQ_ERR_MASK},     {kDescErr, THB_IRQ_DESC_ERR_MASK},
      {kMemErr, THB_IRQ_MEM_ERR_MASK},         {kEccUncorrected, THB_IRQ_MEM_ERR_MASK},
      {kAxiErr, THB_IRQ_MEM_ERR_MASK},         {kDirtyLoss, THB_IRQ_DIRTY_LOSS_MASK},
      {kEccCorrected, THB_IRQ_ECC_CORR_MASK},  {kLookupDone, 0},
      {kLookupErrRsp, 0},                      {kCacheHit, 0},
      {kCacheMiss, 0},                         {kWriteDone, 0},
      {kHeapExhausted, THB_IRQ_HEAP_ERR_MASK}, {kBadBlock, THB_IRQ_FLASH_ERR_MASK},
      {kFlashUnknownCpl, THB_IRQ_FLASH_ERR_MASK}, {kReserveStall, THB_IRQ_RESERVE_MASK},
      {kFormatDone, THB_IRQ_FORMAT_DONE_MASK},
  };

  for (const Source& s : sources) {
    for (int enabled = 0; enabled < 2; ++enabled) {
      env.Write(THB_REG_IRQ_ENABLE, enabled ? THB_IRQ_ALL_MASK : 0);
      env.Run(2);
      const uint64_t t = env.cycle() + 1;
      env.PulseAt(t, 1u << s.event);
      env.Run(6);
      const uint32_t status = env.Read(THB_REG_IRQ_STATUS);
      Expect(env, status == s.bit, Fmt("event %d set IRQ_STATUS 0x%x, expected 0x%x", s.event, status, s.bit));
      env.Write(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
      Expect(env, env.Read(THB_REG_IRQ_STATUS) == 0, "IRQ_STATUS not cleared by writing ones");
    }
  }

  // A zero bit leaves the status alone, and only enabled bits drive irq_o
  env.PulseAt(env.cycle() + 1, (1u << kDescErr) | (1u << kDirtyLoss));
  env.Run(4);
  env.Write(THB_REG_IRQ_ENABLE, THB_IRQ_MEM_ERR_MASK);
  env.Write(THB_REG_IRQ_STATUS, THB_IRQ_DESC_ERR_MASK);
  Expect(env, env.Read(THB_REG_IRQ_STATUS) == THB_IRQ_DIRTY_LOSS_MASK, "write one to clear took a zero bit");
  env.Write(THB_REG_IRQ_ENABLE, THB_IRQ_DIRTY_LOSS_MASK);
  env.Run(2);
  env.Write(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);

  // An event in the setup cycle of the clearing write wins
  const int bit_events[9] = {kBadSize, kDescErr, kAxiErr, kDirtyLoss, kEccCorrected, kHeapExhausted, kFlashUnknownCpl, kReserveStall, kFormatDone};
  for (uint32_t bit = 0; bit < 9; ++bit) {
    const int event = bit_events[bit];
    env.PulseAt(env.cycle() + 1, 1u << event);
    env.Run(4);
    env.Queue({true, THB_REG_IRQ_STATUS, 1u << bit, 0xf, 0}, 2);
    env.PulseAt(env.cycle() + 2, 1u << event);
    env.Drain();
    Expect(env, env.Read(THB_REG_IRQ_STATUS) == (1u << bit), Fmt("event lost to a clear of bit %u", bit));
    env.Write(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
  }

  // Random events with random enables and clears
  env.event_rate = 0.02;
  for (int i = 0; i < 400; ++i) {
    const uint32_t pick = static_cast<uint32_t>(env.rng()());
    if (pick % 3 == 0) {
      env.Write(THB_REG_IRQ_ENABLE, pick >> 8);
    } else if (pick % 3 == 1) {
      env.Write(THB_REG_IRQ_STATUS, pick >> 8);
    } else {
      env.Read(THB_REG_IRQ_STATUS);
    }
    env.Run(pick % 7);
  }
  return env.errors();
}

// Counters: every source, ERR_RSP adding two, clearing and CYCLES
int TestCounters(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);

  // Clearing CYCLES and reading it in the next transfer gives 1
  env.Queue({true, THB_REG_CYCLES, 0, 0xf, 0});
  env.Queue({false, THB_REG_CYCLES, 0, 0xf, 0});
  env.Drain();
  Expect(env, !env.last().error && env.last().data == 1, "CYCLES read right after its clear is not 1");
  env.Run(3);

  // One source at a time, with a known number of pulses
  for (int event = 0; event < kNumEvents; ++event) {
    env.Write(THB_REG_CTRL, THB_CTRL_CNT_CLEAR_MASK);
    const int pulses = 3 + event;
    for (int i = 0; i < pulses; ++i) env.PulseAt(env.cycle() + 1 + 2 * static_cast<uint64_t>(i), 1u << event);
    env.Run(2 * static_cast<uint64_t>(pulses) + 4);
    uint32_t total = 0;
    for (uint32_t a = THB_REG_LOOKUPS; a <= THB_REG_FORMATS; a += 4) total += env.Read(a);
    Expect(env, total == static_cast<uint32_t>(pulses), Fmt("event %d counted %u times, pulsed %d", event, total, pulses));
  }

  // Both error responses in one cycle add two
  env.Write(THB_REG_ERR_RSP, 0);
  env.PulseAt(env.cycle() + 1, (1u << kFeErrRsp) | (1u << kLookupErrRsp));
  env.Run(4);
  Expect(env, env.Read(THB_REG_ERR_RSP) == 2, "ERR_RSP did not add two");

  // Activity counters against CYCLES, and the clear of one counter alone
  env.active_rate = 0.5;
  env.event_rate = 0.3;
  env.Write(THB_REG_CTRL, THB_CTRL_CNT_CLEAR_MASK);
  env.Run(500);
  for (uint32_t u = 0; u < THB_NUM_ACTIVE; ++u) env.Read(THB_REG_ACTIVE(u));
  env.Write(THB_REG_ACTIVE(3), 0xffffffffu);
  env.Write(THB_REG_LOOKUPS, 7);
  env.Run(100);
  for (uint32_t a = THB_REG_CYCLES; a <= THB_REG_FORMATS; a += 4) env.Read(a);
  for (uint32_t u = 0; u < THB_NUM_ACTIVE; ++u) env.Read(THB_REG_ACTIVE(u));

  // A pulse in the setup cycle of a clearing write is kept
  env.active_rate = 0.0;
  env.event_rate = 0.0;
  env.Run(4);
  env.Queue({true, THB_REG_BAD_SIZE, 0, 0xf, 0}, 3);
  env.PulseAt(env.cycle() + 3, 1u << kBadSize);
  env.Drain();
  env.Run(3);
  Expect(env, env.Read(THB_REG_BAD_SIZE) == 1, "pulse in the setup cycle of the clear was lost");
  return env.errors();
}

// Reset in mid-access and an access in the first cycle after it
int TestReset(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  env.event_rate = 0.05;
  env.active_rate = 0.3;
  for (int round = 0; round < 40; ++round) {
    // Some configuration and counts to lose
    env.Write(THB_REG_CTRL, 0);
    env.Write(THB_REG_LB_COUNT, static_cast<uint32_t>(env.rng()()));
    env.Write(THB_REG_IRQ_ENABLE, THB_IRQ_ALL_MASK);
    env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
    env.Run(static_cast<uint64_t>(env.rng()() % 50));

    // Reset lands in the setup or the access phase of a write
    env.Queue({true, THB_REG_IRQ_ENABLE, 0, 0xf, 0});
    env.Run(round % 2);
    env.Reset(1 + static_cast<int>(env.rng()() % 4));

    // First cycle after reset: a setup phase
    const uint64_t t0 = env.cycle();
    const uint32_t addr = round % 3 == 0 ? THB_REG_CTRL : round % 3 == 1 ? THB_REG_LB_COUNT : THB_REG_CYCLES;
    const uint32_t v = env.Read(addr);
    Expect(env, env.cycle() == t0 + 2, "first transfer after reset took more than two cycles");
    Expect(env, addr == THB_REG_CYCLES || v == 0, Fmt("0x%03x not reset", addr));
    if (round % 4 == 0) {
      env.Reset(2);
      Expect(env, env.Write(THB_REG_DIR_BASE_LO, 0x1234u), "write in the first cycle after reset refused");
    }
  }
  return env.errors();
}

// Everything at random against the model
int TestRandom(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  env.event_rate = 0.05;
  env.active_rate = 0.4;
  env.random_status = true;
  const std::vector<RegInfo> map = MapFromHeader();
  for (int i = 0; i < 20000; ++i) {
    const uint64_t pick = env.rng()();
    Transfer t;
    t.write = (pick & 1) != 0;
    if ((pick >> 1) % 10 == 0) {
      t.addr = static_cast<uint32_t>((pick >> 8) & 0xfff);
    } else {
      t.addr = map[(pick >> 8) % map.size()].addr | static_cast<uint32_t>((pick >> 20) & 3);
    }
    t.data = static_cast<uint32_t>(pick >> 32);
    if ((pick >> 24) % 8 == 0) t.data &= 0x3u;
    t.strb = (pick >> 28) % 10 == 0 ? static_cast<uint32_t>((pick >> 40) & 0xf) : 0xfu;
    t.prot = static_cast<uint32_t>((pick >> 44) & 7);
    env.Queue(t, static_cast<int>((pick >> 48) % 3));
    if ((pick >> 52) % 500 == 0) {
      env.Drain();
      env.Reset(1 + static_cast<int>((pick >> 56) % 3));
    }
  }
  env.Drain();
  Expect(env, env.transfers() > 15000, "too few transfers completed");
  return env.errors();
}


// CMD.FORMAT: the pulse, FORMAT_BUSY and the refusals
int TestCmd(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);

  // Reads 0, and a write of 0 starts nothing
  Expect(env, env.Read(THB_REG_CMD) == 0, "CMD read not 0");
  Expect(env, env.Write(THB_REG_CMD, 0), "CMD write of 0 refused");
  env.Run(4);
  Expect(env, env.format_pulses() == 0, "CMD write of 0 pulsed format");

  // Refused while enabled, nothing pulses
  env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
  Expect(env, !env.Write(THB_REG_CMD, THB_CMD_FORMAT_MASK), "CMD.FORMAT taken while enabled");
  env.Run(4);
  Expect(env, env.format_pulses() == 0, "refused CMD.FORMAT pulsed format");
  env.Write(THB_REG_CTRL, 0);

  for (int round = 0; round < 20; ++round) {
    env.format_cycles = 20 + env.rng()() % 60;

    // One pulse per accepted command; the cycle checks compare it with the model
    const uint64_t before = env.format_pulses();
    Expect(env, env.Write(THB_REG_CMD, 0xffffffffu), "CMD.FORMAT refused while offline and idle");

    // Busy from the transfer right after the write, through the pulse and the
    // unit's busy, and every command refused meanwhile
    env.Queue({false, THB_REG_STATUS, 0, 0xf, 0});
    env.Queue({true, THB_REG_CMD, THB_CMD_FORMAT_MASK, 0xf, 0});
    env.Drain();
    Expect(env, env.last().error, "CMD.FORMAT taken while the format pulse was pending");
    uint64_t refused = 0;
    for (int tries = 0; tries < 100 && env.format_busy_left() > 12; ++tries) {
      const uint32_t status = env.Read(THB_REG_STATUS);
      Expect(env, (status & THB_STATUS_FORMAT_BUSY_MASK) != 0, "FORMAT_BUSY low while the format runs");
      if (env.Do({true, THB_REG_CMD, THB_CMD_FORMAT_MASK, 0xf, static_cast<uint32_t>(env.rng()() & 7)}).error) {
        ++refused;
      }
    }
    Expect(env, refused > 0, "no command tried while the format ran");
    env.Run(env.format_busy_left() + env.rng()() % 3);
    Expect(env, env.format_pulses() == before + 1, Fmt("%llu format pulses, expected 1",
                                                       static_cast<unsigned long long>(env.format_pulses() - before)));
    Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_FORMAT_BUSY_MASK) == 0, "FORMAT_BUSY high after the format");

    // Enabling during a format is allowed and keeps the refusal
    if (round % 5 == 4) {
      env.Write(THB_REG_CMD, THB_CMD_FORMAT_MASK);
      env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
      Expect(env, !env.Write(THB_REG_CMD, THB_CMD_FORMAT_MASK), "CMD.FORMAT taken while enabled and busy");
      env.Write(THB_REG_CTRL, 0);
      env.Run(80);
    }
  }

  // Partial strobes are refused here too
  for (uint32_t strb = 0; strb < 15; ++strb) {
    Expect(env, !env.Write(THB_REG_CMD, THB_CMD_FORMAT_MASK, strb), "CMD write with partial strobes taken");
  }
  env.Run(4);
  return env.errors();
}

// STATUS.HOST_STALL and FREE_PBS follow their inputs
int TestStatus(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  const uint32_t counts[] = {0u, 1u, 0x2aaaaaaau, 0x15555555u, 0x3fffffffu};
  for (uint32_t c : counts) {
    env.free_count = c;
    Expect(env, env.Read(THB_REG_FREE_PBS) == c, Fmt("FREE_PBS not 0x%x", c));
    Expect(env, !env.Write(THB_REG_FREE_PBS, 0), "FREE_PBS write taken");
  }
  for (int stall = 0; stall < 2; ++stall) {
    env.host_stall = stall != 0;
    for (int enable = 0; enable < 2; ++enable) {
      env.Write(THB_REG_CTRL, enable ? THB_CTRL_ENABLE_MASK : 0);
      const uint32_t expected = (enable ? THB_STATUS_ONLINE_MASK : 0) | (stall ? THB_STATUS_HOST_STALL_MASK : 0);
      Expect(env, env.Read(THB_REG_STATUS) == expected, "STATUS does not follow ENABLE and HOST_STALL");
    }
  }

  // Inputs changing every cycle; the model reads them at each setup phase
  env.random_status = true;
  for (int i = 0; i < 2000; ++i) env.Read(env.rng()() & 1 ? THB_REG_STATUS : THB_REG_FREE_PBS);
  return env.errors();
}

// Timestamp against the document's rule, and its closed form with a fixed
// prescaler: floor(cycles / (TS_PRESCALE + 1))
int TestTimestamp(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  const uint32_t prescales[] = {0u, 1u, 2u, 7u, 99u, 1000u};
  for (uint32_t p : prescales) {
    env.Reset(2);
    const uint64_t t0 = env.cycle();
    env.Write(THB_REG_TS_PRESCALE, p);
    const uint64_t tp = env.cycle();
    env.Run(3000 + env.rng()() % 500);

    // The write lands at the end of cycle tp - 1, so the prescaler ran at 0 for
    // the cycles before it
    const uint64_t early = tp - t0;
    const uint64_t late = env.cycle() - tp;
    const uint64_t expected = early + late / (p + 1);
    Expect(env, env.model().timestamp == expected, Fmt("prescale %u: timestamp %u after %llu cycles, expected %llu", p,
                                                       env.model().timestamp, static_cast<unsigned long long>(late),
                                                       static_cast<unsigned long long>(expected)));
  }

  // Changes at random moments, checked against the model every cycle
  for (int i = 0; i < 200; ++i) {
    env.Write(THB_REG_TS_PRESCALE, static_cast<uint32_t>(env.rng()() % 40));
    env.Run(env.rng()() % 100);
  }
  env.Write(THB_REG_TS_PRESCALE, 0xffffffffu);
  Expect(env, env.Read(THB_REG_TS_PRESCALE) == THB_TS_PRESCALE_MASK, "TS_PRESCALE width");
  const uint32_t before = env.model().timestamp;
  env.Run(200000);
  Expect(env, env.model().timestamp - before == 3, "timestamp at the largest prescaler");
  return env.errors();
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "regs_random";
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (strncmp(argv[i], "+seed=", 6) == 0) seed = strtoull(argv[i] + 6, nullptr, 10);
  }
  const std::map<std::string, int (*)(int, char**, uint64_t)> tests = {
      {"regs_map", TestMap},       {"regs_access", TestAccess},     {"regs_lock", TestLock},
      {"regs_irq", TestIrq},       {"regs_counters", TestCounters}, {"regs_reset", TestReset},
      {"regs_random", TestRandom}, {"regs_cmd", TestCmd},       {"regs_status", TestStatus},
      {"regs_timestamp", TestTimestamp},
  };
  auto it = tests.find(test);
  int errors = 1;
  if (it == tests.end()) {
    printf("unknown test %s\n", test.c_str());
  } else {
    errors = it->second(argc, argv, seed);
  }
  printf("%s %s seed=%llu\n", errors == 0 ? "PASS" : "FAIL", test.c_str(), static_cast<unsigned long long>(seed));
  return errors == 0 ? 0 : 1;
}
