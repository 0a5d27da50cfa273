// Flash channel model for the top-level testbench: NAND rules, OOB checks,
// DRAM transfers, delayed out-of-order completions and injected failures
#ifndef THB_FLASH_MODEL_H
#define THB_FLASH_MODEL_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace thb {

// Bit fields of little-endian word arrays, as Verilated wide ports hold them
uint64_t get_field(const uint32_t* words, unsigned pos, unsigned width);
void put_field(uint32_t* words, unsigned pos, unsigned width, uint64_t value);

// SeqW and SerialW of the package
constexpr unsigned kSeqBits = 64;
constexpr unsigned kSerialBits = 64;
constexpr unsigned kOobBits = 807 + 2 * kSeqBits + kSerialBits;
constexpr unsigned kFlashCmdBits = 139 + kOobBits;
constexpr unsigned kFlashCplBits = 11 + kOobBits;
constexpr unsigned kFlashCmdWords = (kFlashCmdBits + 31) / 32;
constexpr unsigned kFlashCplWords = (kFlashCplBits + 31) / 32;
constexpr unsigned kUnitsPerPb = 1024;
constexpr unsigned kPuBytes = 4096;
constexpr uint64_t kFlashPuaNull = (uint64_t{1} << 40) - 1;
// Flash client of checkpoint, format and recovery (id[7:6])
constexpr unsigned kFlashClientCkpt = 3;

enum FlashOp : unsigned {
  kFlashReadOob = 0,
  kFlashReadDram = 1,
  kFlashProgram = 2,
  kFlashProgramDram = 3,
  kFlashErase = 4,
};

enum FlashStatus : unsigned {
  kFlashOk = 0,
  kFlashErased = 1,
  kFlashProgramFail = 2,
  kFlashEraseFail = 3,
  kFlashUncorrectable = 4,
};

struct OobSlot {
  uint64_t lpn = 0;
  unsigned offset = 0;
  uint64_t src_pua = 0;
  unsigned src_slot = 0;
};

struct Oob {
  std::array<OobSlot, 8> slots{};
  unsigned end_offset = 0;
  unsigned count = 0;
  uint64_t open_serial = 0;
  uint64_t seq = 0;
  uint64_t first_seq = 0;
  uint32_t timestamp = 0;
  unsigned stream = 0;
  unsigned size(unsigned slot) const;
};

Oob unpack_oob(const uint32_t* words, unsigned base);
void pack_oob(const Oob& oob, uint32_t* words, unsigned base);

struct FlashCmd {
  unsigned id = 0;
  unsigned op = 0;
  uint64_t pua = 0;
  uint64_t dram_addr = 0;
  std::array<unsigned, 8> host_tag{};
  Oob oob;
};

FlashCmd unpack_cmd(const uint32_t* words);

class FlashModel {
 public:
  struct Config {
    uint64_t seed = 1;
    double cmd_ready = 0.6;  // chance per cycle that the command port is ready
    double cpl_valid = 0.7;  // chance per cycle that a due completion is offered
    unsigned program_min = 20;
    unsigned program_max = 300;
    unsigned erase_min = 10;
    unsigned erase_max = 120;
    unsigned read_min = 10;
    unsigned read_max = 80;
    double program_fail = 0.0;  // chance per program
    double erase_fail = 0.0;    // chance per erase
    bool in_order = false;      // complete in command order, not at random among the due
    uint64_t pb_limit = 0;      // PBs the flash has, 0 for no limit
    // An erase of a PB at or above this one that a reset cuts leaves the PB
    // reading uncorrectable in every unit, as a cut erase of QLC does
    uint64_t garble_cut_from = ~uint64_t{0};
  };

  // What the command engine knows of a host tag when a program names it
  struct HostLu {
    bool waiting = false;  // a write whose size is in and which is not answered
    uint64_t lpn = 0;
    unsigned size = 0;
    uint64_t token = 0;  // identity of the write's data
  };
  using HostLookup = std::function<HostLu(unsigned tag)>;

  // DRAM words for FlashProgramDram and FlashReadDram
  using DramRead = std::function<uint32_t(uint64_t addr)>;
  using DramWrite = std::function<void(uint64_t addr, uint32_t value)>;

  enum class UnitState : uint8_t { kUnknown, kErased, kPending, kProgrammed, kFailed };

  struct Unit {
    UnitState state = UnitState::kUnknown;
    Oob oob;
    std::array<uint64_t, 8> tokens{};
    uint64_t programmed_at = 0;
    bool from_dram = false;
    bool unreadable = false;     // reads uncorrectable until the PB is erased
    std::vector<uint32_t> data;  // FlashProgramDram: the PU's 4,096 bytes
  };

  struct Pb {
    bool erase_pending = false;
    bool bad = false;
    unsigned erases = 0;
    int last_unit = -1;  // highest unit programmed since the last erase
    bool has_serial = false;
    uint64_t serial = 0;
    uint64_t lus = 0;  // LUs in units programmed without failure since the erase
    bool garbled = false;  // every unit reads uncorrectable until the next erase
    std::map<unsigned, Unit> units;
    std::set<unsigned> cut;  // units whose program a reset cut since the erase
  };

  struct Stats {
    uint64_t commands = 0;
    uint64_t programs = 0;
    uint64_t erases = 0;
    uint64_t reads = 0;
    uint64_t dram_programs = 0;
    uint64_t dram_reads = 0;
    uint64_t forgotten = 0;  // commands in flight at a reset
    uint64_t program_fails = 0;
    uint64_t erase_fails = 0;
    uint64_t completions = 0;
    uint64_t unknown_sent = 0;
    uint64_t cmd_backpressure = 0;  // cycles with a command waiting on ready
    unsigned max_outstanding = 0;
  };

  explicit FlashModel(const Config& config);
  Config& config() { return config_; }
  void set_host_lookup(HostLookup lookup) { host_lookup_ = std::move(lookup); }
  void set_dram(DramRead read, DramWrite write) {
    dram_read_ = std::move(read);
    dram_write_ = std::move(write);
  }

  // Outputs for the coming cycle, then the transfers at its edge
  void drive(bool& cmd_ready, bool& cpl_valid, uint32_t* cpl_words);
  void sample(bool cmd_valid, const uint32_t* cmd_words, bool cpl_ready, uint64_t now);

  // Reset of the block and its sequencers: the contents stay, and commands in
  // flight are forgotten (a program leaves its unit erased, an erase does nothing)
  void reset();
  // Sequence numbers, serials and timestamps may start again (reset, format)
  void restart_order();

  // Failure injection for the next erase of a PB
  void fail_erase_of(uint64_t pb) { fail_erase_pbs_.insert(pb); }
  // The next program of a unit fails, whichever client sends it
  void fail_program_at(uint64_t pua) { fail_program_puas_.insert(pua); }
  // Takes back a failure from fail_program_at; false when a program hit it
  bool cancel_program_fail(uint64_t pua) { return fail_program_puas_.erase(pua) != 0; }
  // A programmed unit turns uncorrectable (a retention error). False when the
  // unit holds no completed program.
  bool make_unreadable(uint64_t pua);
  // The whole PB reads uncorrectable until its next erase
  void garble(uint64_t pbn);
  // Rewrites the OOB of a programmed unit in place, as a test that presets
  // state kept in flash does. False when the unit holds no completed program.
  bool set_oob(uint64_t pua, const Oob& oob);
  // Commands that match are held: their completions are not offered until the
  // hold no longer matches them. An empty function holds nothing.
  using Hold = std::function<bool(const FlashCmd& cmd)>;
  void set_hold(Hold hold) { hold_ = std::move(hold); }
  // A completion with an ID that is not outstanding
  void send_unknown_completion();

  // State
  const Pb* pb(uint64_t pbn) const;
  const Unit* unit(uint64_t pua) const;
  const std::map<uint64_t, Pb>& pbs() const { return pbs_; }
  std::set<uint64_t> bad_pbs() const;
  bool erase_failed(uint64_t pbn) const;
  unsigned outstanding() const { return static_cast<unsigned>(outstanding_.size()); }
  bool idle() const { return outstanding_.empty() && !offered_; }
  const Stats& stats() const { return stats_; }
  const std::vector<std::string>& errors() const { return errors_; }
  std::vector<std::string> take_errors();

  // Erases seen since the last call, PB to count
  std::map<uint64_t, unsigned> take_erase_log();

 private:
  struct Pending {
    FlashCmd cmd;
    uint64_t due = 0;
    uint64_t serial = 0;
    unsigned status = kFlashOk;
    Oob read_oob;
  };

  uint64_t random();
  bool chance(double probability);
  unsigned uniform(unsigned low, unsigned high);
  void error(const std::string& text);
  void accept(const FlashCmd& cmd, uint64_t now);
  void accept_program(const FlashCmd& cmd, Pending& pending);
  void accept_erase(const FlashCmd& cmd, Pending& pending);
  void accept_read(const FlashCmd& cmd, Pending& pending);
  void accept_program_dram(const FlashCmd& cmd, Pending& pending);
  void accept_read_dram(const FlashCmd& cmd, Pending& pending);
  void check_erased_unit(const FlashCmd& cmd, Pb& block);
  void check_programmed_read(const FlashCmd& cmd, const Unit* found);
  std::vector<uint32_t> read_pu(uint64_t addr) const;
  void complete(const Pending& pending);
  std::string where(const FlashCmd& cmd) const;

  Config config_;
  uint64_t random_state_;
  HostLookup host_lookup_;
  DramRead dram_read_;
  DramWrite dram_write_;
  std::map<uint64_t, Pb> pbs_;
  std::map<unsigned, Pending> outstanding_;  // by command ID
  uint64_t accepted_ = 0;
  std::set<uint64_t> fail_erase_pbs_;
  std::set<uint64_t> fail_program_puas_;
  Hold hold_;
  bool have_seq_ = false;
  uint64_t last_seq_ = 0;
  bool have_serial_ = false;
  uint64_t last_serial_ = 0;
  uint32_t last_timestamp_ = 0;

  // Completion port
  bool offered_ = false;
  bool offered_unknown_ = false;
  unsigned offered_id_ = 0;
  std::array<uint32_t, kFlashCplWords> offered_words_{};
  bool unknown_due_ = false;
  bool cmd_ready_ = false;
  bool cmd_waiting_ = false;
  std::array<uint32_t, kFlashCmdWords> waiting_words_{};
  uint64_t now_ = 0;

  std::map<uint64_t, unsigned> erase_log_;
  std::vector<std::string> errors_;
  std::vector<std::string> new_errors_;
  Stats stats_;
};

}  // namespace thb

#endif  // THB_FLASH_MODEL_H
