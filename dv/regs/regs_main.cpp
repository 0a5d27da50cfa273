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

constexpr int kNumEvents = 13;
constexpr int kNumActive = 12;
constexpr int kNumCounters = 13;  // CYCLES, then the twelve event counters
constexpr int kMaxMessages = 40;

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
  kDirtyLoss
};

constexpr uint64_t kAddrMask = (1ull << 40) - 1;
constexpr uint32_t kCountMask = (1u << 30) - 1;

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

enum class Kind { kUnmapped, kRo, kRw, kRwLocked, kW1c, kCounter };

struct Model {
  bool enable = false;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint64_t base[5] = {};  // dir, heap base, heap size, block, ckpt
  uint32_t lb_count = 0;
  uint32_t pb_count = 0;
  uint32_t counters[kNumCounters] = {};
  uint32_t active[kNumActive] = {};
  uint32_t events_q = 0;
  uint32_t active_q = 0;

  static Kind Decode(uint32_t addr) {
    const uint32_t a = addr & 0xffcu;
    if (a == 0x000 || a == 0x004 || a == 0x00c) return Kind::kRo;
    if (a == 0x008 || a == 0x014) return Kind::kRw;
    if (a == 0x010) return Kind::kW1c;
    if (a >= 0x040 && a <= 0x06c) return Kind::kRwLocked;
    if (a >= 0x100 && a <= 0x130) return Kind::kCounter;
    if (a >= 0x180 && a <= 0x1ac) return Kind::kCounter;
    return Kind::kUnmapped;
  }

  bool irq() const { return (irq_status & irq_enable & 0x1fu) != 0; }

  uint32_t Value(uint32_t addr) const {
    const uint32_t a = addr & 0xffcu;
    switch (a) {
      case 0x000: return 0x54484231u;
      case 0x004: return 0x00010000u;
      case 0x008: return enable ? 1u : 0u;
      case 0x00c: return enable ? 1u : 0u;
      case 0x010: return irq_status;
      case 0x014: return irq_enable;
      case 0x068: return lb_count;
      case 0x06c: return pb_count;
      default: break;
    }
    if (a >= 0x040 && a <= 0x064) {
      const uint64_t v = base[(a - 0x040) / 8];
      return (a & 4u) ? static_cast<uint32_t>(v >> 32) : static_cast<uint32_t>(v);
    }
    if (a >= 0x100 && a <= 0x130) return counters[(a - 0x100) / 4];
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
    return false;
  }

  // One clock edge: registered events count, then the write of an access
  // phase that ends here lands
  void Edge(uint32_t events_in, uint32_t active_in, bool write, uint32_t addr, uint32_t data) {
    const uint32_t e = events_q;
    uint32_t inc[kNumCounters];
    inc[0] = 1;
    inc[1] = (e >> kLookupDone) & 1u;
    inc[2] = ((e >> kFeErrRsp) & 1u) + ((e >> kLookupErrRsp) & 1u);
    inc[3] = (e >> kBadSize) & 1u;
    inc[4] = (e >> kBadRelease) & 1u;
    inc[5] = (e >> kDescErr) & 1u;
    inc[6] = (e >> kMemErr) & 1u;
    inc[7] = (e >> kCacheHit) & 1u;
    inc[8] = (e >> kCacheMiss) & 1u;
    inc[9] = (e >> kEccCorrected) & 1u;
    inc[10] = (e >> kEccUncorrected) & 1u;
    inc[11] = (e >> kAxiErr) & 1u;
    inc[12] = (e >> kDirtyLoss) & 1u;
    uint32_t set = 0;
    if (e & ((1u << kFeErrRsp) | (1u << kBadSize) | (1u << kBadRelease))) set |= 1u << 0;
    if (e & (1u << kDescErr)) set |= 1u << 1;
    if (e & ((1u << kMemErr) | (1u << kEccUncorrected) | (1u << kAxiErr))) set |= 1u << 2;
    if (e & (1u << kDirtyLoss)) set |= 1u << 3;
    if (e & (1u << kEccCorrected)) set |= 1u << 4;

    bool clear_counter[kNumCounters] = {};
    bool clear_active[kNumActive] = {};
    uint32_t w1c = 0;
    if (write) {
      const uint32_t a = addr & 0xffcu;
      if (a == 0x008) {
        enable = (data & 1u) != 0;
        if (data & 2u) {
          for (bool& c : clear_counter) c = true;
          for (bool& c : clear_active) c = true;
        }
      } else if (a == 0x010) {
        w1c = data & 0x1fu;
      } else if (a == 0x014) {
        irq_enable = data & 0x1fu;
      } else if (a >= 0x040 && a <= 0x064) {
        uint64_t& v = base[(a - 0x040) / 8];
        if (a & 4u) {
          v = (v & 0xffffffffull) | (static_cast<uint64_t>(data & 0xffu) << 32);
        } else {
          v = (v & ~0xffffffffull) | data;
        }
      } else if (a == 0x068) {
        lb_count = data & kCountMask;
      } else if (a == 0x06c) {
        pb_count = data & kCountMask;
      } else if (a >= 0x100 && a <= 0x130) {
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
    d.events_i = rng_() & 0x1fff;
    d.unit_active_i = rng_() & 0xfff;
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
    const uint64_t bases[5] = {d.cfg_dir_base_o, d.cfg_heap_base_o, d.cfg_heap_size_o, d.cfg_block_base_o,
                               d.cfg_ckpt_base_o};
    static const char* const kNames[5] = {"dir_base", "heap_base", "heap_size", "block_base", "ckpt_base"};
    for (int i = 0; i < 5; ++i) {
      if ((bases[i] & kAddrMask) != model_.base[i]) {
        Fail(Fmt("cfg_o.%s 0x%010llx, expected 0x%010llx", kNames[i], static_cast<unsigned long long>(bases[i]),
                 static_cast<unsigned long long>(model_.base[i])));
      }
    }
    if (d.cfg_enable_o != model_.enable) Fail(Fmt("cfg_o.enable %d, expected %d", d.cfg_enable_o, model_.enable));
    if (d.cfg_lb_count_o != model_.lb_count) Fail(Fmt("cfg_o.lb_count 0x%x, expected 0x%x", d.cfg_lb_count_o, model_.lb_count));
    if (d.cfg_pb_count_o != model_.pb_count) Fail(Fmt("cfg_o.pb_count 0x%x, expected 0x%x", d.cfg_pb_count_o, model_.pb_count));
  }

  void CheckResetOutputs(const char* where) {
    const Vthb_regs_tb& d = *top_;
    if (d.pready_o) Fail(Fmt("pready_o high in reset (%s)", where));
    if (d.irq_o) Fail(Fmt("irq_o high in reset (%s)", where));
    if (d.cfg_enable_o) Fail(Fmt("cfg_o.enable high in reset (%s)", where));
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

// The map as the header gives it, with reset values and widths from the document
std::vector<RegInfo> MapFromHeader() {
  std::vector<RegInfo> r = {
      {THB_REG_ID, "ID", Kind::kRo, THB_ID_VALUE, 0},
      {THB_REG_VERSION, "VERSION", Kind::kRo, THB_VERSION_VALUE, 0},
      {THB_REG_CTRL, "CTRL", Kind::kRw, 0, THB_CTRL_ENABLE_MASK},
      {THB_REG_STATUS, "STATUS", Kind::kRo, 0, 0},
      {THB_REG_IRQ_STATUS, "IRQ_STATUS", Kind::kW1c, 0, THB_IRQ_ALL_MASK},
      {THB_REG_IRQ_ENABLE, "IRQ_ENABLE", Kind::kRw, 0, THB_IRQ_ALL_MASK},
      {THB_REG_DIR_BASE_LO, "DIR_BASE_LO", Kind::kRwLocked, 0, 0xffffffffu},
      {THB_REG_DIR_BASE_HI, "DIR_BASE_HI", Kind::kRwLocked, 0, THB_ADDR_HI_MASK},
      {THB_REG_HEAP_BASE_LO, "HEAP_BASE_LO", Kind::kRwLocked, 0, 0xffffffffu},
      {THB_REG_HEAP_BASE_HI, "HEAP_BASE_HI", Kind::kRwLocked, 0, THB_ADDR_HI_MASK},
      {THB_REG_HEAP_SIZE_LO, "HEAP_SIZE_LO", Kind::kRwLocked, 0, 0xffffffffu},
      {THB_REG_HEAP_SIZE_HI, "HEAP_SIZE_HI", Kind::kRwLocked, 0, THB_ADDR_HI_MASK},
      {THB_REG_BLOCK_BASE_LO, "BLOCK_BASE_LO", Kind::kRwLocked, 0, 0xffffffffu},
      {THB_REG_BLOCK_BASE_HI, "BLOCK_BASE_HI", Kind::kRwLocked, 0, THB_ADDR_HI_MASK},
      {THB_REG_CKPT_BASE_LO, "CKPT_BASE_LO", Kind::kRwLocked, 0, 0xffffffffu},
      {THB_REG_CKPT_BASE_HI, "CKPT_BASE_HI", Kind::kRwLocked, 0, THB_ADDR_HI_MASK},
      {THB_REG_LB_COUNT, "LB_COUNT", Kind::kRwLocked, 0, THB_LB_COUNT_MASK},
      {THB_REG_PB_COUNT, "PB_COUNT", Kind::kRwLocked, 0, THB_PB_COUNT_MASK},
      {THB_REG_CYCLES, "CYCLES", Kind::kCounter, 0, 0},
      {THB_REG_LOOKUPS, "LOOKUPS", Kind::kCounter, 0, 0},
      {THB_REG_ERR_RSP, "ERR_RSP", Kind::kCounter, 0, 0},
      {THB_REG_BAD_SIZE, "BAD_SIZE", Kind::kCounter, 0, 0},
      {THB_REG_BAD_RELEASE, "BAD_RELEASE", Kind::kCounter, 0, 0},
      {THB_REG_DESC_ERR, "DESC_ERR", Kind::kCounter, 0, 0},
      {THB_REG_MEM_ERR, "MEM_ERR", Kind::kCounter, 0, 0},
      {THB_REG_CACHE_HIT, "CACHE_HIT", Kind::kCounter, 0, 0},
      {THB_REG_CACHE_MISS, "CACHE_MISS", Kind::kCounter, 0, 0},
      {THB_REG_ECC_CORR, "ECC_CORR", Kind::kCounter, 0, 0},
      {THB_REG_ECC_UNCORR, "ECC_UNCORR", Kind::kCounter, 0, 0},
      {THB_REG_AXI_ERR, "AXI_ERR", Kind::kCounter, 0, 0},
      {THB_REG_DIRTY_LOSS, "DIRTY_LOSS", Kind::kCounter, 0, 0},
  };
  for (uint32_t u = 0; u < THB_NUM_ACTIVE; ++u) r.push_back({THB_REG_ACTIVE(u), "ACTIVE", Kind::kCounter, 0, 0});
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

  // Reset values, counters aside (they run from the first cycle)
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
    if (r.addr == THB_REG_CTRL || r.addr == THB_REG_IRQ_STATUS) continue;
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
      {kCacheMiss, 0},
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
  for (uint32_t bit = 0; bit < 5; ++bit) {
    const int event = bit == 0 ? kBadSize : bit == 1 ? kDescErr : bit == 2 ? kAxiErr : bit == 3 ? kDirtyLoss : kEccCorrected;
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
    for (uint32_t a = THB_REG_LOOKUPS; a <= THB_REG_DIRTY_LOSS; a += 4) total += env.Read(a);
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
  for (uint32_t a = THB_REG_CYCLES; a <= THB_REG_DIRTY_LOSS; a += 4) env.Read(a);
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
      {"regs_random", TestRandom},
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
