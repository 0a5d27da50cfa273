// Checkpoint bench: power cycles, recovery and the checks of every checkpoint
#ifndef THB_TOP_CKPT_BENCH_H
#define THB_TOP_CKPT_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "bench.h"
#include "env.h"
#include "flash_model.h"
#include "sys_bench.h"
#include "thb_regs.h"

namespace thb::top::ckpt {

// Commands, status bits, registers and interrupts of checkpoint and recovery
constexpr uint32_t kCmdFormat = 1u << 0;
constexpr uint32_t kCmdCheckpoint = 1u << 1;
constexpr uint32_t kCmdRecover = 1u << 2;
constexpr uint32_t kCmdFlush = 1u << 3;
constexpr uint32_t kStatusFormatBusy = 1u << 1;
constexpr uint32_t kStatusCkptBusy = 1u << 3;
constexpr uint32_t kStatusRecoverBusy = 1u << 4;
constexpr uint32_t kStatusFlushBusy = 1u << 5;
constexpr uint32_t kRegScrubPeriod = 0x08C;
constexpr uint32_t kRegScrubAge = 0x090;
constexpr uint32_t kRegScrubCount = 0x094;
constexpr uint32_t kRegScrubScan = 0x098;
constexpr uint32_t kRegCkptPeriod = 0x09C;
constexpr uint32_t kRegCkptOn = 0x0A0;
constexpr uint32_t kRegCkptGen = 0x0A4;
constexpr uint32_t kRegCkpts = 0x160;
constexpr uint32_t kRegCkptFails = 0x164;
constexpr uint32_t kRegRecoveries = 0x168;
constexpr uint32_t kRegRecoverFails = 0x16C;
constexpr uint32_t kIrqCkptDone = 1u << 9;
constexpr uint32_t kIrqCkptFail = 1u << 10;
constexpr uint32_t kIrqRecoverDone = 1u << 11;
constexpr uint32_t kIrqRecoverFail = 1u << 12;
constexpr uint32_t kIrqAll = 0x3fff;

// Flash clients, streams and the commit record
constexpr unsigned kClientPacker = 0;
constexpr unsigned kClientGc = 1;
constexpr unsigned kClientCkpt = 3;
constexpr unsigned kStreamHost = 0;
constexpr unsigned kStreamGc = 1;
constexpr unsigned kStreamCkpt = 3;
constexpr unsigned kStreams = 3;
constexpr uint64_t kCkptMagic = 0x5448424350ull;
constexpr uint32_t kSerialCount = (1u << 30) - 1;

// Serials compare as 30-bit counts and sequence numbers as 32-bit ones, both
// modulo their width, so that the checks still hold across a wrap
inline bool serial_before(uint32_t a, uint32_t b) {
  const uint32_t distance = (b - a) & kSerialCount;
  return distance != 0 && distance < (1u << 29);
}
inline bool seq_before(uint32_t a, uint32_t b) { return static_cast<int32_t>(a - b) < 0; }

// Widths of sequence numbers and serials, told from the width of the OOB
// record: 871 bits with 32-bit fields, 903 once first_seq joined them, 999
// with 64-bit fields
constexpr unsigned kSeqBits = kFlashCplBits - 11 >= 999 ? 64 : 32;
constexpr unsigned kSerialBits = kSeqBits;

// 64-bit sequence numbers compare as plain counts, because a record preset
// for a test can put them more than 2^31 apart
inline bool seq_older(uint64_t a, uint64_t b) {
  return kSeqBits == 64 ? a < b : seq_before(static_cast<uint32_t>(a), static_cast<uint32_t>(b));
}

// A unit's first_seq where the OOB has one, else its seq
template <typename T>
auto first_seq_of(const T& oob, int) -> decltype(oob.first_seq) {
  return oob.first_seq;
}
template <typename T>
uint64_t first_seq_of(const T& oob, long) {
  return oob.seq;
}

// Commit record fields. The record has a layout of its own over the OOB bits
// (thb_ckpt_record_t). A record in the older layout, over the slots' fields,
// is read as well, and told apart by where its magic sits.
struct RecordFields {
  struct Start {
    bool valid = false;
    uint64_t serial = 0;
    uint64_t seq = 0;
    unsigned slot = 0;
  };
  bool overlay = true;
  unsigned stream = 0;
  uint32_t timestamp = 0;
  uint64_t generation = 0;
  uint64_t seq_next = 0;
  std::array<Start, 3> start{};
  std::array<uint64_t, 3> serial_next{};
  uint64_t units = 0;
  uint64_t magic = 0;
  unsigned copy = 0;
  uint64_t image_head = 0;
  uint64_t image_pbs = 0;
  unsigned anchor_bad = 0;
  bool next_ready = false;
  unsigned next_anchor = 0;
  bool zero = true;  // every bit above the fields is 0
  uint64_t floor(unsigned s) const { return start[s].valid ? start[s].serial : serial_next[s]; }
};
RecordFields record_fields(const Oob& oob);
Oob record_oob(const RecordFields& fields);
constexpr unsigned kCplOobBase = 11;

using sys::has_plusarg;
using sys::hex;
using sys::lpn_text;
using sys::place;
using sys::plusarg;

// ---------------------------------------------------------------------------
// Settings
// ---------------------------------------------------------------------------

struct Drive {
  uint32_t lb_count = 8;
  uint32_t pb_count = 12;
  bool ckpt_on = true;
  uint64_t heap_size = 0x40000;
  uint32_t gc_threshold = 0;
  uint32_t reserve = 2;
  uint32_t batch_timeout = 200;
  uint32_t ts_prescale = 256;
  uint32_t ckpt_period = 0;
  uint32_t scrub_period = 0;
  uint64_t max_cycles = 8000000;
  uint64_t watchdog = 100000;
  bool keep_going = false;
  bool image_fits = true;  // false lets a test configure a drive without room for its image
};

struct Traffic {
  double issue = 1.0;
  double rsp_ready = 1.0;
  double rel_valid = 1.0;
  unsigned release_min = 0;
  unsigned release_max = 20;
  unsigned size_delay_min = 1;
  unsigned size_delay_max = 40;
  unsigned max_outstanding = kTags;
  double size_tiny = 0.2;
  double size_medium = 0.3;  // the rest are 4,096
};

Env::Options ckpt_options(uint64_t seed, const Drive& drive);

// DRAM address of every image unit: directory, heap, heap metadata, block table
std::vector<uint64_t> image_layout(const ref::Regions& regions, const DriveConfig& config);

// ---------------------------------------------------------------------------
// Bench
// ---------------------------------------------------------------------------

// Our own cycle loop around the environment's design, DRAM and flash models,
// because a power cycle drops the host's requests and loses DRAM, and the map
// model must remember which writes may or may not have survived. Locations are
// judged by the identity of the data the flash model holds there, as in the GC
// tests, so relocated and replayed LUs are right wherever they land.
class CkptBench {
 public:
  struct Ask {
    unsigned op = kLookup;
    uint64_t lpn = 0;
    unsigned size = 0;  // write: 0 draws one
  };
  using Source = std::function<bool(Ask& ask)>;

  // A commit record as the block programmed it
  struct Record {
    unsigned anchor = 0;
    Oob oob;
    uint64_t start = 0;  // first image program of its checkpoint
    uint64_t issued = 0;
    uint64_t done = 0;
    std::vector<uint64_t> pbs;           // image PBs in chain order
    std::array<uint64_t, 2> copy_pua{};  // where its copies went, copy 1's 0 until it completes
  };

  CkptBench(Env& env, const Drive& drive);

  Env& env;
  Vthb_top& top;
  FlashModel& flash;
  Drive drive;
  Traffic traffic;
  std::vector<uint64_t> image;  // DRAM address of each image unit
  bool trace = false;           // +ckpt_trace prints every flash command and failed completion
  bool pool_trace = false;      // +pool_trace prints the pool, GC and checkpoint states as they change
  bool lu_trace = false;        // +lu_trace prints every LU into the update engine and every commit
  // Writes may be answered with an error (the mapping is then kept), and
  // lookups with RspErrMem, which are not judged
  bool accept_write_errors = false;
  bool accept_lookup_errors = false;
  // The test makes the checkpoint that ends the next recovery fail, so no
  // commit is expected from it
  bool recovery_ckpt_fails = false;

  // Time
  void tick(uint64_t cycles = 1);
  bool run_until(const std::function<bool()>& done, uint64_t limit);
  void drain(uint64_t limit = 3000000);
  void settle(uint64_t quiet = 3000, uint64_t limit = 3000000);
  void fail(const std::string& text) { env.fail("cycle " + std::to_string(cycle_) + ": " + text); }
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  void report(const std::string& text) { env.note(text); }
  uint64_t now() const { return cycle_; }

  // Registers and commands
  ApbResult apb(bool write, uint32_t addr, uint32_t data = 0);
  uint32_t read_reg(uint32_t addr);
  void write_reg(uint32_t addr, uint32_t data);
  void configure();
  // in_use: the drive was written since the last reset, so PB requests of
  // the write streams that waited at the command are granted after it
  void format(bool in_use = false);
  void enable(bool on) { write_reg(THB_REG_CTRL, on ? THB_CTRL_ENABLE_MASK : 0); }
  void set_gc_threshold(uint32_t value);
  void start_checkpoint();
  void wait_checkpoint(bool expect_ok);
  void checkpoint(bool expect_ok = true) {
    start_checkpoint();
    wait_checkpoint(expect_ok);
  }
  void flush();
  void power_cycle();
  // Before a format of a drive that was in use: the host model forgets every
  // write, so nothing is expected of the new drive's LPNs. The host must be idle.
  void forget_writes();
  void recover(bool expect_ok = true);
  // Recovery that may end either way: true when it ended with RECOVER_DONE,
  // after the same checks as recover(true)
  bool recover_either();
  // CMD.RECOVER on a block that was not reset, with CTRL.ENABLE cleared and
  // the host idle. The checks of the recovery's own checkpoint start from it.
  void recover_without_reset();
  // Replaces the OOB of the newest record on the flash, for a test that
  // presets what a record carries
  // Both copies are rewritten where there are two.
  void forge_record(const RecordFields& fields);

  // Host
  void write(uint64_t lpn, unsigned size = 0);
  void lookup(uint64_t lpn);
  void set_source(Source source, uint64_t count) {
    source_ = std::move(source);
    source_left_ = count;
  }
  bool host_idle() const;
  unsigned outstanding() const;
  std::set<uint64_t> possible(uint64_t lpn) const;  // data an LPN may resolve to now
  // Writes to an LPN since the last power cycle, in order: data, state (0
  // waiting, 1 answered RspOk, 2 answered with an error) and the error status
  struct WriteState {
    uint64_t token = 0;
    int state = 0;
    unsigned status = 0;
    uint64_t at = 0;  // cycle of the answer
  };
  std::vector<WriteState> writes_to(uint64_t lpn) const;
  uint64_t writes_ok() const { return writes_ok_; }
  uint64_t write_errors() const { return write_errors_; }
  uint64_t writes_accepted() const { return tokens_; }
  uint64_t power_cycles() const { return power_cycles_; }
  bool online() const { return online_; }
  // IRQ_STATUS as the last recovery left it, before the bench cleared it
  uint32_t recovery_irq() const { return recovery_irq_; }
  // Looks up every LPN that was ever written and waits for the answers, so
  // that each is judged against the writes answered before the last power cycle
  void check_answered();

  // Every answer the host takes, with the cycle its request was accepted
  std::function<void(unsigned op, uint64_t lpn, unsigned status, uint64_t accepted)> on_answer;

  // Flash port
  std::function<void(const FlashCmd& cmd)> on_command;
  std::function<void(const FlashCmd& cmd, unsigned status, const uint32_t* words)> on_completion;
  // Sees a command before the flash model takes it, so it can arm a fault for it
  std::function<void(const FlashCmd& cmd)> before_command;
  std::optional<Record> newest() const { return newest_; }
  // The record recovery takes: the newest one whose copy 0 completed
  std::optional<Record> loadable() const { return loadable_; }
  const std::vector<Record>& records() const { return records_; }
  uint32_t generation() const { return newest_ ? newest_->oob.seq : 0; }
  // Anchor a is PB PB_COUNT + a, and the image PBs are data PBs
  int anchor_of(uint64_t pb) const {
    return drive.ckpt_on && pb >= drive.pb_count && pb < drive.pb_count + 4 ? static_cast<int>(pb - drive.pb_count) : -1;
  }
  uint64_t image_pbs() const { return (image.size() + 1023) >> 10; }
  static uint64_t image_pua(const std::vector<uint64_t>& pbs, uint64_t unit) {
    const uint64_t index = unit >> 10;
    return index < pbs.size() ? (pbs[index] << 10) | (unit & 1023) : ~uint64_t{0};
  }
  bool ckpt_erasing() const { return ckpt_.anchor_erase; }
  uint64_t image_issued() const { return ckpt_.issued; }
  bool record_in_flight() const { return ckpt_.record_issued && !ckpt_.record_done; }
  bool copy0_done() const { return ckpt_.copy0_done; }
  // PBs holding image units that no release has erased yet
  const std::set<uint64_t>& image_held() const { return image_held_; }
  std::optional<uint64_t> max_data_seq() const;  // newest seq of a data unit

  // Host units of a host batch, by PUA, with the cycle their writes were all answered
  struct HostUnit {
    std::set<uint64_t> tokens;
    unsigned open = 0;
    uint64_t committed_at = 0;
    uint32_t seq = 0;
  };
  const std::map<uint64_t, HostUnit>& host_units() const { return host_units_; }

  // End checks: lookups of every written LPN, then the three invariants
  void check_invariants(unsigned max_lookups = 6000);
  void check_counters();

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
    uint64_t accepted = 0;
  };
  struct Version {
    uint64_t order = 0;
    uint64_t token = 0;
    int state = 0;  // 0 waiting, 1 answered RspOk, 2 failed
    unsigned status = 0;
    uint64_t at = 0;  // cycle of the answer
  };
  // floor: what the LPN may hold since the last power cycle (0 for unmapped)
  struct Lpn {
    std::set<uint64_t> floor{0};
    std::vector<Version> versions;
  };
  struct Pending {
    uint64_t lpn = 0;
    uint64_t order = 0;
    uint64_t token = 0;  // 0 unmapped
    ref::Location location;
    unsigned tag = 0;
  };
  struct Size {
    unsigned tag;
    unsigned size;
    uint64_t due;
  };
  struct Checkpoint {
    std::vector<uint64_t> pbs;  // image PBs by index, as their units name them
    std::set<uint64_t> unit0_done;
    bool anchor_erase = false;  // an anchor erase is in flight
    uint64_t issued = 0;        // image units issued
    uint64_t done = 0;          // image units completed with FlashOk
    uint64_t start = 0;
    bool record_issued = false;
    bool copy0_done = false;
    bool record_done = false;
    bool failed = false;  // an image program failed, so no record follows
    Record record;
  };
  struct Inflight {
    FlashCmd cmd;
    uint64_t at = 0;
  };

  void host_drive();
  void host_sample();
  bool next_request(Ask& ask, unsigned& tag);
  int pick_tag();
  unsigned draw_size();
  void response(unsigned tag, unsigned status, uint64_t pua, unsigned slot);
  void judge(size_t index);
  void apb_drive();
  void apb_sample();
  void flash_command(const FlashCmd& cmd);
  void flash_completion(const uint32_t* words);
  void image_program(const FlashCmd& cmd, uint64_t index, uint64_t unit);
  void record_program(const FlashCmd& cmd, unsigned anchor);
  void check_record(const Record& record);
  void check_erase(uint64_t pb);
  void check_release(uint64_t pb);
  bool run_recovery(int expect);
  void narrow();
  void trace_pool();
  void trace_lus();
  // Host LUs that recovery replays, and how many of them belong to writes
  // whose commit at the replay the specification leaves open
  std::pair<uint64_t, uint64_t> replayed_host_lus(const Record& record) const;
  void check_image(const std::vector<uint64_t>& pbs, uint64_t start, uint32_t generation);
  std::vector<uint32_t> dram_descriptor(uint32_t entry);
  int64_t image_unit(const std::vector<uint64_t>& pbs, uint64_t pua) const;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  bool in_reset_ = true;
  bool online_ = false;
  AxiDram::MasterOut master_;
  AxiDram::SlaveOut slave_;

  // Host
  std::deque<Ask> directed_;
  Source source_;
  uint64_t source_left_ = 0;
  std::array<Tag, kTags> tags_{};
  std::vector<Size> sizes_;
  std::unordered_map<uint64_t, Lpn> lpns_;
  std::vector<Pending> pending_;
  std::unordered_map<uint64_t, unsigned> waiting_tokens_;  // token of an unanswered write, tag
  std::unordered_map<uint64_t, uint64_t> token_unit_;      // token to the PUA of its program
  std::map<uint64_t, HostUnit> host_units_;
  uint64_t order_ = 0;
  uint64_t tokens_ = 0;
  uint64_t writes_ok_ = 0;
  uint64_t write_errors_ = 0;
  bool req_valid_ = false;
  Ask req_;
  unsigned req_tag_ = 0;
  bool rsp_ready_ = false;
  bool rel_valid_ = false;
  unsigned rel_tag_ = 0;
  bool csz_valid_ = false;
  Size csz_{};
  bool collect_ = false;
  std::map<uint64_t, ref::Location> seen_;

  // Flash port
  bool flash_ready_ = false;
  bool flash_cpl_valid_ = false;
  std::vector<uint32_t> cpl_words_;
  std::map<unsigned, Inflight> inflight_;
  Checkpoint ckpt_;
  std::set<uint64_t> image_held_;
  std::set<uint64_t> retired_images_;  // image PBs retired after a failed program
  std::vector<Record> records_;        // committed, oldest first
  std::optional<Record> newest_;       // newest committed record on the flash
  std::optional<Record> loadable_;     // newest record with a completed copy 0
  std::optional<Record> since_reset_;  // newest committed since the last reset
  std::optional<Record> first_since_reset_;
  uint64_t records_issued_ = 0;
  uint64_t records_since_reset_ = 0;
  bool recovering_ = false;
  uint32_t recovery_irq_ = 0;
  uint64_t recover_reads_ = 0;
  uint64_t gc_erases_ = 0;
  uint64_t gc_units_ = 0;
  bool formatted_ = false;
  uint64_t power_cycles_ = 0;
  uint32_t max_timestamp_ = 0;  // of data programs since the last reset
  uint32_t fails_before_ = 0;
  uint64_t issued_before_ = 0;
  uint32_t generation_before_ = 0;
  uint64_t writes_since_reset_ = 0;
  uint64_t writes_open_ = 0;           // replayed LUs that may or may not commit
  std::set<uint64_t> open_tokens_;     // writes not answered RspOk before a power cycle
  uint64_t lookups_since_reset_ = 0;

  // Pool trace
  std::vector<void*> pool_probes_;
  std::vector<void*> lu_probes_;
  std::string pool_state_;

  // APB
  enum class Apb { kIdle, kSetup, kAccess, kDone };
  Apb apb_ = Apb::kIdle;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0;
  uint32_t apb_data_ = 0;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;
};

template <typename Body>
int run_ckpt_test(const std::string& name, const Args& args, Drive& drive, Body body) {
  drive.keep_going = drive.keep_going || has_plusarg(args, "+keep_going");
  drive.scrub_period = static_cast<uint32_t>(plusarg(args, "scrub_period", drive.scrub_period));
  Env env(name, ckpt_options(args.seed, drive), args.argc, args.argv);
  try {
    CkptBench bench(env, drive);
    bench.trace = has_plusarg(args, "+ckpt_trace");
    bench.pool_trace = has_plusarg(args, "+pool_trace");
    bench.lu_trace = has_plusarg(args, "+lu_trace");
    body(bench);
  } catch (const TestAbort&) {
  } catch (const std::exception& error) {
    env.fail(std::string("exception: ") + error.what());
  }
  return env.finish();
}

// Random writes, and lookups in the given share, over the first LBs
void random_source(CkptBench& bench, uint32_t lbs, double writes, unsigned size, uint64_t count);

// Writes of positions first to first + count - 1 of an LB, in order
void sequential_writes(CkptBench& bench, uint32_t lbn, unsigned first, unsigned count,
                       unsigned size);

// The PB holding the flash copy of a write
int64_t pb_of_token(const CkptBench& bench, uint64_t token, int64_t other_than = -1);

// The host stream's open PB: that of its newest unit, unless it is full
int64_t host_open_pb(const CkptBench& bench);

}  // namespace thb::top::ckpt

#endif  // THB_TOP_CKPT_BENCH_H
