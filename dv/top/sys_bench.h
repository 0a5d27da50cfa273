// System bench for the GC, scrub and space tests
#ifndef THB_TOP_SYS_BENCH_H
#define THB_TOP_SYS_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "bench.h"
#include "env.h"
#include "flash_model.h"
#include "thb_regs.h"

namespace thb::top::sys {

// Flash clients and OOB streams
constexpr unsigned kClientPacker = 0;
constexpr unsigned kClientGc = 1;
constexpr unsigned kClientScrub = 2;
constexpr unsigned kStreamHost = 0;
constexpr unsigned kStreamGc = 1;
constexpr unsigned kStreamScrub = 2;

std::string hex(uint64_t value);
std::string place(uint64_t pua, unsigned slot);
std::string lpn_text(uint64_t lpn);
uint64_t plusarg(const Args& args, const char* name, uint64_t fallback);
bool has_plusarg(const Args& args, const char* name);

struct Drive {
  uint32_t lb_count = 4;
  uint32_t pb_count = 16;
  uint32_t gc_threshold = 0;
  uint32_t reserve = 2;
  uint32_t batch_timeout = 200;
  uint32_t ts_prescale = 15;
  uint32_t scrub_period = 0;
  uint32_t scrub_age = 0;
  uint32_t scrub_count = 0;
  uint32_t scrub_scan = 16;
  uint64_t heap_size = 0;  // 0 keeps the default regions
  uint64_t max_cycles = 6000000;
  uint64_t watchdog = 60000;
  bool keep_going = false;
};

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
  double stall_start = 0.0;
  unsigned stall_min = 0;
  unsigned stall_max = 0;
};

Env::Options bench_options(uint64_t seed, const Drive& drive);

// The env holds the design, DRAM, flash and the cache views. The cycle loop and
// the host model are our own, because GC and scrub move LUs away from the
// location their write returned. Lookups are judged by the identity of the
// data the flash model holds at the returned location.
class SysBench {
 public:
  struct Ask {
    unsigned op = kLookup;
    uint64_t lpn = 0;
    unsigned size = 0;  // write: 0 draws one
  };
  using Source = std::function<bool(Ask& ask)>;

  // A GC or scrub relocation seen at the flash port
  struct Copy {
    unsigned stream = 0;
    uint64_t lpn = 0;
    uint64_t pua = 0;
    unsigned slot = 0;
    unsigned size = 0;
    uint64_t src_pua = 0;
    unsigned src_slot = 0;
    uint64_t token = 0;
    bool stale = false;  // the source was no longer the latest data
    uint64_t at = 0;
    uint64_t program = 0;  // index into programs()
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
    uint64_t lus = 0;       // LUs programmed into it, at its first read
    uint64_t first_read = 0;
    uint64_t erase_at = 0;
    uint64_t relocated = 0;
    bool erased = false;
  };

  SysBench(Env& env, const Drive& drive);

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
  void fail(const std::string& text) { env.fail("cycle " + std::to_string(cycle_) + ": " + text); }
  void check(bool condition, const std::string& text) {
    if (!condition) fail(text);
  }
  void report(const std::string& text) { env.note(text); }
  bool irq() const;

  // Registers. Configuration registers are locked while the block is enabled,
  // so reconfigure() clears CTRL.ENABLE around its writes.
  uint32_t read_reg(uint32_t addr);
  void write_reg(uint32_t addr, uint32_t data);
  void write_config();
  void format();
  // Before a second format: the host model forgets every write, and the
  // format's erases are expected again. The host must be idle.
  void forget_drive();
  // rst_ni low for the given cycles on an idle host; the flash forgets its
  // commands in flight, and the counts of answers start again
  void reset(unsigned cycles);
  void reconfigure(const std::vector<std::pair<uint32_t, uint32_t>>& writes);
  void set_gc_threshold(uint32_t value) { reconfigure({{THB_REG_GC_THRESHOLD, value}}); }
  void set_scrub(uint32_t period, uint32_t age, uint32_t count);
  // FREE_PBS read back to back in the background while no other access runs
  void poll_free_pbs(bool on) { polling_ = on; }
  const std::vector<std::pair<uint64_t, uint32_t>>& free_samples() const { return free_samples_; }
  // With it, the background reads take STATUS and FREE_PBS in turn, or STATUS
  // alone. A sample's cycle is the one after the read's setup cycle.
  void poll_status(bool on, bool only = false) {
    poll_status_ = on;
    poll_status_only_ = on && only;
  }
  uint32_t status_sample() const { return status_sample_; }
  uint64_t status_at() const { return status_at_; }
  const std::vector<std::pair<uint64_t, uint32_t>>& status_samples() const {
    return status_samples_;
  }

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
  bool unanswered(uint64_t token) const { return waiting_tokens_.count(token) != 0; }
  uint64_t accepted_after(uint64_t lpn, uint64_t cycle) const;  // writes accepted after the cycle
  ref::Location committed(uint64_t lpn) const;
  std::vector<uint64_t> written() const;
  unsigned draw_size();
  uint64_t writes_ok() const { return writes_ok_; }
  uint64_t writes_accepted() const { return tokens_; }
  uint64_t lookups_done() const { return lookups_done_; }
  int tag_of_last() const { return last_tag_; }
  bool tag_waits(int tag, uint64_t lpn) const {
    return tag >= 0 && tags_[tag].state == kOut && tags_[tag].op == kLookup &&
           tags_[tag].lpn == lpn;
  }
  bool holds_waiting_write(uint64_t pb) const;
  // Lookups into a victim released after its first relocation, before its erase
  uint64_t fenced() const { return fenced_; }

  // Write answers other than RspOk that a test expects; they keep the old mapping
  struct Refusal {
    uint64_t lpn = 0;
    unsigned status = 0;
    uint64_t accepted = 0;
    uint64_t answered = 0;
  };
  std::set<unsigned> write_errors;
  std::set<unsigned> lookup_errors;  // besides RspOk and RspUnmapped
  uint64_t lookup_errors_seen() const { return lookup_errors_seen_; }
  const std::vector<Refusal>& refusals() const { return refusals_; }
  // Every write answered, RspOk or not, in the order of the answers
  const std::vector<Refusal>& write_answers() const { return write_answers_; }
  // Every lookup answered, in the same form
  const std::vector<Refusal>& lookup_answers() const { return lookup_answers_; }

  // What the flash port showed. before_command sees a command before the flash
  // model takes it, so it can arm a fault for that very command.
  std::function<void(const FlashCmd& cmd)> before_command;
  std::function<void(const FlashCmd& cmd)> on_scrub_read;
  std::function<void(const FlashCmd& cmd, const Oob& oob)> on_gc_read;
  std::function<void(const FlashCmd& cmd)> on_program;
  std::function<void(uint64_t pb)> on_erase;
  // Every completion the block takes, with its command
  std::function<void(const FlashCmd& cmd, unsigned status)> on_completion;
  const std::vector<FlashCmd>& programs() const { return programs_; }
  const std::vector<uint64_t>& program_cycles() const { return program_cycles_; }
  const std::vector<Copy>& copies() const { return copies_; }
  std::map<uint64_t, Victim>& victims() { return victims_; }
  // Earlier victims of PBs taken again
  const std::vector<Victim>& history() const { return history_; }
  bool erased(uint64_t pb) const {
    auto found = victims_.find(pb);
    return found != victims_.end() && found->second.erased;
  }
  uint64_t gc_erases() const { return gc_erases_; }
  uint64_t gc_units() const { return gc_units_; }
  uint64_t scrub_reads() const { return scrub_reads_; }
  // Scrub OOB reads per PB, counted until the PB's next erase is issued
  const std::map<uint64_t, uint64_t>& scrub_reads_of() const { return scrub_reads_of_; }
  // PBs that GC erased while scrub had read from them since their last erase
  const std::set<uint64_t>& fenced_with_scrub() const { return fenced_with_scrub_; }

  // Races of relocations with host writes, counted from the ports
  struct Races {
    uint64_t read_to_lookup = 0;     // rewritten after the OOB read, never relocated
    uint64_t lookup_to_program = 0;  // relocation of data already rewritten
    uint64_t program_to_commit = 0;  // rewritten after the relocation's program
  };
  Races races() const;

  // Locations that judged lookups returned, while collecting
  void collect(bool on) { collect_ = on; }
  const std::map<uint64_t, ref::Location>& seen() const { return seen_; }

  // PBs the design is expected to have retired as bad without an erase
  std::set<uint64_t> retired;

  // The end checks: the three invariants on an idle drive
  void check_invariants(unsigned max_lookups = 4096);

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
    bool holds = false;
    uint64_t held_pua = 0;
  };
  struct Version {
    uint64_t order = 0;
    uint64_t token = 0;
    int state = 0;  // 0 waiting, 1 committed, 2 failed
    ref::Location location;
    uint64_t accepted = 0;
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
  void check_sources(const FlashCmd& cmd);
  bool rewrite_waits(uint64_t lpn, uint64_t after_order) const;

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
  std::unordered_map<uint64_t, unsigned> waiting_tokens_;
  uint64_t order_ = 0;
  uint64_t tokens_ = 0;
  uint64_t writes_ok_ = 0;
  uint64_t lookups_done_ = 0;
  std::vector<Refusal> refusals_;
  std::vector<Refusal> write_answers_;
  std::vector<Refusal> lookup_answers_;
  uint64_t lookup_errors_seen_ = 0;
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

  bool collect_ = false;
  std::map<uint64_t, ref::Location> seen_;

  // Flash port
  bool flash_ready_ = false;
  bool flash_cpl_valid_ = false;
  std::vector<uint32_t> cpl_words_;
  std::map<unsigned, FlashCmd> inflight_;
  std::vector<FlashCmd> programs_;
  std::vector<uint64_t> program_cycles_;
  std::vector<Copy> copies_;
  std::vector<Read> reads_;
  std::map<uint64_t, Victim> victims_;
  std::vector<Victim> history_;
  std::set<uint64_t> erase_issued_;  // GC erases issued, until the PB is programmed again
  std::map<uint64_t, uint64_t> scrub_reads_of_;
  std::set<uint64_t> fenced_with_scrub_;
  uint64_t gc_erases_ = 0;
  uint64_t gc_units_ = 0;
  uint64_t scrub_reads_ = 0;
  bool formatted_ = false;

  // APB
  enum class Apb { kIdle, kSetup, kAccess, kDone };
  Apb apb_ = Apb::kIdle;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0;
  uint32_t apb_data_ = 0;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;
  bool polling_ = false;
  bool poll_active_ = false;
  std::vector<std::pair<uint64_t, uint32_t>> free_samples_;
  bool poll_status_ = false;
  bool poll_status_only_ = false;
  std::vector<std::pair<uint64_t, uint32_t>> status_samples_;
  uint32_t status_sample_ = 0;
  uint64_t status_at_ = 0;
};

// A test body on its own bench; +pbs, +reserve, +batch_timeout and +keep_going apply
int run_bench(const std::string& name, const Args& args, Drive& drive,
              const std::function<void(SysBench&)>& body);

}  // namespace thb::top::sys

#endif  // THB_TOP_SYS_BENCH_H
