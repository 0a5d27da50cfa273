// Top-level tests of checkpoint images in pool PBs and the record log of the anchor PBs
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "Vthb_top.h"
#include "ckpt_bench.h"
#include "thb_regs.h"
#include "vpi_user.h"

namespace thb::top {

namespace {

using ckpt::CkptBench;
using ckpt::Drive;
using ckpt::hex;
using ckpt::plusarg;

constexpr unsigned kAnchorCount = 4;
constexpr unsigned kWords = (kOobBits + 31) / 32;
constexpr uint64_t kChainEnd = (uint64_t{1} << 30) - 1;
constexpr uint32_t kStatusCfgErr = 1u << 9;
constexpr uint32_t kIrqCfgErr = 1u << 15;
constexpr unsigned kLastRecordUnit = 1022;  // a record needs two erased units

// Fields of thb_ckpt_image_oob_t
struct ImageOob {
  unsigned stream = 0;
  uint32_t timestamp = 0;
  uint64_t generation = 0;
  uint64_t next = 0;
  uint64_t index = 0;
  bool zero = true;  // every bit above index is 0
};

ImageOob image_oob(const Oob& oob) {
  uint32_t words[kWords] = {};
  pack_oob(oob, words, 0);
  ImageOob fields;
  fields.stream = static_cast<unsigned>(get_field(words, 0, 2));
  fields.timestamp = static_cast<uint32_t>(get_field(words, 2, 28));
  fields.generation = get_field(words, 30, 64);
  fields.next = get_field(words, 94, 30);
  fields.index = get_field(words, 124, 30);
  for (unsigned bit = 154; bit < kOobBits && fields.zero; bit += 32) {
    fields.zero = get_field(words, bit, std::min(32u, kOobBits - bit)) == 0;
  }
  return fields;
}

// Fields of thb_ckpt_record_t that the anchor layout added above copy
struct RecordOob {
  ckpt::RecordFields fields;
  uint64_t image_head = 0;
  uint64_t image_pbs = 0;
  unsigned anchor_bad = 0;
  unsigned next_anchor = 0;
  bool next_ready = false;
  bool zero = true;  // every bit above next_ready is 0
};

RecordOob record_oob(const Oob& oob) {
  uint32_t words[kWords] = {};
  pack_oob(oob, words, 0);
  RecordOob record;
  record.fields = ckpt::record_fields(oob);
  record.image_head = get_field(words, 819, 30);
  record.image_pbs = get_field(words, 849, 30);
  record.anchor_bad = static_cast<unsigned>(get_field(words, 879, 4));
  record.next_anchor = static_cast<unsigned>(get_field(words, 883, 2));
  record.next_ready = get_field(words, 885, 1) != 0;
  for (unsigned bit = 886; bit < kOobBits && record.zero; bit += 32) {
    record.zero = get_field(words, bit, std::min(32u, kOobBits - bit)) == 0;
  }
  return record;
}

// The OOB bits of a record copy with its copy bit cleared
std::vector<uint32_t> record_body(const Oob& oob) {
  std::vector<uint32_t> words(kWords, 0);
  pack_oob(oob, words.data(), 0);
  put_field(words.data(), 818, 1, 0);
  return words;
}

// ---------------------------------------------------------------------------
// Model of the anchor log, the image PBs and recovery's search
// ---------------------------------------------------------------------------

// Follows the checkpoint client at the flash port and judges every command by
// the rules of "Record log", "Commit and release" and "Failures" of the
// checkpoint specification, and predicts what recovery must load.
class AnchorLog {
 public:
  explicit AnchorLog(CkptBench& bench);

  // What the search of doc/recovery.rst finds on the flash as it stands
  struct Search {
    bool ok = false;
    std::string why;
    unsigned anchor = 0;
    unsigned unit = 0;
    unsigned write = kUnitsPerPb;  // the anchor's first erased unit
    Oob record;
    std::vector<uint64_t> image;      // PBNs of the record's chain
    std::set<uint64_t> other_images;  // data PBs that recovery must erase
  };
  Search search() const;
  // The generation format goes on above: the largest at the anchor heads plus 512
  uint64_t format_generation() const;

  void format();
  void power_cycle();
  // Recovery with the outcome the search predicts; true when it loaded a record
  bool recover();
  // Checkpoint by command; no release may be left when it ends
  void checkpoint(bool expect_ok = true);
  // With the checkpoint unit idle: every release done, nothing wanted of the log
  void check_idle();

  // State for tests that cut a checkpoint at a chosen point
  uint64_t image_issued() const { return attempt_.active ? attempt_.issued : 0; }
  bool image_in_flight() const;
  bool copy_in_flight(unsigned copy) const;
  bool anchor_erase_in_flight() const;
  int active_anchor() const { return active_; }
  int prepared_anchor() const { return prepared_; }
  unsigned write_point() const { return write_point_; }
  unsigned anchor_bad() const { return bad_mask_; }
  uint64_t commits() const { return commits_; }
  uint64_t anchor_erases() const { return anchor_erases_; }
  uint64_t recoveries() const { return recoveries_; }
  uint64_t release_erases() const { return release_erases_; }
  uint64_t anchor_erase_fails() const { return anchor_erase_fails_; }
  uint64_t last_generation() const { return last_generation_; }
  uint64_t newest_unit(unsigned copy) const { return newest_pua_[copy & 1]; }
  uint64_t anchor_pb(unsigned anchor) const { return pb_count_ + anchor; }
  // Data PBs retired by a failed image program
  const std::set<uint64_t>& retired() const { return retired_; }

 private:
  enum class Want { kNothing, kOpen, kPrepare, kCopy0, kCopy1 };
  struct Attempt {
    bool active = false;
    uint64_t generation = 0;
    std::vector<uint64_t> pbs;
    std::map<uint64_t, uint64_t> next;  // image PB to the next field its units carry
    std::set<uint64_t> unit0_done;      // image PBs whose unit 0 completed
    uint64_t issued = 0;
    uint64_t done = 0;
    bool failed = false;
    bool draining = false;  // failed image program, its attempt not yet ended
    bool copy0_done = false;
    uint32_t timestamp = 0;
    uint64_t start = 0;
    unsigned erased = 0;  // anchors this attempt erased
    Oob copy0;
    uint64_t copy0_pua = 0;
  };
  enum class Kind { kValid, kErased, kUnreadable };

  void command(const FlashCmd& cmd);
  void completion(const FlashCmd& cmd, unsigned status);
  void image_unit(const FlashCmd& cmd);
  void record_copy(const FlashCmd& cmd, unsigned anchor);
  void anchor_erase(unsigned anchor);
  void data_erase(uint64_t pb);
  void move_on();
  void prepare();
  void want_copy(Want copy);
  int candidate() const;
  void commit(const FlashCmd& cmd);
  void hold_image();
  void fail_attempt(const std::string& why);
  void check_unwritten();
  void check_record(const Oob& oob, unsigned copy, const std::string& what);
  std::string wanted() const;
  Kind kind(uint64_t pua, Oob* oob) const;
  bool copying() const { return attempt_.active && attempt_.issued != 0 && !attempt_.failed; }

  CkptBench& bench_;
  uint64_t pb_count_ = 0;
  uint64_t units_ = 0;
  unsigned image_pbs_ = 0;

  // Log state
  int active_ = -1;
  unsigned write_point_ = 0;
  int home_ = -1;
  int prepared_ = -1;
  bool leave_ = true;
  unsigned bad_mask_ = 0;
  Want want_ = Want::kNothing;
  unsigned want_anchor_ = 0;
  unsigned want_unit_ = 0;
  uint64_t last_generation_ = 0;
  bool generation_known_ = false;
  // Since the last reset: generations of attempts that programmed no image
  // unit, and the failed attempts the model saw end
  uint64_t unwritten_ = 0;
  uint64_t failures_ = 0;
  std::vector<uint64_t> held_;
  uint64_t newest_pua_[2] = {0, 0};
  Attempt attempt_;

  // Erases the model waits for: replaced images, failed attempts, recovery
  std::set<uint64_t> releases_;
  std::set<uint64_t> recovery_erases_;
  std::set<uint64_t> retired_;
  std::set<uint64_t> format_erases_;
  std::set<unsigned> format_ids_;  // the format's commands still in flight
  bool formatting_ = false;
  bool recovering_ = false;
  std::vector<uint64_t> recovery_image_;
  uint64_t recovery_reads_ = 0;
  std::map<unsigned, FlashCmd> inflight_;

  uint64_t commits_ = 0;
  uint64_t anchor_erases_ = 0;
  uint64_t recoveries_ = 0;
  uint64_t release_erases_ = 0;
  uint64_t anchor_erase_fails_ = 0;
};

AnchorLog::AnchorLog(CkptBench& bench)
    : bench_(bench),
      pb_count_(bench.drive.pb_count),
      units_(bench.image.size()),
      image_pbs_(static_cast<unsigned>((bench.image.size() + 1023) >> 10)) {
  bench_.on_command = [this](const FlashCmd& cmd) { command(cmd); };
  bench_.on_completion = [this](const FlashCmd& cmd, unsigned status, const uint32_t*) {
    completion(cmd, status);
  };
}

bool AnchorLog::image_in_flight() const {
  for (const auto& [id, cmd] : inflight_) {
    if ((id >> 6) == ckpt::kClientCkpt && cmd.op == kFlashProgramDram &&
        (cmd.pua >> 10) < pb_count_) {
      return true;
    }
  }
  return false;
}

bool AnchorLog::copy_in_flight(unsigned copy) const {
  for (const auto& [id, cmd] : inflight_) {
    if ((id >> 6) == ckpt::kClientCkpt && cmd.op == kFlashProgramDram &&
        (cmd.pua >> 10) >= pb_count_ && record_oob(cmd.oob).fields.copy == copy) {
      return true;
    }
  }
  return false;
}

bool AnchorLog::anchor_erase_in_flight() const {
  for (const auto& [id, cmd] : inflight_) {
    if ((id >> 6) == ckpt::kClientCkpt && cmd.op == kFlashErase && (cmd.pua >> 10) >= pb_count_) {
      return true;
    }
  }
  return false;
}

std::string AnchorLog::wanted() const {
  switch (want_) {
    case Want::kOpen:
      return "the opening of anchor " + std::to_string(want_anchor_);
    case Want::kPrepare:
      return "the preparation of anchor " + std::to_string(want_anchor_);
    case Want::kCopy0:
    case Want::kCopy1:
      return "copy " + std::to_string(want_ == Want::kCopy1) + " at anchor " +
             std::to_string(want_anchor_) + " unit " + std::to_string(want_unit_);
    default:
      return "no anchor command";
  }
}

void AnchorLog::command(const FlashCmd& cmd) {
  inflight_[cmd.id] = cmd;
  const unsigned client = cmd.id >> 6;
  const uint64_t pb = cmd.pua >> 10;
  const bool anchor = pb >= pb_count_ && pb < pb_count_ + kAnchorCount;

  // The write path stays quiet while an image is copied
  if (copying() && ((client == ckpt::kClientPacker && cmd.op == kFlashProgram) ||
                    (client == ckpt::kClientGc && cmd.op == kFlashErase))) {
    bench_.fail("client " + std::to_string(client) + " op " + std::to_string(cmd.op) + " at " +
                sys::place(cmd.pua, 0) + " while the image of generation " +
                std::to_string(attempt_.generation) + " is copied");
  }

  // The attempt ends once the programs sent before the failure have completed,
  // and only then do the write path and the release move
  if ((client == ckpt::kClientPacker && cmd.op == kFlashProgram) ||
      (client == ckpt::kClientGc && cmd.op == kFlashErase) ||
      (client == ckpt::kClientCkpt && cmd.op == kFlashErase && !anchor)) {
    attempt_.draining = false;
  }
  if (client != ckpt::kClientCkpt) {
    if (anchor) {
      bench_.fail("client " + std::to_string(client) + " op " + std::to_string(cmd.op) +
                  " at anchor PB " + std::to_string(pb));
    }
    return;
  }
  const std::string what = "checkpoint client op " + std::to_string(cmd.op) + " at PB " +
                           std::to_string(pb) + " unit " + std::to_string(cmd.pua & 1023);

  // Format reads the anchor heads, then erases every PB once
  if (formatting_) {
    format_ids_.insert(cmd.id);
    if (cmd.op == kFlashReadOob && anchor && format_erases_.empty()) return;
    if (cmd.op == kFlashErase && format_erases_.insert(pb).second) {
      if (format_erases_.size() == pb_count_ + kAnchorCount) formatting_ = false;
      return;
    }
    bench_.fail(what + " during the format");
    return;
  }
  switch (cmd.op) {
    case kFlashProgramDram:
      if (anchor) {
        record_copy(cmd, static_cast<unsigned>(pb - pb_count_));
      } else if (pb < pb_count_) {
        image_unit(cmd);
      } else {
        bench_.fail(what + ": past the anchor PBs");
      }
      return;
    case kFlashErase:
      if (anchor) {
        anchor_erase(static_cast<unsigned>(pb - pb_count_));
      } else {
        data_erase(pb);
      }
      return;
    case kFlashReadDram: {
      if (!recovering_) {
        bench_.fail(what + ": image read outside recovery");
        return;
      }
      const uint64_t unit = recovery_reads_++;
      const uint64_t index = unit >> 10;
      const bool known = unit < units_ && index < recovery_image_.size();
      const uint64_t want = known ? (recovery_image_[index] << 10) | (unit & 1023) : 0;
      if (!known || cmd.pua != want || cmd.dram_addr != bench_.image[unit]) {
        bench_.fail(what + ": image read " + std::to_string(unit) + " to DRAM " +
                    hex(cmd.dram_addr) + ", want " +
                    (known ? sys::place(want, 0) + " to " + hex(bench_.image[unit])
                           : std::string("no read")));
      }
      return;
    }
    case kFlashReadOob:
      if (!recovering_) bench_.fail(what + ": OOB read outside recovery and format");
      return;
    default:
      bench_.fail(what + ": not a command of the checkpoint client");
      return;
  }
}

void AnchorLog::image_unit(const FlashCmd& cmd) {
  const uint64_t pb = cmd.pua >> 10;
  const ImageOob fields = image_oob(cmd.oob);
  if (recovering_ && !attempt_.active && fields.generation != last_generation_ + 1) {
    bench_.fail("image program at " + sys::place(cmd.pua, 0) + " during recovery");
    return;
  }
  const bool straggler =
      attempt_.active && attempt_.failed && fields.generation == attempt_.generation;
  if (straggler && !attempt_.draining) {
    bench_.fail("image program at " + sys::place(cmd.pua, 0) + " of generation " +
                std::to_string(fields.generation) + " after its failed attempt ended");
  }
  if (!straggler && (!attempt_.active || attempt_.failed)) {
    // A new attempt starts with image unit 0
    attempt_ = Attempt{};
    attempt_.active = true;
    attempt_.generation = fields.generation;
    attempt_.timestamp = fields.timestamp;
    attempt_.start = bench_.now();
    // An attempt that fails before its first image program, for want of a PB
    // or on its flush, uses its generation up (doc/checkpoint.rst,
    // "Generations"), which CKPT_FAILS must account for
    if (generation_known_ && fields.generation <= last_generation_) {
      bench_.fail("image of generation " + std::to_string(fields.generation) + ", want " +
                  std::to_string(last_generation_ + 1) + " or more");
    } else if (generation_known_) {
      unwritten_ += fields.generation - last_generation_ - 1;
    }
    last_generation_ = fields.generation;
    generation_known_ = true;
    want_ = Want::kNothing;

    // Quiet point: nothing of the write path in flight
    for (const auto& [id, other] : inflight_) {
      const unsigned client = id >> 6;
      if ((client == ckpt::kClientPacker && other.op == kFlashProgram) ||
          (client == ckpt::kClientGc && other.op == kFlashErase)) {
        bench_.fail("the copy of generation " + std::to_string(fields.generation) +
                    " starts with client " + std::to_string(client) + " op " +
                    std::to_string(other.op) + " in flight at " + sys::place(other.pua, 0));
        break;
      }
    }
  }
  const uint64_t unit = attempt_.issued++;
  const uint64_t index = unit >> 10;
  const std::string what = "image unit " + std::to_string(unit) + " of generation " +
                           std::to_string(attempt_.generation) + " at " + sys::place(cmd.pua, 0);
  if (unit >= units_) {
    bench_.fail(what + ": the image has " + std::to_string(units_) + " units");
    return;
  }
  if ((cmd.pua & 1023) != (unit & 1023)) {
    bench_.fail(what + ": want unit " + std::to_string(unit & 1023) + " of its PB");
  }
  if ((unit & 1023) == 0) {
    // A new image PB: never one of the held image, nor of this attempt
    if (std::find(held_.begin(), held_.end(), pb) != held_.end() ||
        std::find(attempt_.pbs.begin(), attempt_.pbs.end(), pb) != attempt_.pbs.end()) {
      bench_.fail(what + ": PB " + std::to_string(pb) + " already holds an image");
    }
    if (index > 0) {
      auto named = attempt_.next.find(attempt_.pbs[index - 1]);
      if (named != attempt_.next.end() && named->second != pb) {
        bench_.fail(what + ": image PB " + std::to_string(index - 1) + " names PB " +
                    std::to_string(named->second) + " as the next");
      }
    }
    attempt_.pbs.push_back(pb);
  } else if (index >= attempt_.pbs.size() || attempt_.pbs[index] != pb) {
    bench_.fail(what + ": not in image PB " + std::to_string(index));
  } else if (attempt_.unit0_done.count(pb) == 0) {
    bench_.fail(what + ": issued before unit 0 of its PB completed");
  }
  if (cmd.dram_addr != bench_.image[unit]) {
    bench_.fail(what + ": from DRAM " + hex(cmd.dram_addr) + ", want " + hex(bench_.image[unit]));
  }

  // OOB: stream, generation, quiet point, index and the chain
  const bool last = index + 1 == image_pbs_;
  if (fields.stream != ckpt::kStreamCkpt || fields.generation != attempt_.generation ||
      fields.timestamp != attempt_.timestamp || fields.index != index || !fields.zero ||
      (last && fields.next != kChainEnd)) {
    bench_.fail(what + ": OOB stream " + std::to_string(fields.stream) + " generation " +
                std::to_string(fields.generation) + " timestamp " +
                std::to_string(fields.timestamp) + " index " + std::to_string(fields.index) +
                " next " + hex(fields.next) + (fields.zero ? "" : ", other bits set"));
  }
  if (!last) {
    auto [known, fresh] = attempt_.next.emplace(pb, fields.next);
    if (!fresh && known->second != fields.next) {
      bench_.fail(what + ": next " + hex(fields.next) + ", earlier units of the PB carry " +
                  hex(known->second));
    }
  }
  if (cmd.host_tag != std::array<unsigned, 8>{}) bench_.fail(what + ": host tags set");
}

// The first anchor after A in the order 0, 1, 2, 3, 0, ... that is neither bad nor home
int AnchorLog::candidate() const {
  const unsigned from = active_ < 0 ? kAnchorCount - 1 : static_cast<unsigned>(active_);
  for (unsigned step = 1; step <= kAnchorCount; ++step) {
    const unsigned anchor = (from + step) % kAnchorCount;
    if (((bad_mask_ >> anchor) & 1) == 0 && static_cast<int>(anchor) != home_) {
      return static_cast<int>(anchor);
    }
  }
  return -1;
}

void AnchorLog::want_copy(Want copy) {
  want_ = copy;
  want_anchor_ = static_cast<unsigned>(active_);
  want_unit_ = write_point_;
}

// Step 1: leave a full anchor, for the prepared one or a newly opened one
void AnchorLog::move_on() {
  if (!leave_ && write_point_ <= kLastRecordUnit) {
    prepare();
    return;
  }
  if (prepared_ >= 0) {
    active_ = prepared_;
    prepared_ = -1;
    write_point_ = 0;
    leave_ = false;
    prepare();
    return;
  }
  const int anchor = candidate();
  if (anchor < 0) {
    fail_attempt("no anchor left to open");
  } else if (attempt_.erased == 3) {
    fail_attempt("a fourth anchor erase would be needed");
  } else {
    want_ = Want::kOpen;
    want_anchor_ = static_cast<unsigned>(anchor);
  }
}

// Step 2: from unit 512 on, an anchor is prepared for the log to move to
void AnchorLog::prepare() {
  if (write_point_ >= 512 && prepared_ < 0 && attempt_.erased < 3) {
    const int anchor = candidate();
    if (anchor >= 0) {
      want_ = Want::kPrepare;
      want_anchor_ = static_cast<unsigned>(anchor);
      return;
    }
  }
  want_copy(Want::kCopy0);
}

void AnchorLog::hold_image() {
  for (uint64_t pb : held_) releases_.insert(pb);
  held_ = attempt_.pbs;
}

void AnchorLog::fail_attempt(const std::string& why) {
  bench_.report("generation " + std::to_string(attempt_.generation) + " fails: " + why);
  ++failures_;
  attempt_.failed = true;
  want_ = Want::kNothing;

  // With copy 0 on the flash the attempt's image is held in place of the previous one
  if (attempt_.copy0_done) {
    hold_image();
    return;
  }
  for (uint64_t pb : attempt_.pbs) {
    if (retired_.count(pb) == 0) releases_.insert(pb);
  }
}

void AnchorLog::anchor_erase(unsigned anchor) {
  const std::string what = "erase of anchor " + std::to_string(anchor);
  if ((want_ != Want::kOpen && want_ != Want::kPrepare) || want_anchor_ != anchor) {
    bench_.fail(what + ", want " + wanted() + " (active " + std::to_string(active_) +
                ", write point " + std::to_string(write_point_) + ", home " +
                std::to_string(home_) + ", prepared " + std::to_string(prepared_) + ", bad " +
                hex(bad_mask_) + ")");
  }
  if (static_cast<int>(anchor) == home_) bench_.fail(what + ", which holds the newest record");
  ++attempt_.erased;
}

void AnchorLog::record_copy(const FlashCmd& cmd, unsigned anchor) {
  const unsigned unit = static_cast<unsigned>(cmd.pua & 1023);
  const unsigned copy = record_oob(cmd.oob).fields.copy;
  const std::string what = "record copy " + std::to_string(copy) + " of generation " +
                           std::to_string(cmd.oob.seq) + " at anchor " + std::to_string(anchor) +
                           " unit " + std::to_string(unit);
  const Want want = copy == 0 ? Want::kCopy0 : Want::kCopy1;
  if (want_ != want || want_anchor_ != anchor || want_unit_ != unit) {
    bench_.fail(what + ", want " + wanted());
  }
  want_ = Want::kNothing;
  check_record(cmd.oob, copy, what);
  if (cmd.dram_addr != bench_.env.drive_config().ckpt_base) {
    bench_.fail(what + ": from DRAM " + hex(cmd.dram_addr) + ", want CKPT_BASE");
  }
  if (copy == 1 && record_body(cmd.oob) != record_body(attempt_.copy0)) {
    bench_.fail(what + ": differs from copy 0 in more than the copy bit");
  }
  if (copy != 0) return;
  attempt_.copy0 = cmd.oob;
  attempt_.copy0_pua = cmd.pua;

  // The image on the flash against DRAM and the map model
  std::vector<uint64_t> puas;
  for (uint64_t u = 0; u < units_ && (u >> 10) < attempt_.pbs.size(); ++u) {
    puas.push_back((attempt_.pbs[u >> 10] << 10) | (u & 1023));
  }
  unsigned reported = 0;
  for (uint64_t u = 0; u < puas.size() && reported < 2; ++u) {
    const FlashModel::Unit* stored = bench_.flash.unit(puas[u]);
    if (stored == nullptr || !stored->from_dram || stored->data.size() != kPuBytes / 4) {
      bench_.fail(what + ": image unit " + std::to_string(u) + " is not on the flash");
      ++reported;
      continue;
    }
    for (unsigned i = 0; i < kPuBytes / 4; ++i) {
      const uint64_t addr = bench_.image[u] + 4 * uint64_t{i};
      if (stored->data[i] != bench_.env.dram().read_word(addr)) {
        bench_.fail(what + ": image unit " + std::to_string(u) + " holds " + hex(stored->data[i]) +
                    " for DRAM " + hex(addr) + ", which holds " +
                    hex(bench_.env.dram().read_word(addr)));
        ++reported;
        break;
      }
    }
  }
}

void AnchorLog::check_record(const Oob& oob, unsigned copy, const std::string& what) {
  const RecordOob record = record_oob(oob);
  const ckpt::RecordFields& fields = record.fields;
  std::string faults;
  auto expect = [&faults](bool condition, const std::string& text) {
    if (!condition) faults += (faults.empty() ? "" : ", ") + text;
  };
  expect(fields.stream == ckpt::kStreamCkpt, "stream " + std::to_string(fields.stream));
  expect(fields.magic == ckpt::kCkptMagic, "magic " + hex(fields.magic));
  expect(fields.generation == attempt_.generation,
         "generation " + std::to_string(fields.generation) + " over an image of " +
             std::to_string(attempt_.generation));
  expect(fields.timestamp == attempt_.timestamp,
         "timestamp " + std::to_string(fields.timestamp) + ", the image has " +
             std::to_string(attempt_.timestamp));
  expect(fields.units == units_, "units " + std::to_string(fields.units) + ", want " +
                                     std::to_string(units_));
  expect(record.image_pbs == image_pbs_, "image_pbs " + std::to_string(record.image_pbs) +
                                             ", want " + std::to_string(image_pbs_));
  expect(!attempt_.pbs.empty() && record.image_head == attempt_.pbs[0],
         "image_head " + std::to_string(record.image_head) + ", the image starts in PB " +
             std::to_string(attempt_.pbs.empty() ? 0 : attempt_.pbs[0]));
  expect(record.anchor_bad == bad_mask_, "anchor_bad " + hex(record.anchor_bad) + ", want " +
                                             hex(bad_mask_));
  const bool ready = prepared_ >= 0;
  expect(record.next_ready == ready &&
             record.next_anchor == (ready ? static_cast<unsigned>(prepared_) : 0),
         "next " + std::to_string(record.next_ready) + "/" + std::to_string(record.next_anchor) +
             ", want " + (ready ? "anchor " + std::to_string(prepared_) : std::string("none")));
  expect(fields.copy == copy, "copy " + std::to_string(fields.copy));
  expect(record.zero, "bits above next_ready set");
  const std::optional<uint32_t> highest = bench_.max_data_seq();
  expect(!highest || ckpt::seq_before(*highest, static_cast<uint32_t>(fields.seq_next)),
         "seq_next " + std::to_string(fields.seq_next) + " not above the programmed seq " +
             std::to_string(highest.value_or(0)));
  for (unsigned s = 0; s < ckpt::kStreams; ++s) {
    const uint64_t serial_next = fields.serial_next[s];
    expect((serial_next >> (ckpt::kSerialBits - 2)) == s,
           "serial_next[" + std::to_string(s) + "] " + hex(serial_next));
    if (!fields.start[s].valid) continue;
    expect((fields.start[s].serial >> (ckpt::kSerialBits - 2)) == s &&
               fields.start[s].serial < serial_next,
           "start[" + std::to_string(s) + "] serial " + hex(fields.start[s].serial));
  }
  if (!faults.empty()) bench_.fail(what + ": " + faults);
}

void AnchorLog::data_erase(uint64_t pb) {
  if (recovery_erases_.erase(pb) != 0) return;
  if (releases_.erase(pb) != 0) {
    ++release_erases_;
    return;
  }

  // A PB granted to a failed attempt before anything was programmed into it
  const FlashModel::Pb* block = bench_.flash.pb(pb);
  if (attempt_.failed && !attempt_.copy0_done && (block == nullptr || block->units.empty())) {
    return;
  }

  // A victim GC set aside, which the bench checks as a GC erase
  if (block != nullptr) {
    for (const auto& [index, unit] : block->units) {
      if (unit.state == FlashModel::UnitState::kProgrammed && unit.oob.stream != ckpt::kStreamCkpt) return;
    }
  }
  bench_.fail("checkpoint client erase of data PB " + std::to_string(pb) +
              ", which holds no image replaced, of a failed attempt or found by recovery");
}

void AnchorLog::completion(const FlashCmd& cmd, unsigned status) {
  inflight_.erase(cmd.id);
  if ((cmd.id >> 6) != ckpt::kClientCkpt || format_ids_.erase(cmd.id) != 0) return;
  const uint64_t pb = cmd.pua >> 10;
  const bool anchor = pb >= pb_count_ && pb < pb_count_ + kAnchorCount;

  if (cmd.op == kFlashErase && anchor) {
    const unsigned number = static_cast<unsigned>(pb - pb_count_);
    const bool opening = want_ != Want::kPrepare;
    ++anchor_erases_;
    if (status != kFlashOk) {
      ++anchor_erase_fails_;
      bad_mask_ |= 1u << number;
      if (opening) {
        move_on();
      } else {
        prepare();
      }
      return;
    }
    if (opening) {
      active_ = static_cast<int>(number);
      write_point_ = 0;
      leave_ = false;
      want_copy(Want::kCopy0);
    } else {
      prepared_ = static_cast<int>(number);
      want_copy(Want::kCopy0);
    }
    return;
  }
  if (cmd.op != kFlashProgramDram || !attempt_.active) return;

  if (!anchor) {
    if (status != kFlashOk) {
      retired_.insert(pb);
      releases_.erase(pb);
      if (!attempt_.failed) {
        fail_attempt("image program at " + sys::place(cmd.pua, 0) + " failed");
        attempt_.draining = true;
      }
      return;
    }
    if ((cmd.pua & 1023) == 0) attempt_.unit0_done.insert(pb);
    if (attempt_.failed) return;
    if (++attempt_.done == units_) move_on();
    return;
  }

  // Record copies
  const unsigned unit = static_cast<unsigned>(cmd.pua & 1023);
  const unsigned copy = record_oob(cmd.oob).fields.copy;
  write_point_ = unit + 1;
  if (copy == 0) {
    if (status == kFlashOk) {
      attempt_.copy0_done = true;
      want_copy(Want::kCopy1);
    } else if (write_point_ > kLastRecordUnit) {
      move_on();
    } else {
      want_copy(Want::kCopy0);
    }
    return;
  }
  if (status == kFlashOk) {
    commit(cmd);
  } else if (write_point_ > kLastRecordUnit + 1) {
    attempt_.copy0_done = false;
    move_on();
  } else {
    want_copy(Want::kCopy1);
  }
}

void AnchorLog::commit(const FlashCmd& cmd) {
  ++commits_;
  home_ = active_;
  hold_image();
  newest_pua_[0] = attempt_.copy0_pua;
  newest_pua_[1] = cmd.pua;
  attempt_ = Attempt{};
}

// ---------------------------------------------------------------------------
// Recovery's search, from doc/recovery.rst ("Commit record" and "Image")
// ---------------------------------------------------------------------------

// Every unit of a PB reads uncorrectable after a cut or failed erase
bool unreadable_pb(const FlashModel& flash, uint64_t pb) {
  const FlashModel::Pb* block = flash.pb(pb);
  return (block != nullptr && block->garbled) || flash.erase_failed(pb);
}

AnchorLog::Kind AnchorLog::kind(uint64_t pua, Oob* oob) const {
  if (unreadable_pb(bench_.flash, pua >> 10)) return Kind::kUnreadable;
  const FlashModel::Unit* unit = bench_.flash.unit(pua);
  if (unit == nullptr) return Kind::kErased;
  if (unit->state != FlashModel::UnitState::kProgrammed || unit->unreadable) return Kind::kUnreadable;
  const RecordOob record = record_oob(unit->oob);
  if (unit->oob.stream != ckpt::kStreamCkpt || record.fields.magic != ckpt::kCkptMagic ||
      record.fields.units != units_ || record.image_pbs != image_pbs_) {
    return Kind::kUnreadable;
  }
  if (oob != nullptr) *oob = unit->oob;
  return Kind::kValid;
}

uint64_t AnchorLog::format_generation() const {
  uint64_t largest = 0;
  bool found = false;
  for (unsigned a = 0; a < kAnchorCount; ++a) {
    if (unreadable_pb(bench_.flash, anchor_pb(a))) continue;
    for (unsigned u = 0; u < kUnitsPerPb; ++u) {
      const FlashModel::Unit* unit = bench_.flash.unit((anchor_pb(a) << 10) | u);
      if (unit == nullptr) break;
      if (unit->state != FlashModel::UnitState::kProgrammed || unit->unreadable) continue;
      if (unit->oob.stream == ckpt::kStreamCkpt && record_oob(unit->oob).fields.magic == ckpt::kCkptMagic) {
        largest = std::max<uint64_t>(largest, unit->oob.seq);
        found = true;
        break;
      }
    }
  }
  return found ? largest + 512 : 0;
}

AnchorLog::Search AnchorLog::search() const {
  Search found;
  enum class Head { kUsed, kEmpty, kSuspect };
  std::array<Head, kAnchorCount> heads{};
  std::array<uint64_t, kAnchorCount> first{};
  for (unsigned a = 0; a < kAnchorCount; ++a) {
    unsigned unreadable = 0;
    heads[a] = Head::kSuspect;
    for (unsigned u = 0; u < kUnitsPerPb; ++u) {
      Oob oob;
      const Kind read = kind((anchor_pb(a) << 10) | u, &oob);
      if (read == Kind::kValid) {
        heads[a] = Head::kUsed;
        first[a] = oob.seq;
        break;
      }
      if (read == Kind::kErased) {
        heads[a] = unreadable <= 1 ? Head::kEmpty : Head::kSuspect;
        break;
      }
      ++unreadable;
    }
  }
  int active = -1;
  for (unsigned a = 0; a < kAnchorCount; ++a) {
    if (heads[a] == Head::kUsed &&
        (active < 0 || first[a] > first[static_cast<unsigned>(active)])) {
      active = static_cast<int>(a);
    }
  }
  if (active < 0) {
    found.why = "no anchor holds a valid record";
    return found;
  }
  found.anchor = static_cast<unsigned>(active);

  // The walk of the active anchor up to its first erased unit
  std::vector<std::pair<unsigned, Kind>> walk;
  std::map<unsigned, uint64_t> generations;
  uint64_t best = 0;
  bool have = false;
  for (unsigned u = 0; u < kUnitsPerPb; ++u) {
    Oob oob;
    const Kind read = kind((anchor_pb(found.anchor) << 10) | u, &oob);
    if (read == Kind::kErased) {
      found.write = u;
      break;
    }
    walk.push_back({u, read});
    if (read != Kind::kValid) continue;
    generations[u] = oob.seq;
    if (!have || oob.seq > best) {
      best = oob.seq;
      have = true;
      found.record = oob;
      found.unit = u;
    }
  }
  unsigned last_valid = 0;
  for (const auto& [u, generation] : generations) {
    if (generation == best) last_valid = u;
  }
  unsigned behind = 0;
  for (const auto& [u, read] : walk) behind += u > last_valid && read == Kind::kUnreadable;
  if (behind >= 2) {
    found.why = std::to_string(behind) + " unreadable units after the newest record in anchor " +
                std::to_string(found.anchor);
    return found;
  }
  const RecordOob record = record_oob(found.record);
  if (record.next_ready && heads[record.next_anchor] == Head::kSuspect &&
      ((record.anchor_bad >> record.next_anchor) & 1) == 0) {
    found.why = "the prepared anchor " + std::to_string(record.next_anchor) + " is suspect";
    return found;
  }

  // The image chain
  uint64_t pb = record.image_head;
  for (unsigned k = 0; k < image_pbs_; ++k) {
    if (pb >= pb_count_) {
      found.why = "image PB " + std::to_string(k) + " is PB " + std::to_string(pb);
      return found;
    }
    found.image.push_back(pb);
    uint64_t next = kChainEnd;
    for (uint64_t u = uint64_t{k} << 10; u < units_ && u < (uint64_t{k} + 1) << 10; ++u) {
      const FlashModel::Unit* unit =
          unreadable_pb(bench_.flash, pb) ? nullptr : bench_.flash.unit((pb << 10) | (u & 1023));
      const ImageOob fields = unit == nullptr ? ImageOob{} : image_oob(unit->oob);
      if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed ||
          unit->unreadable || fields.stream != ckpt::kStreamCkpt || fields.generation != best ||
          fields.index != k) {
        found.why = "image unit " + std::to_string(u) + " of generation " + std::to_string(best) +
                    " in PB " + std::to_string(pb) + " does not read back";
        return found;
      }
      next = fields.next;
    }
    if (k + 1 == image_pbs_ && next != kChainEnd) {
      found.why = "the last image PB names a next PB";
      return found;
    }
    pb = next;
  }

  // Image PBs of other generations, which recovery erases
  for (uint64_t data = 0; data < pb_count_; ++data) {
    if (std::find(found.image.begin(), found.image.end(), data) != found.image.end()) continue;
    if (unreadable_pb(bench_.flash, data)) continue;
    for (unsigned u = 0; u < kUnitsPerPb; ++u) {
      const FlashModel::Unit* unit = bench_.flash.unit((data << 10) | u);
      if (unit == nullptr) break;
      if (unit->state != FlashModel::UnitState::kProgrammed || unit->unreadable) continue;
      if (unit->oob.stream == ckpt::kStreamCkpt && unit->oob.seq != best) {
        found.other_images.insert(data);
      }
      break;
    }
  }
  found.ok = true;
  return found;
}

void AnchorLog::format() {
  const uint64_t base = format_generation();
  formatting_ = true;
  format_erases_.clear();
  format_ids_.clear();
  active_ = kAnchorCount - 1;
  write_point_ = 0;
  home_ = -1;
  prepared_ = -1;
  leave_ = true;
  bad_mask_ = 0;
  want_ = Want::kNothing;
  held_.clear();
  attempt_ = Attempt{};
  releases_.clear();
  recovery_erases_.clear();
  last_generation_ = base;
  generation_known_ = true;
  bench_.format();
  const uint64_t start = bench_.now();
  while (bench_.read_reg(THB_REG_STATUS) & ckpt::kStatusCkptBusy) {
    if (bench_.now() - start > 2000000) {
      bench_.fail("the checkpoint after the format still runs 2,000,000 cycles on");
      break;
    }
    bench_.tick(64);
  }
  bench_.check(!formatting_, "format erased " + std::to_string(format_erases_.size()) +
                                 " distinct PBs, want " + std::to_string(pb_count_ + kAnchorCount));
  formatting_ = false;
  const uint32_t free_pbs = bench_.read_reg(THB_REG_FREE_PBS);
  bench_.check(free_pbs + image_pbs_ == pb_count_,
               "FREE_PBS " + std::to_string(free_pbs) + " with the first image held, want " +
                   std::to_string(pb_count_ - image_pbs_));
  bench_.check(bench_.generation() == base + 1,
               "the checkpoint after the format has generation " +
                   std::to_string(bench_.generation()) + ", want " + std::to_string(base + 1));
}

// Every generation skipped by the images is a failed checkpoint that
// CKPT_FAILS counts beside those the model saw. The register is read only when
// a generation was skipped, so the other tests keep their timing. A failed
// image program whose attempt is still draining may not be counted yet.
void AnchorLog::check_unwritten() {
  if (unwritten_ == 0) return;
  const uint64_t fails = bench_.read_reg(ckpt::kRegCkptFails);
  const uint64_t seen = failures_ - (attempt_.draining ? 1 : 0);
  bench_.report(std::to_string(unwritten_) + " generations without an image unit, CKPT_FAILS " +
                std::to_string(fails) + " with " + std::to_string(seen) + " failures seen");
  if (fails < unwritten_ + seen) {
    bench_.fail(std::to_string(unwritten_) + " generations were skipped by the images, but " +
                "CKPT_FAILS is " + std::to_string(fails) + " with " + std::to_string(seen) +
                " failed attempts that programmed image units");
  }
}

void AnchorLog::power_cycle() {
  check_unwritten();
  unwritten_ = 0;
  failures_ = 0;
  bench_.power_cycle();
  inflight_.clear();
  attempt_ = Attempt{};
  want_ = Want::kNothing;
  releases_.clear();
  generation_known_ = false;
}

bool AnchorLog::recover() {
  const Search found = search();
  bench_.report(found.ok ? "the search finds generation " + std::to_string(found.record.seq) +
                               " at anchor " + std::to_string(found.anchor) + " unit " +
                               std::to_string(found.unit) + ", " +
                               std::to_string(found.other_images.size()) +
                               " other image PBs to erase"
                         : "the search must fail: " + found.why);
  recovering_ = true;
  recovery_reads_ = 0;
  recovery_image_ = found.image;
  recovery_erases_ = found.other_images;
  if (found.ok) {
    // The log goes on in the anchor of the record, at its first erased unit
    const RecordOob record = record_oob(found.record);
    active_ = static_cast<int>(found.anchor);
    home_ = active_;
    write_point_ = found.write;
    prepared_ = record.next_ready ? static_cast<int>(record.next_anchor) : -1;
    leave_ = false;
    bad_mask_ = record.anchor_bad;
    held_ = found.image;
    last_generation_ = found.record.seq;
    generation_known_ = true;
  }
  bench_.recover(found.ok);
  recovering_ = false;
  if (found.ok) {
    ++recoveries_;
    bench_.check(recovery_reads_ == units_, "recovery read " + std::to_string(recovery_reads_) +
                                                " image units, want " + std::to_string(units_));
    if (!recovery_erases_.empty()) {
      bench_.fail("recovery did not erase " + std::to_string(recovery_erases_.size()) +
                  " image PBs of other generations, PB " +
                  std::to_string(*recovery_erases_.begin()) + " first");
    }
  } else {
    bench_.check(recovery_reads_ == 0 || !found.image.empty(),
                 "recovery read the image although no record may be loaded");
  }
  recovery_erases_.clear();
  return found.ok;
}

// STATUS.CKPT_BUSY falls only after the release has been handed to the block
// table, so no release erase may be left then
void AnchorLog::checkpoint(bool expect_ok) {
  bench_.checkpoint(expect_ok);
  bench_.check(releases_.empty(), std::to_string(releases_.size()) +
                                      " image PBs not erased when the checkpoint ended, PB " +
                                      std::to_string(releases_.empty() ? 0 : *releases_.begin()) +
                                      " first");
}

void AnchorLog::check_idle() {
  check_unwritten();
  bench_.check(releases_.empty(), std::to_string(releases_.size()) +
                                      " image PBs not erased with the checkpoint unit idle");
  bench_.check(want_ == Want::kNothing, "the log still waits for " + wanted());

  // Exactly the held image's PBs are image PBs in the block table
  bench_.flush();
  const uint64_t base = bench_.env.drive_config().block_base;
  for (uint64_t pb = 0; pb < pb_count_; ++pb) {
    const unsigned state = (bench_.env.dram().read_word(base + 32 * pb + 4) >> 16) & 7;
    const bool held = std::find(held_.begin(), held_.end(), pb) != held_.end();
    if ((state == 6) != held) {
      bench_.fail("block table entry of PB " + std::to_string(pb) + " in state " +
                  std::to_string(state) + (held ? ", an image PB of the newest record"
                                                : ", no image PB of the newest record"));
    }
  }
}

// ---------------------------------------------------------------------------
// Settings and helpers
// ---------------------------------------------------------------------------

// 8 LBs, a 64 KiB heap and 12 PBs: an image of 19 units in one PB
Drive anchor_drive() {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 12;
  drive.ckpt_on = true;
  drive.heap_size = 0x10000;
  drive.reserve = 2;
  drive.gc_threshold = 5;
  drive.watchdog = 200000;
  drive.max_cycles = 20000000;
  return drive;
}

unsigned image_pbs_of(const CkptBench& bench) {
  return static_cast<unsigned>((bench.image.size() + 1023) >> 10);
}

// Writes to the first two LBs, a quarter of them to 32 hot LPNs
void some_writes(CkptBench& bench, unsigned count) {
  for (unsigned i = 0; i < count; ++i) {
    const uint32_t lbn = static_cast<uint32_t>(bench.env.random() % 2);
    const unsigned p = bench.env.chance(0.25) ? static_cast<unsigned>(bench.env.random() % 32)
                                              : static_cast<unsigned>(bench.env.random() % 1024);
    bench.write(lpn_of(lbn, p));
  }
  bench.drain();
}

// A power cycle, recovery as the search predicts, and when it loaded a record
// the answered writes and the three invariants
bool power_cycle_and_recover(CkptBench& bench, AnchorLog& log) {
  log.power_cycle();
  const bool loaded = log.recover();
  if (loaded) {
    bench.check_answered();
    bench.check_invariants();
    log.check_idle();
  }
  return loaded;
}

// Block table state of a PB, read from DRAM after a flush
unsigned entry_state(CkptBench& bench, uint64_t pb) {
  bench.flush();
  const uint64_t entry = bench.env.drive_config().block_base + 32 * pb;
  return (bench.env.dram().read_word(entry + 4) >> 16) & 7;
}

// Each anchor PB erased by the rule of "Wear": at format, and once per 2,048
// records, so at most once more below that, apart from erases cut by a power
// loss and retried
void check_wear(CkptBench& bench, const AnchorLog& log, uint64_t records, uint64_t cuts) {
  uint64_t total = 0;
  std::string counts;
  const uint64_t most = 2 + records / 2048 + cuts;
  for (unsigned a = 0; a < kAnchorCount; ++a) {
    const FlashModel::Pb* block = bench.flash.pb(log.anchor_pb(a));
    const unsigned erases = block == nullptr ? 0 : block->erases;
    total += erases;
    counts += (a == 0 ? "" : ", ") + std::to_string(erases);
    bench.check(erases <= most, "anchor " + std::to_string(a) + " erased " +
                                    std::to_string(erases) + " times for " +
                                    std::to_string(records) + " records, the wear rule allows " +
                                    std::to_string(most));
  }
  bench.report(std::to_string(records) + " records: anchor erases " + counts + ", " +
               std::to_string(log.release_erases()) + " image PBs released");
  bench.check(total == kAnchorCount + log.anchor_erases(),
              "anchor PBs erased " + std::to_string(total) + " times, the format and " +
                  std::to_string(log.anchor_erases()) + " erases of the log give " +
                  std::to_string(kAnchorCount + log.anchor_erases()));
}

// Checkpoints by command until the log's write point reaches the unit, with
// a few writes between them
void checkpoints_until(CkptBench& bench, AnchorLog& log, int anchor, unsigned unit) {
  unsigned count = 0;
  while (count < 2 * kUnitsPerPb && log.active_anchor() == anchor && log.write_point() < unit) {
    if (count++ % 32 == 0) some_writes(bench, 48);
    log.checkpoint();
  }
}

}  // namespace

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// More records than one anchor holds: power cut while the next anchor is
// prepared, during image programs and during each record copy
int test_anchor_log(const Args& args) {
  Drive drive = anchor_drive();
  const uint64_t extra = plusarg(args, "checkpoints", 24);
  return ckpt::run_ckpt_test("anchor_log", args, drive, [extra](CkptBench& bench) {
    AnchorLog log(bench);
    log.format();
    bench.check(log.active_anchor() == 0 && log.commits() == 1,
                "the checkpoint after the format did not commit in anchor 0");

    // 256 records, then a power cut while record 257 prepares anchor 1. The cut
    // erase leaves anchor 1 unreadable, which no record names.
    checkpoints_until(bench, log, 0, 512);
    bench.check(log.commits() == 256 && log.prepared_anchor() < 0,
                std::to_string(log.commits()) + " records up to unit 512 of anchor 0");
    some_writes(bench, 32);
    bench.start_checkpoint();
    bench.run_until([&] { return log.anchor_erase_in_flight(); }, 400000);
    bench.check(log.anchor_erase_in_flight(), "record 257 did not prepare anchor 1");
    bench.tick(bench.env.random() % 8);
    bench.report("power cut while anchor 1 is prepared, cycle " + std::to_string(bench.now()));
    const uint64_t cuts = 1;
    power_cycle_and_recover(bench, log);
    bench.check(log.active_anchor() == 0 && log.prepared_anchor() == 1,
                "after the recovery the log is at anchor " + std::to_string(log.active_anchor()) +
                    " with anchor " + std::to_string(log.prepared_anchor()) + " prepared");

    // Anchor 0 fills, and the log moves into anchor 1 without an erase
    checkpoints_until(bench, log, 0, kUnitsPerPb);
    const uint64_t erases = log.anchor_erases();
    log.checkpoint();
    bench.check(log.active_anchor() == 1 && log.write_point() == 2 && log.anchor_erases() == erases,
                "record " + std::to_string(log.commits()) + " went to anchor " +
                    std::to_string(log.active_anchor()) + " up to unit " +
                    std::to_string(log.write_point()) + " after " +
                    std::to_string(log.anchor_erases() - erases) + " anchor erases");
    bench.check_invariants();
    log.check_idle();

    // Power cut at random points of later checkpoints
    const char* points[] = {"an image program", "copy 0", "copy 1"};
    std::vector<unsigned> order{0, 1, 2};
    for (size_t i = order.size(); i > 1; --i) std::swap(order[i - 1], order[bench.env.random() % i]);
    for (unsigned point : order) {
      for (unsigned i = 0; i < 3; ++i) {
        some_writes(bench, 24);
        log.checkpoint();
      }
      some_writes(bench, 40);
      const uint64_t cut_unit = bench.env.random() % bench.image.size();
      auto reached = [&] {
        switch (point) {
          case 0:
            return log.image_in_flight() && log.image_issued() > cut_unit;
          case 1:
            return log.copy_in_flight(0);
          default:
            return log.copy_in_flight(1);
        }
      };
      bench.start_checkpoint();
      bench.run_until(reached, 400000);
      bench.check(reached(), std::string("the checkpoint never reached ") + points[point]);
      bench.tick(bench.env.random() % 4);
      bench.report(std::string("power cut during ") + points[point] + ", cycle " +
                   std::to_string(bench.now()));
      power_cycle_and_recover(bench, log);
    }

    for (uint64_t i = 0; i < extra; ++i) {
      if (i % 8 == 0) some_writes(bench, 24);
      log.checkpoint();
    }
    bench.check_invariants();
    log.check_idle();
    check_wear(bench, log, log.commits(), cuts);
  });
}

// Failed image programs, in the image's second PB and then in its first
int test_anchor_image_fail(const Args& args) {
  Drive drive = anchor_drive();
  drive.heap_size = 0x400000;  // 1,034 image units, two PBs
  drive.pb_count = 14;
  return ckpt::run_ckpt_test("anchor_image_fail", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    log.format();
    bench.check(image_pbs_of(bench) == 2, "the image takes " +
                                              std::to_string(image_pbs_of(bench)) + " PBs, want 2");
    some_writes(bench, 200);
    log.checkpoint();

    for (unsigned round = 0; round < 2; ++round) {
      const uint64_t unit = round == 0 ? 1024 + bench.env.random() % (bench.image.size() - 1024)
                                       : bench.env.random() % 1024;
      uint64_t seen = 0;
      bool armed = false;
      bench.before_command = [&](const FlashCmd& cmd) {
        if ((cmd.id >> 6) != ckpt::kClientCkpt || cmd.op != kFlashProgramDram ||
            (cmd.pua >> 10) >= bench.drive.pb_count || armed) {
          return;
        }
        if (seen++ == unit) {
          bench.flash.fail_program_at(cmd.pua);
          armed = true;
        }
      };
      some_writes(bench, 64);
      const uint32_t free_before = bench.read_reg(THB_REG_FREE_PBS);
      const uint32_t bad_before = bench.read_reg(THB_REG_BAD_BLOCKS);
      const uint32_t generation = bench.generation();
      log.checkpoint(false);
      bench.before_command = nullptr;
      bench.check(armed, "image unit " + std::to_string(unit) + " was never programmed");
      bench.report("image unit " + std::to_string(unit) + " failed");

      // The failed PB is retired, the other image PB of the attempt erased and returned
      bench.check(bench.generation() == generation, "the newest generation moved");
      bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == bad_before + 1,
                  "BAD_BLOCKS " + std::to_string(bench.read_reg(THB_REG_BAD_BLOCKS)) + ", want " +
                      std::to_string(bad_before + 1));
      bench.check(bench.read_reg(THB_REG_FREE_PBS) + 1 == free_before,
                  "FREE_PBS " + std::to_string(bench.read_reg(THB_REG_FREE_PBS)) +
                      " after the failed attempt, want " + std::to_string(free_before - 1));
      for (uint64_t pb : log.retired()) {
        const unsigned state = entry_state(bench, pb);
        bench.check(state == 5, "PB " + std::to_string(pb) + " of the failed image program in state " +
                                    std::to_string(state) + ", want 5 (bad)");
      }

      // CMD.CHECKPOINT ends the retry delay and commits with the next generation
      log.checkpoint();
      bench.check_invariants();
      log.check_idle();
    }
    power_cycle_and_recover(bench, log);
    some_writes(bench, 100);
    log.checkpoint();
    bench.check_invariants();
    log.check_idle();
  });
}

// Anchor erases and record programs that fail: the opening of anchor 0 after
// the format and later the preparation of anchor 2 fail, both are marked bad
// and counted, the log goes on in the next good anchor, and failed copies are
// stepped over
int test_anchor_erase_fail(const Args& args) {
  Drive drive = anchor_drive();
  return ckpt::run_ckpt_test("anchor_erase_fail", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);

    // The format's own erase of an anchor comes first, the log's second
    std::map<uint64_t, unsigned> erases;
    std::set<uint64_t> failing{log.anchor_pb(0), log.anchor_pb(2)};
    bench.before_command = [&](const FlashCmd& cmd) {
      const uint64_t pb = cmd.pua >> 10;
      if ((cmd.id >> 6) == ckpt::kClientCkpt && cmd.op == kFlashErase && failing.count(pb) != 0 &&
          ++erases[pb] == 2) {
        bench.flash.fail_erase_of(pb);
      }
    };
    const uint32_t bad_before = bench.read_reg(THB_REG_BAD_BLOCKS);
    log.format();
    bench.check(log.anchor_bad() == 1 && log.active_anchor() == 1,
                "after the failed erase of anchor 0 the log is at anchor " +
                    std::to_string(log.active_anchor()) + " with mask " + hex(log.anchor_bad()));
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == bad_before + 1,
                "BAD_BLOCKS " + std::to_string(bench.read_reg(THB_REG_BAD_BLOCKS)) +
                    " after an anchor was marked bad, want " + std::to_string(bad_before + 1));

    // A failed copy 0, then a failed copy 1
    for (unsigned copy = 0; copy < 2; ++copy) {
      some_writes(bench, 40);
      const unsigned from = log.write_point();
      const uint64_t anchor = log.anchor_pb(static_cast<unsigned>(log.active_anchor()));
      bench.flash.fail_program_at((anchor << 10) | (from + copy));
      log.checkpoint();
      bench.check(log.write_point() == from + 3,
                  "write point " + std::to_string(log.write_point()) + " after copy " +
                      std::to_string(copy) + " failed at unit " + std::to_string(from + copy) +
                      ", want " + std::to_string(from + 3));
    }
    power_cycle_and_recover(bench, log);
    bench.check(log.anchor_bad() == 1, "the mask " + hex(log.anchor_bad()) + " after recovery");

    // From unit 512 on anchor 2 is prepared, fails, and anchor 3 takes its
    // place. BAD_BLOCKS restarted with the power cycle.
    checkpoints_until(bench, log, 1, 512);
    const uint32_t bad_since = bench.read_reg(THB_REG_BAD_BLOCKS);
    bench.write_reg(THB_REG_IRQ_STATUS, THB_IRQ_FLASH_ERR_MASK);
    log.checkpoint();
    bench.check(bench.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_FLASH_ERR_MASK,
                "FLASH_ERR not set by the bad anchor");
    bench.check(log.anchor_bad() == 5 && log.prepared_anchor() == 3,
                "mask " + hex(log.anchor_bad()) + " and prepared anchor " +
                    std::to_string(log.prepared_anchor()) + ", want 0x5 and 3");
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == bad_since + 1,
                "BAD_BLOCKS " + std::to_string(bench.read_reg(THB_REG_BAD_BLOCKS)) + ", want " +
                    std::to_string(bad_since + 1));
    some_writes(bench, 40);
    log.checkpoint();
    power_cycle_and_recover(bench, log);
    bench.check(log.anchor_bad() == 5 && log.prepared_anchor() == 3,
                "after recovery the mask is " + hex(log.anchor_bad()) +
                    " and the prepared anchor " + std::to_string(log.prepared_anchor()));
    for (unsigned i = 0; i < 4; ++i) {
      some_writes(bench, 40);
      log.checkpoint();
    }
    bench.check_invariants();
    log.check_idle();
    check_wear(bench, log, log.commits(), 0);
  });
}

// Anchor units that read uncorrectable: recovery takes the newest record where
// one copy still reads, and fails where two units after it may hide a newer one
int test_anchor_unc(const Args& args) {
  Drive drive = anchor_drive();
  return ckpt::run_ckpt_test("anchor_unc", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    log.format();
    for (unsigned round = 0; round < 2; ++round) {
      for (unsigned i = 0; i < 3; ++i) {
        some_writes(bench, 40);
        log.checkpoint();
      }

      // One copy of the newest record
      const uint64_t pua = log.newest_unit(round == 0 ? 1 : 0);
      const uint64_t generation = bench.generation();
      bench.check(bench.flash.make_unreadable(pua), "no record at " + sys::place(pua, 0));
      const AnchorLog::Search search = log.search();
      bench.check(search.ok && search.record.seq == generation,
                  "the search does not take generation " + std::to_string(generation) +
                      " with copy " + std::to_string(round == 0 ? 1 : 0) + " unreadable: " +
                      search.why);
      power_cycle_and_recover(bench, log);
    }

    // Both copies of the newest record: the one before it must not be taken
    for (unsigned i = 0; i < 3; ++i) {
      some_writes(bench, 40);
      log.checkpoint();
    }
    for (unsigned copy = 0; copy < 2; ++copy) {
      bench.check(bench.flash.make_unreadable(log.newest_unit(copy)),
                  "no record copy " + std::to_string(copy));
    }
    const AnchorLog::Search search = log.search();
    bench.check(!search.ok, "the search falls back past a record that may be newer");
    log.power_cycle();
    bench.check(!log.recover(), "recovery loaded a record");
  });
}

// Anchors that read uncorrectable throughout, as after a cut erase: one that no
// record names is ignored, the prepared one that the newest record names may
// hold newer records and fails recovery. A format then goes on above the
// generations it finds at the anchor heads.
int test_anchor_suspect(const Args& args) {
  Drive drive = anchor_drive();
  return ckpt::run_ckpt_test("anchor_suspect", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    log.format();
    for (unsigned i = 0; i < 3; ++i) {
      some_writes(bench, 40);
      log.checkpoint();
    }
    bench.flash.garble(log.anchor_pb(2));
    const AnchorLog::Search ignored = log.search();
    bench.check(ignored.ok, "the search does not ignore anchor 2, which no record names: " +
                                ignored.why);
    power_cycle_and_recover(bench, log);

    // Anchor 1 prepared and named, then unreadable
    checkpoints_until(bench, log, 0, 512);
    some_writes(bench, 40);
    log.checkpoint();
    bench.check(log.prepared_anchor() == 1, "anchor 1 was not prepared at unit 512");
    bench.flash.garble(log.anchor_pb(1));
    const AnchorLog::Search named = log.search();
    bench.check(!named.ok, "the search ignores the prepared anchor 1");
    log.power_cycle();
    bench.check(!log.recover(), "recovery loaded a record with the prepared anchor unreadable");

    // Format after the failed recovery, of a drive whose data is given up
    log.power_cycle();
    bench.forget_writes();
    const uint64_t base = log.format_generation();
    bench.check(base == 1 + 512, "the anchor heads give generation " + std::to_string(base) +
                                     ", want 1 + 512 from anchor 0");
    log.format();
    bench.report("the format went on at generation " + std::to_string(bench.generation()));
  });
}

// GC waits on a victim that the newest checkpoint bars while the host waits at
// the reserve: the checkpoint GC asks for finds its image PB, and both go on
int test_anchor_gc_barred(const Args& args) {
  Drive drive = anchor_drive();
  drive.lb_count = 2;
  drive.reserve = 2;
  drive.pb_count = drive.reserve + 5 + 2;  // the smallest drive with an image of one PB
  drive.gc_threshold = 0;
  return ckpt::run_ckpt_test("anchor_gc_barred", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    log.format();
    bench.check(image_pbs_of(bench) == 1, "the image takes " +
                                              std::to_string(image_pbs_of(bench)) + " PBs, want 1");

    // Overwrites of one LB: every PB closed since the last checkpoint is barred
    const uint32_t checkpoints = bench.read_reg(ckpt::kRegCkpts);
    uint64_t low = ~uint64_t{0};
    uint64_t at_reserve = 0;
    uint64_t stalled = 0;
    for (unsigned round = 0; round < 12; ++round) {
      for (unsigned p = 0; p < 512; ++p) bench.write(lpn_of(0, (round * 512 + p) % 1024), 4096);
      while (!bench.host_idle()) {
        bench.tick(64);
        const uint32_t free_pbs = bench.read_reg(THB_REG_FREE_PBS);
        const uint32_t status = bench.read_reg(THB_REG_STATUS);
        low = std::min<uint64_t>(low, free_pbs);
        at_reserve += free_pbs <= bench.drive.reserve + 1;
        stalled += (status & THB_STATUS_HOST_STALL_MASK) && (status & ckpt::kStatusCkptBusy);
      }
    }
    const uint32_t asked = bench.read_reg(ckpt::kRegCkpts) - checkpoints;
    bench.report(std::to_string(bench.writes_ok()) + " writes, " + std::to_string(asked) +
                 " checkpoints without a command, lowest FREE_PBS " + std::to_string(low));
    bench.check(at_reserve != 0, "the pool never came down to the reserve and the image PB");
    bench.check(stalled != 0, "no checkpoint ran while the host waited at the reserve");
    bench.check(asked >= 1, "GC asked for no checkpoint");
    bench.check(bench.write_errors() == 0, "writes answered with an error");
    bench.check((bench.read_reg(THB_REG_IRQ_STATUS) & ckpt::kIrqCkptFail) == 0,
                "a checkpoint failed");
    bench.check_invariants();
    log.check_idle();
    power_cycle_and_recover(bench, log);
  });
}

void run_watched(CkptBench& bench, uint64_t cycles);

namespace {

// Runs until the host is idle, at most the given cycles, under the watch for a
// stop of the flash
void run_until_idle(CkptBench& bench, uint64_t cycles) {
  const uint64_t end = bench.now() + cycles;
  while (!bench.host_idle() && bench.now() < end) run_watched(bench, 100000);
}

// Counts the erases of the checkpoint client by what the PB held, and GC's own,
// calling on to the log's hook, which must see every command
struct EraseCount {
  unsigned gc = 0;
  unsigned victims = 0;
  unsigned images = 0;
};

void count_erases(CkptBench& bench, EraseCount& count) {
  const auto log_command = bench.on_command;
  bench.on_command = [&bench, &count, log_command](const FlashCmd& cmd) {
    if (cmd.op == kFlashErase && (cmd.id >> 6) == ckpt::kClientGc) ++count.gc;
    const uint64_t pb = cmd.pua >> 10;
    if (cmd.op == kFlashErase && (cmd.id >> 6) == ckpt::kClientCkpt && pb < bench.drive.pb_count) {
      const auto* state = bench.flash.pb(pb);
      const auto unit = state ? state->units.find(0) : decltype(state->units.end()){};
      const bool image = state && unit != state->units.end() && unit->second.oob.stream == ckpt::kStreamCkpt;
      ++(image ? count.images : count.victims);
    }
    log_command(cmd);
  };
}

}  // namespace

// GC sets its victims aside and asks for a checkpoint once 16 wait or the host
// waits with no victim left. Each checkpoint it asks for releases a batch,
// which that checkpoint's release erases, and GC erases nothing itself.
int test_anchor_aside_batch(const Args& args) {
  Drive drive = anchor_drive();
  drive.lb_count = 2;
  drive.pb_count = 24;
  drive.gc_threshold = 16;
  return ckpt::run_ckpt_test("anchor_aside_batch", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    log.format();
    EraseCount erased;
    count_erases(bench, erased);
    const uint32_t checkpoints = bench.read_reg(ckpt::kRegCkpts);
    const uint32_t victims = bench.read_reg(THB_REG_GC_VICTIMS);
    ckpt::random_source(bench, 2, 1.0, 4096, 10 * uint64_t{kUnitsPerPb});
    run_until_idle(bench, 10000000);
    bench.set_source(nullptr, 0);
    bench.check(bench.host_idle(), "the host's writes did not finish");
    const uint32_t asked = bench.read_reg(ckpt::kRegCkpts) - checkpoints;
    const uint32_t counted = bench.read_reg(THB_REG_GC_VICTIMS) - victims;
    bench.report(std::to_string(erased.victims) + " victims erased by " + std::to_string(asked) +
                 " checkpoints, " + std::to_string(erased.images) + " image PBs released, GC_VICTIMS " +
                 std::to_string(counted));
    bench.check(erased.gc == 0, "GC erased " + std::to_string(erased.gc) + " PBs itself with checkpoints on");
    bench.check(asked >= 1 && erased.victims >= 2 * asked,
                "fewer than two victims per checkpoint: the erases were not batched");
    bench.check(counted == erased.victims, "GC_VICTIMS does not count the released victims");
    bench.check(bench.write_errors() == 0, "writes answered with an error");
    bench.check_invariants();
    log.check_idle();
    power_cycle_and_recover(bench, log);
  });
}

// The smallest drive with a one-PB image (RESERVE 2, 9 PBs) and GC_THRESHOLD
// 0, so GC runs only while the host waits. An image program fails once, which
// takes the spare for good. The retried checkpoint must still find its image,
// release GC's victims and let the host finish. The bad PB leaves fewer good
// PBs than the smallest configuration, so writes refused as full are accepted.
int test_anchor_aside_small(const Args& args) {
  Drive drive = anchor_drive();
  drive.lb_count = 2;
  drive.reserve = 2;
  drive.pb_count = drive.reserve + 5 + 2;
  drive.gc_threshold = 0;
  drive.ts_prescale = 16;
  drive.watchdog = 300000;
  return ckpt::run_ckpt_test("anchor_aside_small", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    bench.accept_write_errors = true;
    log.format();
    bench.check(image_pbs_of(bench) == 1, "the image takes " + std::to_string(image_pbs_of(bench)) + " PBs, want 1");
    EraseCount erased;
    count_erases(bench, erased);
    bool armed = false;
    bool failed = false;
    const auto erase_hook = bench.on_command;
    bench.on_command = [&](const FlashCmd& cmd) {
      if (armed && cmd.op == kFlashProgramDram && (cmd.id >> 6) == ckpt::kClientCkpt &&
          bench.anchor_of(cmd.pua >> 10) < 0 && (cmd.pua & 1023) == 0) {
        bench.flash.fail_program_at(cmd.pua | 3);
        armed = false;
        failed = true;
      }
      erase_hook(cmd);
    };
    const uint32_t fails = bench.read_reg(ckpt::kRegCkptFails);
    for (unsigned round = 0; round < 12; ++round) {
      if (round == 3) armed = true;
      for (unsigned p = 0; p < 512; ++p) bench.write(lpn_of(0, (round * 512 + p) % 1024), 4096);
      run_until_idle(bench, 3000000);
      bench.check(bench.host_idle(), "round " + std::to_string(round) + ": the host's writes did not finish");
      if (!bench.host_idle()) throw TestAbort{};
    }
    const uint32_t failed_ckpts = bench.read_reg(ckpt::kRegCkptFails) - fails;
    bench.report(std::to_string(bench.writes_ok()) + " writes, " + std::to_string(bench.write_errors()) +
                 " refused, " + std::to_string(failed_ckpts) + " failed checkpoints, " +
                 std::to_string(erased.victims) + " victims erased by checkpoint releases, BAD_BLOCKS " +
                 std::to_string(bench.read_reg(THB_REG_BAD_BLOCKS)));
    bench.check(failed && failed_ckpts >= 1, "the image program failure was not hit");
    bench.check(erased.gc == 0, "GC erased PBs itself with checkpoints on");
    // The host wrote six PBs' worth, and the pool could give it five at most
    // (six above the image and the spare, one more in a full period) before
    // GC returned some
    bench.check(erased.victims >= 1, "no victim erased by a checkpoint's release");
    bench.check_invariants();
    log.check_idle();
    power_cycle_and_recover(bench, log);
  });
}

// The free-space rule with checkpoints on: PB_COUNT below RESERVE + 5 + 2 * I
// is refused, one PB more formats and runs
int test_anchor_space_rule(const Args& args) {
  Drive drive = anchor_drive();
  drive.heap_size = 0x400000;  // two image PBs
  drive.reserve = 3;
  drive.pb_count = drive.reserve + 5 + 2 * 2;
  drive.gc_threshold = 0;
  return ckpt::run_ckpt_test("anchor_space_rule", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    const unsigned image_pbs = image_pbs_of(bench);
    bench.check(image_pbs == 2, "the image takes " + std::to_string(image_pbs) + " PBs, want 2");
    const uint32_t smallest = bench.drive.reserve + 5 + 2 * image_pbs;

    // One PB short: CMD.FORMAT, CTRL.ENABLE and CMD.RECOVER are refused
    bench.drive.pb_count = smallest - 1;
    bench.configure();
    bench.write_reg(THB_REG_IRQ_STATUS, ckpt::kIrqAll | kIrqCfgErr);
    const uint64_t commands = bench.flash.stats().commands;
    const uint64_t writes = bench.env.dram().stats().writes;
    const std::pair<uint32_t, uint32_t> refused[] = {
        {THB_REG_CMD, ckpt::kCmdFormat},
        {THB_REG_CTRL, THB_CTRL_ENABLE_MASK},
        {THB_REG_CMD, ckpt::kCmdRecover},
    };
    for (const auto& [addr, data] : refused) {
      const ApbResult result = bench.apb(true, addr, data);
      bench.check(result.slverr, "write of " + hex(data) + " to " + hex(addr) + " with PB_COUNT " +
                                     std::to_string(bench.drive.pb_count) + " not refused");
      const uint32_t status = bench.read_reg(THB_REG_STATUS);
      bench.check(status & kStatusCfgErr, "STATUS.CFG_ERR not set after the refusal");
      bench.check((status & (ckpt::kStatusFormatBusy | ckpt::kStatusRecoverBusy | 1u)) == 0,
                  "STATUS " + hex(status) + " after a refused command");
    }
    bench.tick(5000);
    bench.check(bench.read_reg(THB_REG_IRQ_STATUS) & kIrqCfgErr, "CFG_ERR interrupt not set");
    bench.check(bench.flash.stats().commands == commands, "a refused format issued flash commands");
    bench.check(bench.env.dram().stats().writes == writes, "a refused format wrote DRAM");

    // One PB more
    bench.drive.pb_count = smallest;
    log.format();
    bench.check((bench.read_reg(THB_REG_STATUS) & kStatusCfgErr) == 0,
                "STATUS.CFG_ERR still set after the format was taken");
    bench.check(log.commits() == 1, "the checkpoint after the format did not commit");
    bench.check(bench.read_reg(THB_REG_FREE_PBS) == smallest - image_pbs,
                "FREE_PBS " + std::to_string(bench.read_reg(THB_REG_FREE_PBS)) + ", want " +
                    std::to_string(smallest - image_pbs) + " with the image held");
    some_writes(bench, 600);
    log.checkpoint();
    bench.check_invariants();
    log.check_idle();
    power_cycle_and_recover(bench, log);
  });
}

// Runs the given cycles, and when the host has requests open and the flash
// has seen no command for 190,000 cycles, reports the registers that tell why
// and stops the test before the watchdog does
void run_watched(CkptBench& bench, uint64_t cycles) {
  const uint64_t end = bench.now() + cycles;
  uint64_t commands = bench.flash.stats().commands;
  uint64_t last = bench.now();
  while (bench.now() < end) {
    bench.tick(std::min<uint64_t>(1000, end - bench.now()));
    if (bench.flash.stats().commands != commands || bench.host_idle()) {
      commands = bench.flash.stats().commands;
      last = bench.now();
      continue;
    }
    if (bench.now() - last < 190000) continue;
    const std::pair<const char*, uint32_t> registers[] = {
        {"STATUS", THB_REG_STATUS},         {"FREE_PBS", THB_REG_FREE_PBS},
        {"IRQ_STATUS", THB_REG_IRQ_STATUS}, {"GC_VICTIMS", THB_REG_GC_VICTIMS},
        {"CKPTS", ckpt::kRegCkpts},         {"CKPT_FAILS", ckpt::kRegCkptFails},
        {"BAD_BLOCKS", THB_REG_BAD_BLOCKS}, {"RESERVE_STALLS", THB_REG_RESERVE_STALLS},
        {"DRIVE_FULLS", THB_REG_DRIVE_FULLS}, {"CKPT_GEN", ckpt::kRegCkptGen},
    };
    std::string text;
    for (const auto& [name, addr] : registers) {
      text += std::string(text.empty() ? "" : ", ") + name + " " + hex(bench.read_reg(addr));
    }
    bench.fail("no flash command for 190,000 cycles with " + std::to_string(bench.outstanding()) +
               " requests open: " + text);
    throw TestAbort{};
  }
}

// Host, GC, scrub and periodic checkpoints on 2 LBs and 10 PBs with program
// and erase failures, DRAM read errors, backpressure on every port and power
// losses at random points, under the model of the log
int test_anchor_soak(const Args& args) {
  Drive drive = anchor_drive();
  drive.lb_count = 2;
  drive.pb_count = 10;
  drive.heap_size = 0x40000;
  drive.gc_threshold = 6;
  drive.ts_prescale = 16;
  drive.ckpt_period = 600;
  drive.scrub_period = 3000;
  return ckpt::run_ckpt_test("anchor_soak", args, drive, [&args](CkptBench& bench) {
    AnchorLog log(bench);
    bench.accept_write_errors = true;
    bench.accept_lookup_errors = true;
    bench.traffic.issue = 0.8;
    bench.traffic.rsp_ready = 0.6;
    bench.traffic.rel_valid = 0.7;
    bench.traffic.release_max = 200;
    bench.traffic.size_tiny = 0.1;
    bench.traffic.size_medium = 0.3;
    bench.flash.config().cmd_ready = 0.6;
    bench.flash.config().cpl_valid = 0.6;
    bench.env.dram().set_backpressure(0.7, 0.7);
    log.format();
    bench.flash.config().program_fail = 0.002;

    const ref::Regions& regions = bench.env.regions();
    const unsigned cycles = static_cast<unsigned>(plusarg(args, "power_cycles", 2));
    const uint64_t span = plusarg(args, "span", 20000);
    unsigned erase_faults = 0;
    for (unsigned i = 0; i < cycles; ++i) {
      ckpt::random_source(bench, 2, 0.6, 0, 1000000000);
      for (unsigned k = 0; k < 3; ++k) {
        const uint64_t line = bench.env.random() % (regions.heap_size / 64);
        bench.env.dram().inject_error(regions.heap_base + 64 * line, AxiDram::kSlvErr,
                                      AxiDram::kRead, 1);
      }
      const int64_t open = ckpt::host_open_pb(bench);
      int64_t planted = -1;
      if (open >= 0) {
        const int last = bench.flash.pb(static_cast<uint64_t>(open))->last_unit;
        const uint64_t unit = static_cast<uint64_t>(last) + 4 + bench.env.random() % 16;
        if (unit < kUnitsPerPb) {
          planted = static_cast<int64_t>((static_cast<uint64_t>(open) << 10) | unit);
          bench.flash.fail_program_at(static_cast<uint64_t>(planted));
        }
      }

      // An erase failure of a data PB, or now and then of an anchor
      if (erase_faults < 2 && bench.env.chance(0.5)) {
        bench.flash.fail_erase_of(bench.env.random() % (bench.drive.pb_count + kAnchorCount));
        ++erase_faults;
      }
      run_watched(bench, span + bench.env.random() % span);

      // No program failures in the recovery and its checkpoint, which the
      // recovery checks expect to commit. A planted failure that the host never
      // reached is taken back too, because it outlives the erase of its PB and
      // would fail the image program of whichever checkpoint takes that PB.
      bench.flash.config().program_fail = 0.0;
      if (planted >= 0 && bench.flash.cancel_program_fail(static_cast<uint64_t>(planted))) {
        bench.report("planted program failure at PB " + std::to_string(planted >> 10) + " unit " +
                     std::to_string(planted & 1023) + " not reached before the power cycle");
      }
      log.power_cycle();
      bench.check(log.recover(), "recovery failed after power cycle " + std::to_string(i + 1));
      bench.set_source(nullptr, 0);
      bench.check_answered();
      bench.flash.config().program_fail = 0.002;
    }
    ckpt::random_source(bench, 2, 0.6, 0, 1000000000);
    run_watched(bench, span);
    bench.set_source(nullptr, 0);
    bench.flash.config().program_fail = 0.0;
    bench.set_gc_threshold(0);
    bench.check_invariants();
    log.check_idle();
    check_wear(bench, log, log.commits(), cycles);
  });
}

namespace {

// Pool state of the block table through VPI, which the lend test uses to time
// its program failures and to tell that its case came about. Expected values
// never come from here.
struct PoolProbe {
  vpiHandle free_count = nullptr;
  vpiHandle need = nullptr;
  vpiHandle gc_held = nullptr;
  vpiHandle requests = nullptr;

  static vpiHandle find(const std::string& name) {
    for (const char* scope : {"thb_top.u_blocks.u_list.", "TOP.thb_top.u_blocks.u_list."}) {
      const std::string path = scope + name;
      vpiHandle object = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
      if (object != nullptr) return object;
    }
    return nullptr;
  }
  static uint32_t value(vpiHandle object) {
    s_vpi_value result;
    result.format = vpiIntVal;
    vpi_get_value(object, &result);
    return static_cast<uint32_t>(result.value.integer);
  }
  bool open() {
    free_count = find("free_count_q");
    need = find("ckpt_need_i");
    gc_held = find("gc_held_i");
    requests = find("pb_req_valid_i");
    return free_count != nullptr && need != nullptr && gc_held != nullptr && requests != nullptr;
  }
  uint32_t free_pbs() const { return value(free_count); }
  // The pool holds exactly the image's PBs and the spare, and GC, holding
  // none, asks for one
  bool at_kept(uint32_t image_pbs) const {
    return value(free_count) == image_pbs + 1 && value(need) == image_pbs + 1 && value(gc_held) == 0 &&
           ((value(requests) >> ckpt::kStreamGc) & 1) != 0;
  }
};

}  // namespace

// GC programs fail inside a victim until the pool holds exactly the PB kept
// for the next image and GC holds none. GC must be lent that PB and erase its
// victim, and every write must be answered. The failures can leave fewer good
// PBs than the drive's smallest configuration, so writes refused as full are
// accepted.
int test_anchor_lend(const Args& args) {
  Drive drive = anchor_drive();
  drive.lb_count = 2;
  drive.reserve = 2;
  drive.pb_count = static_cast<uint32_t>(plusarg(args, "pbs", 10));
  drive.gc_threshold = 4;
  drive.watchdog = 300000;
  return ckpt::run_ckpt_test("anchor_lend", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    bench.accept_write_errors = true;
    log.format();
    const unsigned image_pbs = image_pbs_of(bench);
    bench.check(image_pbs == 1, "the image takes " + std::to_string(image_pbs) + " PBs, want 1");
    PoolProbe probe;
    if (!probe.open()) {
      bench.fail("cannot reach the block table's pool through VPI");
      return;
    }

    // LB 1 written once, then random overwrites of both LBs, so that every
    // victim keeps some live LUs for GC to program
    auto next = std::make_shared<uint64_t>(0);
    bench.set_source(
        [next, &bench](CkptBench::Ask& ask) {
          const uint64_t index = (*next)++;
          ask.op = kWrite;
          ask.size = 4096;
          const uint64_t pick = index < kUnitsPerPb ? kUnitsPerPb + index : bench.env.random() % (2 * kUnitsPerPb);
          ask.lpn = lpn_of(static_cast<uint32_t>(pick / kUnitsPerPb), static_cast<unsigned>(pick % kUnitsPerPb));
          return true;
        },
        12 * uint64_t{kUnitsPerPb});

    // Once the pool is down to the reserve, the first GC program into each PB
    // fails while the pool holds any PB, so the failures use it up
    bool armed = false;
    unsigned failures = 0;
    std::set<uint64_t> failed;
    bench.before_command = [&](const FlashCmd& cmd) {
      const bool gc_program = cmd.op == kFlashProgram && (cmd.id >> 6) == ckpt::kClientPacker &&
                              cmd.oob.stream == ckpt::kStreamGc;
      const uint64_t pb = cmd.pua >> 10;
      if (!armed || !gc_program || failed.count(pb) != 0 || probe.free_pbs() == 0) return;
      bench.flash.fail_program_at(cmd.pua);
      failed.insert(pb);
      ++failures;
    };

    // The count of GC erases calls on to the log's hook, because the log must
    // see every record and image read up to the end of the test
    uint64_t hit_at = 0;
    unsigned erases_after = 0;
    const auto log_command = bench.on_command;
    bench.on_command = [&](const FlashCmd& cmd) {
      // With checkpoints on, the release of a checkpoint erases GC's victims
      const uint64_t pb = cmd.pua >> 10;
      const auto* block = bench.flash.pb(pb);
      const auto first = block ? block->units.find(0) : decltype(block->units.end()){};
      const bool victim = (cmd.id >> 6) == ckpt::kClientGc ||
                          ((cmd.id >> 6) == ckpt::kClientCkpt && bench.anchor_of(pb) < 0 && block &&
                           first != block->units.end() && first->second.oob.stream != ckpt::kStreamCkpt);
      if (hit_at != 0 && cmd.op == kFlashErase && victim) ++erases_after;
      log_command(cmd);
    };
    const uint64_t end = bench.now() + 6000000;
    while (bench.now() < end && !bench.host_idle()) {
      bench.tick(1);
      if (!armed && hit_at == 0 && probe.free_pbs() <= image_pbs + bench.drive.reserve) armed = true;
      if (hit_at == 0 && armed && probe.at_kept(image_pbs)) {
        hit_at = bench.now();
        bench.report("pool at the kept PB with GC holding none at cycle " + std::to_string(hit_at) +
                     " after " + std::to_string(failures) + " GC program failures");
        armed = false;
      }
    }
    bench.before_command = nullptr;
    bench.on_command = log_command;
    bench.check(hit_at != 0, "the pool never held exactly the kept PB with GC asking: the case was not hit");
    bench.check(bench.host_idle(), "the host's writes did not finish");
    bench.check(erases_after != 0, "no victim erased after the pool reached the kept PBs");
    bench.drain();
    bench.set_gc_threshold(0);
    bench.settle();
    bench.report(std::to_string(bench.writes_ok()) + " writes, " + std::to_string(bench.write_errors()) +
                 " refused, " + std::to_string(failures) + " GC program failures, " +
                 std::to_string(erases_after) + " victim erases after the case, BAD_BLOCKS " +
                 std::to_string(bench.read_reg(THB_REG_BAD_BLOCKS)));
    bench.check_invariants();
    log.check_idle();
    power_cycle_and_recover(bench, log);
  });
}

}  // namespace thb::top
