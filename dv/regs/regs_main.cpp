// Register unit tests through APB, against a cycle model of the register map
#include <algorithm>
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

constexpr int kNumEvents = 29;
constexpr int kNumActive = 12;
constexpr int kNumCounters = 29;  // CYCLES, then the event counters
constexpr int kNumCmds = 4;       // format, checkpoint, recover, flush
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
  kFormatDone,
  kGcVictimDone,
  kGcRelocated,
  kReadUncorrectable,
  kScrubLbDone,
  kScrubDropped,
  kCkptDone,
  kCkptFail,
  kRecoverDone,
  kRecoverFail,
  kDriveFull
};

enum Cmd : int { kCmdFormat = 0, kCmdCheckpoint, kCmdRecover, kCmdFlush };

constexpr uint64_t kAddrMask = (1ull << 40) - 1;
constexpr uint32_t kCountMask = (1u << 30) - 1;
constexpr uint32_t kTimerMask = 0xffffu;
constexpr uint32_t kIrqMask = 0x3ffffu;
constexpr int kIrqCfgErr = 15;
constexpr uint32_t kTimestampMask = (1u << 28) - 1;
constexpr uint32_t kScrubCountMask = 0x7ffu;
constexpr uint32_t kScrubScanMask = 0x3ffu;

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
  uint32_t scrub_period = 0;
  uint32_t scrub_age = 0;
  uint32_t scrub_count = 0;
  uint32_t scrub_scan = 16;
  uint32_t ckpt_period = 0;
  uint32_t ckpt_on = 0;
  uint32_t counters[kNumCounters] = {};
  uint32_t active[kNumActive] = {};
  uint32_t events_q = 0;
  uint32_t active_q = 0;
  bool wb_stall_q = false;  // registered like the events, its rise sets WB_STALL
  bool wb_stall_seen_q = false;
  bool counts_lost_q = false;  // the same for COUNTS_LOST
  bool counts_lost_seen_q = false;
  uint32_t cmd_pulse = 0;  // one bit per command, high the cycle after its write
  uint32_t cmd_pulse_prev = 0;  // the same a cycle later, still counted as running
  bool cfg_err = false;
  bool cfg_refused_q = false;

  // Timestamp: advances when the prescaler reaches TS_PRESCALE
  uint32_t prescale_count = 0;
  uint32_t timestamp = 0;

  // Tokens: 0 scrub, 1 checkpoint. The count restarts the cycle after the
  // period changes and pulses when the period's last step shows.
  uint32_t token_period[2] = {};
  uint32_t token_left[2] = {};
  bool token[2] = {};

  // Status inputs of the current cycle
  bool busy_in[kNumCmds] = {};
  bool gc_busy_in = false;
  bool scrub_busy_in = false;
  bool write_busy_in = false;
  bool drive_full_in = false;
  bool wb_stall_in = false;
  bool counts_lost_in = false;
  bool host_stall_in = false;
  uint32_t free_count_in = 0;
  uint32_t ckpt_gen_in = 0;

  static Kind Decode(uint32_t addr) {
    const uint32_t a = addr & 0xffcu;
    if (a == 0x000 || a == 0x004 || a == 0x00c || a == 0x088 || a == 0x0a4) return Kind::kRo;
    if (a == 0x008 || a == 0x014) return Kind::kRw;
    if (a == 0x010) return Kind::kW1c;
    if (a == 0x018) return Kind::kWo;
    if (a >= 0x040 && a <= 0x084) return Kind::kRwLocked;
    if (a >= 0x08c && a <= 0x0a0) return Kind::kRwLocked;
    if (a >= 0x100 && a <= 0x170) return Kind::kCounter;
    if (a >= 0x180 && a <= 0x1ac) return Kind::kCounter;
    return Kind::kUnmapped;
  }

  bool irq() const { return (irq_status & irq_enable & kIrqMask) != 0; }
  bool running(int cmd) const { return busy_in[cmd] || (((cmd_pulse | cmd_pulse_prev) >> cmd) & 1u) != 0; }
  bool any_running() const {
    for (int c = 0; c < kNumCmds; ++c) {
      if (running(c)) return true;
    }
    return false;
  }
  uint32_t Status() const {
    const bool online = enable && !running(kCmdFormat) && !running(kCmdRecover);
    return (online ? 1u : 0u) | (running(kCmdFormat) ? 2u : 0u) | (host_stall_in ? 4u : 0u) |
           (running(kCmdCheckpoint) ? 8u : 0u) | (running(kCmdRecover) ? 0x10u : 0u) |
           (running(kCmdFlush) ? 0x20u : 0u) | (gc_busy_in ? 0x40u : 0u) | (scrub_busy_in ? 0x80u : 0u) |
           (drive_full_in ? 0x100u : 0u) | (cfg_err ? 0x200u : 0u) | (wb_stall_in ? 0x400u : 0u) |
           (write_busy_in ? 0x800u : 0u) | (counts_lost_in ? 0x1000u : 0u);
  }

  // Image PBs of the checkpoint
  uint64_t ImagePbs() const {
    auto ceil_shift = [](uint64_t v, int s) { return (v + (1ull << s) - 1) >> s; };
    const uint64_t heap = base[2];
    const uint64_t meta_lines = std::min<uint64_t>(heap >> 13, 1ull << 23);
    const uint64_t units = ceil_shift(lb_count, 10) + ceil_shift(heap, 12) + ceil_shift(meta_lines, 6) +
                           ceil_shift(pb_count, 7);
    return ceil_shift(units, 10);
  }

  // With checkpoints on, an image of at most 1,024 PBs, two of them and the
  // spare beyond the reserve and four PBs above it, and a PBN for every anchor
  bool Fits() const {
    if (ckpt_on == 0) return true;
    const uint64_t pbs = ImagePbs();
    return pbs <= 1024 && uint64_t{pb_count} >= uint64_t{reserve} + 5 + 2 * pbs &&
           uint64_t{pb_count} <= (1ull << 30) - 4;
  }

  // Writes that use the configuration: ENABLE from 0 to 1, FORMAT, RECOVER
  bool IsLock(uint32_t addr, uint32_t data) const {
    const uint32_t a = addr & 0xffcu;
    return (a == 0x008 && (data & 1u) != 0 && !enable) ||
           (a == 0x018 && (data & ((1u << kCmdFormat) | (1u << kCmdRecover))) != 0);
  }
  bool FitRefused(uint32_t addr, uint32_t data) const { return IsLock(addr, data) && !Fits(); }

  uint32_t Value(uint32_t addr) const {
    const uint32_t a = addr & 0xffcu;
    switch (a) {
      case 0x000: return 0x54484231u;
      case 0x004: return 0x00010000u;
      case 0x008: return enable ? 1u : 0u;
      case 0x00c: return Status();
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
      case 0x08c: return scrub_period;
      case 0x090: return scrub_age;
      case 0x094: return scrub_count;
      case 0x098: return scrub_scan;
      case 0x09c: return ckpt_period;
      case 0x0a0: return ckpt_on;
      case 0x0a4: return ckpt_gen_in;
      default: break;
    }
    if (a >= 0x040 && a <= 0x064) {
      const uint64_t v = base[(a - 0x040) / 8];
      return (a & 4u) ? static_cast<uint32_t>(v >> 32) : static_cast<uint32_t>(v);
    }
    if (a >= 0x100 && a <= 0x170) return counters[(a - 0x100) / 4];
    if (a >= 0x180 && a <= 0x1ac) return active[(a - 0x180) / 4];
    return 0;
  }

  // CMD rules: one command per write, FORMAT and RECOVER only while disabled
  // and with GC, scrub and the write path at rest, nothing while a command
  // runs; a write of 0 is a no-op
  static bool Rebuilds(uint32_t data) { return (data & ((1u << kCmdFormat) | (1u << kCmdRecover))) != 0; }
  bool EnginesBusy() const { return gc_busy_in || scrub_busy_in || write_busy_in; }

  bool CmdRefused(uint32_t data) const {
    const uint32_t bits = data & 0xfu;
    if (bits == 0) return false;
    if ((bits & (bits - 1)) != 0) return true;
    if (Rebuilds(bits) && (enable || EnginesBusy())) return true;
    return any_running();
  }

  // Refusal is decided from the state of the setup cycle
  bool Refused(bool write, uint32_t addr, uint32_t strb, uint32_t data) const {
    const Kind k = Decode(addr);
    if (k == Kind::kUnmapped) return true;
    if (!write) return false;
    if (strb != 0xfu) return true;
    if (k == Kind::kRo) return true;
    if (FitRefused(addr, data)) return true;
    if (k == Kind::kRwLocked && enable) return true;
    if (k == Kind::kWo && CmdRefused(data)) return true;
    return false;
  }

  // A CMD write is also refused when a command runs in its wait state, or
  // for FORMAT and RECOVER when an engine is busy then
  bool RefusedLate(uint32_t addr, uint32_t data) const {
    return Decode(addr) == Kind::kWo && (data & 0xfu) != 0 &&
           (any_running() || (Rebuilds(data & 0xfu) && EnginesBusy()));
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
  void Edge(uint32_t events_in, uint32_t active_in, bool write, uint32_t addr, uint32_t data, bool fit_refused,
            bool cfg_refused_in) {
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
    for (int i = 19; i < kNumCounters; ++i) inc[i] = bit(kGcVictimDone + (i - 19));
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
    if (bit(kCkptDone)) set |= 1u << 9;
    if (bit(kCkptFail)) set |= 1u << 10;
    if (bit(kRecoverDone)) set |= 1u << 11;
    if (bit(kRecoverFail)) set |= 1u << 12;
    if (bit(kReadUncorrectable)) set |= 1u << 13;
    if (bit(kDriveFull)) set |= 1u << 14;
    if (fit_refused || cfg_refused_q) set |= 1u << kIrqCfgErr;
    const bool lock_accepted = write && IsLock(addr, data);

    const bool step = prescale_count >= ts_prescale;
    if (step) {
      prescale_count = 0;
      timestamp = (timestamp + 1) & kTimestampMask;
    } else {
      ++prescale_count;
    }

    const uint32_t periods[2] = {scrub_period, ckpt_period};
    for (int t = 0; t < 2; ++t) {
      token[t] = false;
      if (periods[t] != token_period[t]) {
        token_left[t] = periods[t];
      } else if (step && token_left[t] == 1) {
        token_left[t] = token_period[t];
        token[t] = true;
      } else if (step && token_left[t] != 0) {
        --token_left[t];
      }
      token_period[t] = periods[t];
    }

    bool clear_counter[kNumCounters] = {};
    bool clear_active[kNumActive] = {};
    uint32_t w1c = 0;
    cmd_pulse_prev = cmd_pulse;
    cmd_pulse = 0;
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
        cmd_pulse = data & 0xfu;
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
      } else if (a == 0x08c) {
        scrub_period = data & kTimestampMask;
      } else if (a == 0x090) {
        scrub_age = data & kTimestampMask;
      } else if (a == 0x094) {
        scrub_count = data & kScrubCountMask;
      } else if (a == 0x098) {
        scrub_scan = data & kScrubScanMask;
      } else if (a == 0x09c) {
        ckpt_period = data & kTimestampMask;
      } else if (a == 0x0a0) {
        ckpt_on = data & 1u;
      } else if (a >= 0x100 && a <= 0x170) {
        clear_counter[(a - 0x100) / 4] = true;
      } else if (a >= 0x180 && a <= 0x1ac) {
        clear_active[(a - 0x180) / 4] = true;
      }
    }

    for (int i = 0; i < kNumCounters; ++i) counters[i] = (clear_counter[i] ? 0u : counters[i]) + inc[i];
    for (int i = 0; i < kNumActive; ++i) {
      active[i] = (clear_active[i] ? 0u : active[i]) + ((active_q >> i) & 1u);
    }
    if (wb_stall_q && !wb_stall_seen_q) set |= 1u << 16;
    if (counts_lost_q && !counts_lost_seen_q) set |= 1u << 17;
    irq_status = (irq_status & ~w1c) | set;
    if (fit_refused || cfg_refused_q) {
      cfg_err = true;
    } else if (lock_accepted) {
      cfg_err = false;
    }
    cfg_refused_q = cfg_refused_in;
    events_q = events_in;
    active_q = active_in;
    wb_stall_seen_q = wb_stall_q;
    wb_stall_q = wb_stall_in;
    counts_lost_seen_q = counts_lost_q;
    counts_lost_q = counts_lost_in;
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
  bool late = false;  // refused in the wait state only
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
  void RefuseAt(uint64_t cycle) { refused_at_[cycle] = true; }

  // Status inputs. The units that run the commands are stood in for: busy
  // rises the cycle after the command pulse and stays high for cmd_cycles[c]
  // cycles. A checkpoint can also start on its own (auto_ckpt_rate per idle
  // cycle), as one asked for by the timers or GC does.
  bool host_stall = false;
  uint32_t free_count = 0;
  uint32_t ckpt_gen = 0;
  bool gc_busy = false;
  bool scrub_busy = false;
  bool write_busy = false;
  bool drive_full = false;
  bool wb_stall = false;
  bool counts_lost = false;
  bool random_status = false;
  double auto_ckpt_rate = 0.0;
  uint64_t cmd_cycles[kNumCmds] = {20, 20, 20, 20};
  bool busy(int c) const { return cycle_ >= busy_from_[c] && cycle_ < busy_until_[c]; }
  uint64_t busy_left(int c) const { return busy(c) ? busy_until_[c] - cycle_ : 0; }
  uint64_t pulses(int c) const { return pulses_[c]; }
  uint64_t total_pulses() const { return pulses_[0] + pulses_[1] + pulses_[2] + pulses_[3]; }
  uint64_t auto_ckpts() const { return auto_ckpts_; }
  void StartBusy(int c, uint64_t cycles) {
    busy_from_[c] = cycle_;
    busy_until_[c] = cycle_ + cycles;
  }
  uint64_t format_busy_left() const { return busy_left(kCmdFormat); }
  uint64_t format_pulses() const { return pulses_[kCmdFormat]; }

  // Timer outputs of every cycle, when recording
  struct Sample {
    uint32_t timestamp;
    bool scrub_token;
    bool ckpt_token;
  };
  bool record = false;
  std::vector<Sample> trace;  // indexed by cycle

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
    for (int c = 0; c < kNumCmds; ++c) {
      busy_from_[c] = 0;
      busy_until_[c] = 0;
    }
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
      const bool pulse[kNumCmds] = {top_->cmd_format_o != 0, top_->cmd_checkpoint_o != 0, top_->cmd_recover_o != 0,
                                    top_->cmd_flush_o != 0};
      for (int c = 0; c < kNumCmds; ++c) {
        if (pulse[c]) {
          ++pulses_[c];
          // A unit may raise busy one or two cycles after the pulse
          const uint64_t delay = 1 + (rng_() & 1);
          busy_from_[c] = cycle_ + delay;
          busy_until_[c] = cycle_ + delay + cmd_cycles[c];
        }
      }
    }
    if (record) {
      if (trace.size() <= cycle_) trace.resize(cycle_ + 1);
      trace[cycle_] = {top_->timestamp_o, top_->scrub_token_o != 0, top_->ckpt_token_o != 0};
    }

    // Model of this edge, from this cycle's inputs
    bool write = false;
    bool fit_refused = false;
    // A CMD write lands at the end of its wait state, every other write at the
    // end of the access phase
    if (!in_reset_ && phase_ == (IsCmdWrite() ? Phase::kWait : Phase::kAccess)) {
      write = current_.write && !captured_.error;
    }
    if (!in_reset_ && phase_ == Phase::kAccess) {
      fit_refused = current_.write && model_.FitRefused(current_.addr, current_.data);
    }
    const uint32_t events_in = top_->events_i;
    const bool cfg_refused_in = top_->cfg_refused_i != 0;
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
      model_.Edge(events_in, active_in, write, current_.addr, current_.data, fit_refused, cfg_refused_in);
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
  // A CMD write has a wait state between its setup and its last access cycle
  enum class Phase { kIdle, kSetup, kWait, kAccess };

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
    d.penable_i = phase_ != Phase::kSetup;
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
    top_->cfg_refused_i = (u(rng_) < event_rate) || refused_at_.erase(cycle_) != 0;

    if (random_status) {
      host_stall = (rng_() & 7) == 0;
      free_count = static_cast<uint32_t>(rng_()) & kCountMask;
      ckpt_gen = static_cast<uint32_t>(rng_());
      gc_busy = (rng_() & 3) == 0;
      scrub_busy = (rng_() & 3) == 0;
      write_busy = (rng_() & 3) == 0;
      drive_full = (rng_() & 7) == 0;
      if ((rng_() & 63) == 0) wb_stall = !wb_stall;
      if ((rng_() & 63) == 0) counts_lost = !counts_lost;
    }
    bool idle = model_.cmd_pulse == 0;
    for (int c = 0; c < kNumCmds; ++c) idle = idle && !busy(c);
    if (auto_ckpt_rate > 0.0 && idle && u(rng_) < auto_ckpt_rate) {
      StartBusy(kCmdCheckpoint, 2 + rng_() % 30);
      ++auto_ckpts_;
    }
    top_->format_busy_i = busy(kCmdFormat);
    top_->ckpt_busy_i = busy(kCmdCheckpoint);
    top_->recover_busy_i = busy(kCmdRecover);
    top_->flush_busy_i = busy(kCmdFlush);
    top_->gc_busy_i = gc_busy;
    top_->scrub_busy_i = scrub_busy;
    top_->write_busy_i = write_busy;
    top_->drive_full_i = drive_full;
    top_->wb_stall_i = wb_stall;
    top_->counts_lost_i = counts_lost;
    top_->host_stall_i = host_stall;
    top_->free_count_i = free_count & kCountMask;
    top_->ckpt_gen_i = ckpt_gen;
    for (int c = 0; c < kNumCmds; ++c) model_.busy_in[c] = busy(c);
    model_.gc_busy_in = gc_busy;
    model_.scrub_busy_in = scrub_busy;
    model_.write_busy_in = write_busy;
    model_.drive_full_in = drive_full;
    model_.wb_stall_in = wb_stall;
    model_.counts_lost_in = counts_lost;
    model_.host_stall_in = host_stall;
    model_.free_count_in = free_count & kCountMask;
    model_.ckpt_gen_in = ckpt_gen;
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
    d.events_i = rng_() & 0x1fffffff;
    d.unit_active_i = rng_() & 0xfff;
    d.cfg_refused_i = rng_() & 1;
    d.format_busy_i = rng_() & 1;
    d.ckpt_busy_i = rng_() & 1;
    d.recover_busy_i = rng_() & 1;
    d.flush_busy_i = rng_() & 1;
    d.gc_busy_i = rng_() & 1;
    d.scrub_busy_i = rng_() & 1;
    d.write_busy_i = rng_() & 1;
    d.drive_full_i = rng_() & 1;
    d.wb_stall_i = rng_() & 1;
    d.counts_lost_i = rng_() & 1;
    d.host_stall_i = rng_() & 1;
    d.free_count_i = rng_() & kCountMask;
    d.ckpt_gen_i = static_cast<uint32_t>(rng_());
  }

  // Setup captures the result from the state of this cycle; the access phase
  // ends at this edge
  void AdvanceApb() {
    if (phase_ == Phase::kSetup) {
      phase_ = IsCmdWrite() ? Phase::kWait : Phase::kAccess;
    } else if (phase_ == Phase::kWait) {
      phase_ = Phase::kAccess;
    } else if (phase_ == Phase::kAccess) {
      results_.push_back(captured_);
      phase_ = Phase::kIdle;
    }
  }

  bool IsCmdWrite() const { return current_.write && Model::Decode(current_.addr) == Kind::kWo; }

  void CheckOutputs() {
    const Vthb_regs_tb& d = *top_;
    // pready_o is high in the cycle after every setup phase, except in the wait
    // state of a CMD write, and never in a setup phase
    if (phase_ == Phase::kAccess && !d.pready_o) {
      Fail(Fmt("pready_o low in an access phase, cycle %llu after reset",
               static_cast<unsigned long long>(cycle_ - reset_end_ + 1)));
    }
    if ((phase_ == Phase::kWait || phase_ == Phase::kSetup) && d.pready_o) {
      Fail(Fmt("pready_o high in the %s of a transfer, cycle %llu after reset",
               phase_ == Phase::kWait ? "wait state" : "setup phase",
               static_cast<unsigned long long>(cycle_ - reset_end_ + 1)));
    }

    if (phase_ == Phase::kSetup) {
      captured_.error = model_.Refused(current_.write, current_.addr, current_.strb, current_.data);
      captured_.data = captured_.error || current_.write ? 0u : model_.Value(current_.addr);
      captured_.late = false;
    }
    if (phase_ == Phase::kWait) {
      if (!captured_.error && model_.RefusedLate(current_.addr, current_.data)) {
        captured_.error = true;
        captured_.late = true;
      }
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
        {"scrub_period", d.cfg_scrub_period_o, model_.scrub_period},
        {"scrub_age", d.cfg_scrub_age_o, model_.scrub_age},
        {"scrub_count", d.cfg_scrub_count_o, model_.scrub_count},
        {"scrub_scan", d.cfg_scrub_scan_o, model_.scrub_scan},
        {"ckpt_period", d.cfg_ckpt_period_o, model_.ckpt_period},
        {"ckpt_on", d.cfg_ckpt_on_o, model_.ckpt_on},
        {"ckpt_pbs", d.cfg_ckpt_pbs_o, model_.ckpt_on ? static_cast<uint32_t>(model_.ImagePbs() & 0x3fffffff) : 0u},
        {"cmd.format", d.cmd_format_o, (model_.cmd_pulse >> kCmdFormat) & 1u},
        {"cmd.checkpoint", d.cmd_checkpoint_o, (model_.cmd_pulse >> kCmdCheckpoint) & 1u},
        {"cmd.recover", d.cmd_recover_o, (model_.cmd_pulse >> kCmdRecover) & 1u},
        {"cmd.flush", d.cmd_flush_o, (model_.cmd_pulse >> kCmdFlush) & 1u},
        {"timestamp", d.timestamp_o, model_.timestamp},
        {"scrub_token", d.scrub_token_o, model_.token[0] ? 1u : 0u},
        {"ckpt_token", d.ckpt_token_o, model_.token[1] ? 1u : 0u},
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
    if (d.cmd_format_o || d.cmd_checkpoint_o || d.cmd_recover_o || d.cmd_flush_o) {
      Fail(Fmt("cmd_o high in reset (%s)", where));
    }
    if (d.timestamp_o != 0) Fail(Fmt("timestamp_o not 0 in reset (%s)", where));
    if (d.scrub_token_o || d.ckpt_token_o) Fail(Fmt("token high in reset (%s)", where));
    if (d.cfg_batch_timeout_o != THB_BATCH_TIMEOUT_RESET) Fail(Fmt("batch_timeout not at its reset value (%s)", where));
    if (d.cfg_scrub_scan_o != THB_SCRUB_SCAN_RESET) Fail(Fmt("scrub_scan not at its reset value (%s)", where));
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
  std::map<uint64_t, bool> refused_at_;
  uint64_t busy_from_[kNumCmds] = {};
  uint64_t busy_until_[kNumCmds] = {};
  uint64_t pulses_[kNumCmds] = {};
  uint64_t auto_ckpts_ = 0;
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

  // Each register behaves as the header's access type says. One pulse of
  // every event and a few active cycles make every counter and IRQ bit nonzero.
  env.ckpt_gen = 0x600dcafeu;
  env.free_count = 0x1234u;
  env.wb_stall = true;
  env.counts_lost = true;
  env.PulseAt(env.cycle() + 1, (1u << kNumEvents) - 1);
  env.RefuseAt(env.cycle() + 1);
  env.active_rate = 1.0;
  env.Run(4);
  env.active_rate = 0.0;
  env.Run(2);
  for (const RegInfo& r : map) {
    const uint32_t pattern = static_cast<uint32_t>(env.rng()()) | 1u;
    switch (r.kind) {
      case Kind::kRo: {
        const uint32_t before = env.Read(r.addr);
        Expect(env, !env.Write(r.addr, ~before), Fmt("RO %s: write taken", r.name));
        Expect(env, env.Read(r.addr) == before, Fmt("RO %s: changed by a refused write", r.name));
        break;
      }
      case Kind::kRw: {
        // CTRL gets only its defined bit, as CNT_CLEAR would restart the counters checked below
        const uint32_t ones = r.addr == THB_REG_CTRL ? r.mask : 0xffffffffu;
        Expect(env, env.Write(r.addr, ones), Fmt("RW %s: write refused", r.name));
        Expect(env, env.Read(r.addr) == r.mask, Fmt("RW %s: ones read back wrong", r.name));
        Expect(env, env.Write(r.addr, 0), Fmt("RW %s: write refused", r.name));
        Expect(env, env.Read(r.addr) == 0, Fmt("RW %s: zero read back wrong", r.name));
        break;
      }
      case Kind::kRwLocked: {
        env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
        Expect(env, !env.Write(r.addr, pattern), Fmt("RW-L %s: write taken while enabled", r.name));
        Expect(env, env.Read(r.addr) == r.reset, Fmt("RW-L %s: changed while locked", r.name));
        env.Write(THB_REG_CTRL, 0);
        Expect(env, env.Write(r.addr, pattern), Fmt("RW-L %s: write refused while disabled", r.name));
        Expect(env, env.Read(r.addr) == (pattern & r.mask), Fmt("RW-L %s: read back wrong", r.name));
        env.Write(r.addr, r.reset);
        break;
      }
      case Kind::kW1c: {
        const uint32_t before = env.Read(r.addr);
        Expect(env, before == r.mask, Fmt("W1C %s: 0x%x after every event, expected 0x%x", r.name, before, r.mask));
        Expect(env, env.Write(r.addr, 0), Fmt("W1C %s: write refused", r.name));
        Expect(env, env.Read(r.addr) == before, Fmt("W1C %s: a zero cleared a bit", r.name));
        Expect(env, env.Write(r.addr, pattern), Fmt("W1C %s: write refused", r.name));
        Expect(env, env.Read(r.addr) == (before & ~pattern), Fmt("W1C %s: ones did not clear", r.name));
        env.Write(r.addr, 0xffffffffu);
        Expect(env, env.Read(r.addr) == 0, Fmt("W1C %s: not cleared", r.name));
        break;
      }
      case Kind::kCounter: {
        Expect(env, env.Read(r.addr) != 0, Fmt("RO-WC %s: still 0", r.name));
        env.Queue({true, r.addr, pattern, 0xf, 0});
        env.Queue({false, r.addr, 0, 0xf, 0});
        env.Drain();
        const uint32_t expected = r.addr == THB_REG_CYCLES ? 1u : 0u;
        Expect(env, !env.last().error && env.last().data == expected, Fmt("RO-WC %s: not restarted", r.name));
        break;
      }
      case Kind::kWo: {
        bool error = true;
        Expect(env, env.Read(r.addr, &error) == 0 && !error, Fmt("WO %s: read not 0", r.name));
        Expect(env, env.Write(r.addr, 0), Fmt("WO %s: write of 0 refused", r.name));
        env.Run(3);
        Expect(env, env.total_pulses() == 0, Fmt("WO %s: write of 0 started a command", r.name));
        break;
      }
      case Kind::kUnmapped: env.Fail(Fmt("%s: unknown access type", r.name)); break;
    }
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
      {kFormatDone, THB_IRQ_FORMAT_DONE_MASK}, {kGcVictimDone, 0},
      {kGcRelocated, 0},                       {kReadUncorrectable, THB_IRQ_READ_UNCORR_MASK},
      {kScrubLbDone, 0},                       {kScrubDropped, 0},
      {kCkptDone, THB_IRQ_CKPT_DONE_MASK},     {kCkptFail, THB_IRQ_CKPT_FAIL_MASK},
      {kRecoverDone, THB_IRQ_RECOVER_DONE_MASK}, {kRecoverFail, THB_IRQ_RECOVER_FAIL_MASK},
      {kDriveFull, THB_IRQ_DRIVE_FULL_MASK},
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
  const int bit_events[15] = {kBadSize,       kDescErr,         kAxiErr,       kDirtyLoss,   kEccCorrected,
                              kHeapExhausted, kFlashUnknownCpl, kReserveStall, kFormatDone,  kCkptDone,
                              kCkptFail,      kRecoverDone,     kRecoverFail,  kReadUncorrectable, kDriveFull};
  for (uint32_t bit = 0; bit < 15; ++bit) {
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
    for (uint32_t a = THB_REG_LOOKUPS; a <= THB_REG_DRIVE_FULLS; a += 4) total += env.Read(a);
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
  for (uint32_t a = THB_REG_CYCLES; a <= THB_REG_DRIVE_FULLS; a += 4) env.Read(a);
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
  env.auto_ckpt_rate = 0.01;
  for (uint64_t& c : env.cmd_cycles) c = 4 + env.rng()() % 30;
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
    if ((t.addr & 0xffcu) == THB_REG_CMD && (pick >> 58) % 4 != 0) t.data = 1u << ((pick >> 60) % 4);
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
  Expect(env, env.total_pulses() > 20, Fmt("only %llu commands pulsed", static_cast<unsigned long long>(env.total_pulses())));
  return env.errors();
}


// CMD: one pulse per accepted command, the busy bits and every refusal
int TestCmd(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  const uint32_t masks[kNumCmds] = {THB_CMD_FORMAT_MASK, THB_CMD_CHECKPOINT_MASK, THB_CMD_RECOVER_MASK,
                                    THB_CMD_FLUSH_MASK};
  const uint32_t busy_bits[kNumCmds] = {THB_STATUS_FORMAT_BUSY_MASK, THB_STATUS_CKPT_BUSY_MASK,
                                        THB_STATUS_RECOVER_BUSY_MASK, THB_STATUS_FLUSH_BUSY_MASK};

  // Reads 0, and a write of 0 starts nothing, enabled or not
  Expect(env, env.Read(THB_REG_CMD) == 0, "CMD read not 0");
  Expect(env, env.Write(THB_REG_CMD, 0), "CMD write of 0 refused");
  env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
  Expect(env, env.Write(THB_REG_CMD, 0), "CMD write of 0 refused while enabled");
  Expect(env, env.Write(THB_REG_CMD, ~THB_CMD_ALL_MASK), "CMD write with only undefined bits refused");
  env.Write(THB_REG_CTRL, 0);

  // More than one command in a write
  for (uint32_t bits = 0; bits <= THB_CMD_ALL_MASK; ++bits) {
    if ((bits & (bits - 1)) != 0) Expect(env, !env.Write(THB_REG_CMD, bits), Fmt("CMD 0x%x taken", bits));
  }
  Expect(env, !env.Write(THB_REG_CMD, 0xffffffffu), "CMD of all ones taken");
  env.Run(4);
  Expect(env, env.total_pulses() == 0, "a refused or empty CMD write pulsed a command");

  for (int round = 0; round < 6; ++round) {
    const bool enabled = (round & 1) != 0;
    env.Write(THB_REG_CTRL, enabled ? THB_CTRL_ENABLE_MASK : 0);
    for (int c = 0; c < kNumCmds; ++c) {
      const bool allowed = !enabled || c == kCmdCheckpoint || c == kCmdFlush;
      const uint64_t before = env.pulses(c);
      env.cmd_cycles[c] = 20 + env.rng()() % 60;
      Expect(env, env.Write(THB_REG_CMD, masks[c]) == allowed,
             Fmt("command %d %s with ENABLE %d", c, allowed ? "refused" : "taken", enabled));
      if (!allowed) {
        env.Run(4);
        Expect(env, env.pulses(c) == before, Fmt("refused command %d pulsed", c));
        continue;
      }

      // Busy from the transfer right after the write, while the pulse is
      // pending and then through the unit's busy; every command refused
      const uint32_t status = env.Read(THB_REG_STATUS);
      const bool offline = c == kCmdFormat || c == kCmdRecover;
      Expect(env, (status & busy_bits[c]) != 0, Fmt("busy bit of command %d low after its write", c));
      Expect(env, ((status & THB_STATUS_ONLINE_MASK) != 0) == (enabled && !offline), "ONLINE wrong while busy");
      uint64_t refused = 0;
      for (int tries = 0; tries < 100 && env.busy_left(c) > 12; ++tries) {
        Expect(env, (env.Read(THB_REG_STATUS) & busy_bits[c]) != 0, Fmt("busy bit of command %d low", c));
        const uint32_t other = masks[env.rng()() % kNumCmds];
        if (env.Do({true, THB_REG_CMD, other, 0xf, static_cast<uint32_t>(env.rng()() & 7)}).error) ++refused;
      }
      Expect(env, refused > 0, "no command tried while one ran");
      env.Run(env.busy_left(c) + env.rng()() % 3);
      Expect(env, env.pulses(c) == before + 1,
             Fmt("%llu pulses of command %d, expected 1", static_cast<unsigned long long>(env.pulses(c) - before), c));
      Expect(env, (env.Read(THB_REG_STATUS) & busy_bits[c]) == 0, Fmt("busy bit of command %d high after it", c));
    }
  }

  // Setting ENABLE during a recovery is allowed, but ONLINE waits for its end
  env.Write(THB_REG_CTRL, 0);
  env.cmd_cycles[kCmdRecover] = 40;
  Expect(env, env.Write(THB_REG_CMD, THB_CMD_RECOVER_MASK), "RECOVER refused while offline and idle");
  env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
  Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_ONLINE_MASK) == 0, "ONLINE high during recovery");
  Expect(env, !env.Write(THB_REG_CMD, THB_CMD_CHECKPOINT_MASK), "CHECKPOINT taken during recovery");
  env.Run(env.busy_left(kCmdRecover) + 2);
  Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_ONLINE_MASK) != 0, "ONLINE low after recovery");

  // GC, scrub and the write path shown as busy block FORMAT and RECOVER
  // only, each on its own
  env.gc_busy = true;
  env.scrub_busy = true;
  env.write_busy = true;
  Expect(env, (env.Read(THB_REG_STATUS) & 0x8c0u) == 0x8c0u, "GC_BUSY, SCRUB_BUSY or WRITE_BUSY low");
  Expect(env, env.Write(THB_REG_CMD, THB_CMD_FLUSH_MASK), "FLUSH refused while GC and scrub run");
  env.Run(2);
  env.Run(env.busy_left(kCmdFlush) + 2);
  env.Write(THB_REG_CTRL, 0);
  for (int engine = 0; engine < 3; ++engine) {
    env.gc_busy = engine == 0;
    env.scrub_busy = engine == 1;
    env.write_busy = engine == 2;
    const uint64_t format_before = env.format_pulses();
    const uint64_t recover_before = env.pulses(kCmdRecover);
    Expect(env, !env.Write(THB_REG_CMD, THB_CMD_FORMAT_MASK), Fmt("FORMAT taken with engine %d busy", engine));
    Expect(env, !env.Write(THB_REG_CMD, THB_CMD_RECOVER_MASK), Fmt("RECOVER taken with engine %d busy", engine));
    env.Run(4);
    Expect(env, env.format_pulses() == format_before && env.pulses(kCmdRecover) == recover_before,
           "a refused FORMAT or RECOVER pulsed");
    Expect(env, (env.Read(THB_REG_STATUS) & (THB_STATUS_FORMAT_BUSY_MASK | THB_STATUS_RECOVER_BUSY_MASK)) == 0,
           "FORMAT_BUSY or RECOVER_BUSY after a refused command");
  }
  env.gc_busy = false;
  env.scrub_busy = false;
  env.write_busy = false;
  env.cmd_cycles[kCmdRecover] = 20;
  Expect(env, env.Write(THB_REG_CMD, THB_CMD_RECOVER_MASK), "RECOVER refused with every engine at rest");
  env.Run(env.busy_left(kCmdRecover) + 2);
  env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
  env.drive_full = true;
  Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_DRIVE_FULL_MASK) != 0, "DRIVE_FULL low");
  env.drive_full = false;
  Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_DRIVE_FULL_MASK) == 0, "DRIVE_FULL high");

  // The cache's write-back stall shows in STATUS, and only its rise sets the
  // interrupt bit
  env.Write(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
  env.wb_stall = true;
  env.Run(4);
  Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_WB_STALL_MASK) != 0, "WB_STALL low in STATUS");
  Expect(env, (env.Read(THB_REG_IRQ_STATUS) & THB_IRQ_WB_STALL_MASK) != 0, "WB_STALL interrupt not set");
  env.Write(THB_REG_IRQ_STATUS, THB_IRQ_WB_STALL_MASK);
  env.Run(4);
  Expect(env, (env.Read(THB_REG_IRQ_STATUS) & THB_IRQ_WB_STALL_MASK) == 0, "WB_STALL set again with no new stall");
  env.wb_stall = false;
  env.Run(2);
  Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_WB_STALL_MASK) == 0, "WB_STALL high in STATUS after the stall");

  // The block table's lost counts the same way
  env.counts_lost = false;
  env.Run(4);
  env.Write(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
  env.counts_lost = true;
  env.Run(4);
  Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_COUNTS_LOST_MASK) != 0, "COUNTS_LOST low in STATUS");
  Expect(env, (env.Read(THB_REG_IRQ_STATUS) & THB_IRQ_COUNTS_LOST_MASK) != 0, "COUNTS_LOST interrupt not set");
  env.Write(THB_REG_IRQ_STATUS, THB_IRQ_COUNTS_LOST_MASK);
  env.Run(4);
  Expect(env, (env.Read(THB_REG_IRQ_STATUS) & THB_IRQ_COUNTS_LOST_MASK) == 0,
         "COUNTS_LOST set again while the counts stay lost");
  env.counts_lost = false;
  env.Run(2);
  Expect(env, (env.Read(THB_REG_STATUS) & THB_STATUS_COUNTS_LOST_MASK) == 0, "COUNTS_LOST high in STATUS after a new table");

  // A checkpoint that starts on its own in the access phase of a CMD write
  for (int c = 0; c < kNumCmds; ++c) {
    env.Write(THB_REG_CTRL, 0);
    const uint64_t before = env.total_pulses();
    env.Queue({true, THB_REG_CMD, masks[c], 0xf, 0});
    env.Run(1);
    env.StartBusy(kCmdCheckpoint, 10);
    env.Drain();
    Expect(env, env.last().error && env.last().late,
           Fmt("command %d: error %d late %d while a checkpoint started", c, env.last().error, env.last().late));
    env.Run(env.busy_left(kCmdCheckpoint) + 2);
    Expect(env, env.total_pulses() == before, "late-refused command pulsed");
  }

  // Partial strobes are refused here too
  for (uint32_t strb = 0; strb < 15; ++strb) {
    Expect(env, !env.Write(THB_REG_CMD, THB_CMD_CHECKPOINT_MASK, strb), "CMD write with partial strobes taken");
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

// Tokens in cycles restart + 1 up to end against their closed form: a token
// exactly when the timestamp steps to a whole number of periods past its value
// in the cycle after the restart
int CheckTokens(Env& env, int token, uint64_t restart, uint64_t end, uint32_t period) {
  const std::vector<Env::Sample>& trace = env.trace;
  const uint32_t base = trace[restart + 1].timestamp;
  int tokens = 0;
  for (uint64_t c = restart + 1; c < end; ++c) {
    const bool got = token == 0 ? trace[c].scrub_token : trace[c].ckpt_token;
    const bool stepped = c > restart + 1 && trace[c].timestamp != trace[c - 1].timestamp;
    const uint32_t steps = (trace[c].timestamp - base) & kTimestampMask;
    const bool expected = period != 0 && stepped && steps % period == 0;
    if (got != expected) {
      env.Fail(Fmt("%s token %d in cycle %llu, period %u, %u steps since the restart", token == 0 ? "scrub" : "ckpt",
                   got, static_cast<unsigned long long>(c), period, steps));
    }
    tokens += got ? 1 : 0;
  }
  return tokens;
}

// Scrub and checkpoint tokens: fixed periods, period changes mid-count and 0
int TestTimers(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  env.record = true;
  const uint32_t addrs[2] = {THB_REG_SCRUB_PERIOD, THB_REG_CKPT_PERIOD};
  uint64_t restart[2] = {env.cycle(), env.cycle()};
  uint32_t period[2] = {0, 0};
  int tokens = 0;
  auto change = [&](int token, uint32_t value) {
    value &= THB_SCRUB_PERIOD_MASK;
    env.Write(addrs[token], value);
    if (value == period[token]) return;
    const uint64_t now = env.cycle();
    env.Run(1);
    tokens += CheckTokens(env, token, restart[token], now + 1, period[token]);
    restart[token] = now;
    period[token] = value;
  };

  struct Case {
    uint32_t prescale;
    uint32_t scrub;
    uint32_t ckpt;
  };
  const Case cases[] = {{0, 1, 1}, {0, 3, 7}, {2, 5, 1}, {7, 13, 4}, {1, 0, 9}, {0, 1000, 0}, {3, 2, 3}};
  for (const Case& k : cases) {
    env.Write(THB_REG_TS_PRESCALE, k.prescale);
    change(0, k.scrub);
    change(1, k.ckpt);
    env.Run(3000);
  }

  // Changes at random moments, sometimes before a period ends
  for (int i = 0; i < 300; ++i) {
    const uint64_t pick = env.rng()();
    if (pick % 5 == 0) env.Write(THB_REG_TS_PRESCALE, static_cast<uint32_t>((pick >> 8) % 4));
    change(static_cast<int>((pick >> 16) & 1), static_cast<uint32_t>((pick >> 20) % 24));
    env.Run((pick >> 40) % 200);
  }

  // The largest period is taken whole
  env.Write(THB_REG_TS_PRESCALE, 0);
  change(0, 0xffffffffu);
  Expect(env, env.Read(THB_REG_SCRUB_PERIOD) == THB_SCRUB_PERIOD_MASK, "SCRUB_PERIOD width");
  env.Run(1000);
  for (int t = 0; t < 2; ++t) tokens += CheckTokens(env, t, restart[t], env.cycle(), period[t]);
  Expect(env, tokens > 1000, Fmt("only %d tokens seen", tokens));
  return env.errors();
}

}  // namespace

// With checkpoints on, the image must be at most 1,024 PBs and the pool must
// hold two images beyond the reserve: ENABLE, FORMAT and RECOVER are refused
// otherwise, and CFG_ERR tells software why
int TestFit(int argc, char** argv, uint64_t seed) {
  Env env(argc, argv, seed);
  env.Reset(2);
  auto configure = [&](uint32_t lb_count, uint64_t heap_size, uint32_t pb_count, uint32_t reserve, uint32_t on) {
    env.Write(THB_REG_CTRL, 0);
    env.Write(THB_REG_LB_COUNT, lb_count);
    env.Write(THB_REG_PB_COUNT, pb_count);
    env.Write(THB_REG_RESERVE, reserve);
    env.Write(THB_REG_HEAP_SIZE_LO, static_cast<uint32_t>(heap_size));
    env.Write(THB_REG_HEAP_SIZE_HI, static_cast<uint32_t>(heap_size >> 32));
    env.Write(THB_REG_CKPT_ON, on);
  };
  auto cfg_err = [&]() { return (env.Read(THB_REG_STATUS) & THB_STATUS_CFG_ERR_MASK) != 0; };
  auto check = [&](const char* name, bool fits) {
    Expect(env, env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK) == fits, Fmt("%s: ENABLE", name));
    Expect(env, cfg_err() == !fits, Fmt("%s: CFG_ERR", name));
    env.Write(THB_REG_CTRL, 0);
  };

  // 29 image units in one PB: 7 PBs above a reserve of 2 hold it and the
  // spare, 6 do not
  configure(4096, 65536, 8, 2, 1);
  check("I 1, 8 PBs, reserve 2", false);
  Expect(env, (env.Read(THB_REG_IRQ_STATUS) & THB_IRQ_CFG_ERR_MASK) != 0, "CFG_ERR interrupt");
  Expect(env, !env.Write(THB_REG_CMD, 1u << kCmdFormat), "FORMAT with no room for the image");
  Expect(env, !env.Write(THB_REG_CMD, 1u << kCmdRecover), "RECOVER with no room for the image");
  Expect(env, env.Write(THB_REG_CMD, 1u << kCmdCheckpoint), "CHECKPOINT is not a use of the configuration");
  env.Run(30);
  env.Write(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
  Expect(env, cfg_err(), "CFG_ERR cleared by an unrelated write");
  env.Write(THB_REG_PB_COUNT, 9);
  check("I 1, 9 PBs, reserve 2", true);
  env.Write(THB_REG_PB_COUNT, 8);
  env.Write(THB_REG_CKPT_ON, 0);
  check("checkpoints off", true);

  // 1,024 image units take one PB and 1,025 two
  configure(1, 1014ull * 4096, 1, 0, 1);
  env.Write(THB_REG_PB_COUNT, 7);
  check("1,024 units, 7 PBs", true);
  configure(1, 1015ull * 4096, 8, 0, 1);
  check("1,025 units, 8 PBs", false);
  env.Write(THB_REG_PB_COUNT, 9);
  check("1,025 units, 9 PBs", true);

  // The list holds 1,024 PBs: 1,048,576 units fit, one more does not
  // (heap units h, metadata ceil(h / 128), block table 64)
  configure(0, 1040384ull * 4096, 8192, 2, 1);
  check("1,024 image PBs", true);
  configure(0, 1040385ull * 4096, 8192, 2, 1);
  check("1,025 image PBs", false);

  // The anchors need PBNs: PB_COUNT at most 2^30 - 4, which the image limit
  // keeps far off anyway
  configure(1, 4096, (1u << 30) - 3, 2, 1);
  check("PB_COUNT 2^30 - 3", false);
  env.Write(THB_REG_CKPT_ON, 0);
  check("PB_COUNT 2^30 - 3, checkpoints off", true);

  // A configuration write right before the use counts
  configure(4096, 65536, 9, 2, 1);
  env.Queue({true, THB_REG_PB_COUNT, 8, 0xf, 0});
  env.Queue({true, THB_REG_CTRL, THB_CTRL_ENABLE_MASK, 0xf, 0});
  env.Drain();
  Expect(env, env.last().error, "ENABLE right after the pool shrank");
  env.Queue({true, THB_REG_PB_COUNT, 9, 0xf, 0});
  env.Queue({true, THB_REG_CMD, 1u << kCmdFormat, 0xf, 0});
  env.Drain();
  Expect(env, !env.last().error, "FORMAT right after the pool grew");
  Expect(env, !cfg_err(), "CFG_ERR after an accepted FORMAT");
  env.Run(40);

  // Format's own refusal sets CFG_ERR, also when it meets a clear
  for (int offset = 0; offset < 6; ++offset) {
    env.RefuseAt(env.cycle() + 3);
    env.Run(6);
    Expect(env, cfg_err(), "CFG_ERR after cfg_refused_i");
    env.RefuseAt(env.cycle() + static_cast<uint64_t>(offset));
    env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
    env.Run(4);
    env.Read(THB_REG_STATUS);
    env.Write(THB_REG_CTRL, 0);
  }

  // Random sizes around the limits, checked by the model
  for (int i = 0; i < 300; ++i) {
    const uint32_t lb = static_cast<uint32_t>(env.rng()() % 3000000);
    const uint64_t heap = env.rng()() % (1ull << 33);
    const uint32_t pb = static_cast<uint32_t>(env.rng()() % 3000);
    const uint32_t reserve = static_cast<uint32_t>(env.rng()() % 40);
    configure(lb, heap, pb, reserve, static_cast<uint32_t>(env.rng()() % 4 != 0));
    const int use = static_cast<int>(env.rng()() % 3);
    if (use == 0) {
      env.Write(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
    } else {
      env.Write(THB_REG_CMD, use == 1 ? 1u << kCmdFormat : 1u << kCmdRecover);
      env.Run(25);
    }
    env.Read(THB_REG_STATUS);
  }
  return env.errors();
}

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
      {"regs_timestamp", TestTimestamp}, {"regs_timers", TestTimers},   {"regs_fit", TestFit},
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
