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

namespace thb::top {

namespace {

using ckpt::CkptBench;
using ckpt::Drive;
using ckpt::hex;
using ckpt::lpn_text;
using ckpt::plusarg;

constexpr unsigned kAnchorCount = 4;
constexpr unsigned kWords = (kOobBits + 31) / 32;
constexpr uint64_t kChainEnd = (uint64_t{1} << 30) - 1;
constexpr uint32_t kRegCkptOn = 0x0A0;
constexpr uint32_t kStatusCfgErr = 1u << 9;
constexpr uint32_t kIrqCfgErr = 1u << 15;
constexpr uint32_t kIrqFormatDone = 1u << 8;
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

// Fields of thb_ckpt_record_t that the anchor layout added, over the old skip list
struct RecordOob {
  ckpt::RecordFields fields;
  uint64_t image_head = 0;
  uint64_t image_pbs = 0;
  unsigned anchor_bad = 0;
  bool zero = true;  // every bit above anchor_bad is 0
};

RecordOob record_oob(const Oob& oob) {
  uint32_t words[kWords] = {};
  pack_oob(oob, words, 0);
  RecordOob record;
  record.fields = ckpt::record_fields(oob);
  record.image_head = get_field(words, 819, 30);
  record.image_pbs = get_field(words, 849, 30);
  record.anchor_bad = static_cast<unsigned>(get_field(words, 879, 4));
  for (unsigned bit = 883; bit < kOobBits && record.zero; bit += 32) {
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
    Oob record;
    std::vector<uint64_t> image;     // PBNs of the record's chain
    std::set<uint64_t> other_images;  // data PBs that recovery must erase
  };
  Search search() const;

  void format();
  void power_cycle();
  // Recovery with the outcome the search predicts; true when it loaded a record
  bool recover();
  // Checkpoint by command, with the generation the model expects
  void checkpoint(bool expect_ok = true);

  // State for tests that cut a checkpoint at a chosen point
  uint64_t image_issued() const { return attempt_.active ? attempt_.issued : 0; }
  bool image_in_flight() const;
  bool copy_in_flight(unsigned copy) const;
  bool opening_in_flight() const;
  int active_anchor() const { return active_; }
  unsigned write_point() const { return write_point_; }
  unsigned anchor_bad() const { return bad_mask_; }
  uint64_t commits() const { return commits_; }
  uint64_t openings() const { return openings_; }
  uint64_t recoveries() const { return recoveries_; }
  uint64_t release_erases() const { return release_erases_; }
  uint64_t anchor_erase_fails() const { return anchor_erase_fails_; }
  const std::vector<uint64_t>& committed_image() const { return committed_; }
  std::optional<Oob> newest_copy(unsigned copy) const;
  uint64_t newest_unit(unsigned copy) const;  // PUA of a copy of the newest committed record
  unsigned image_pbs() const { return image_pbs_; }
  uint64_t anchor_pb(unsigned anchor) const { return pb_count_ + anchor; }
  bool pending_releases() const { return !releases_.empty(); }
  // Data PBs the bench expects retired by a failed image program
  const std::set<uint64_t>& retired() const { return retired_; }

 private:
  enum class Want { kNothing, kOpen, kCopy0, kCopy1 };
  struct Attempt {
    bool active = false;
    uint64_t generation = 0;
    std::vector<uint64_t> pbs;
    std::map<uint64_t, uint64_t> next;  // image PB to the next field its units carry
    uint64_t issued = 0;
    uint64_t done = 0;
    bool failed = false;
    uint32_t timestamp = 0;
    uint64_t start = 0;
    unsigned opened = 0;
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
  void image_done();
  void open_next();
  void commit(const FlashCmd& cmd);
  void fail_attempt(const std::string& why);
  void check_record(const Oob& oob, unsigned copy, const std::string& what);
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
  bool leave_ = true;
  unsigned bad_mask_ = 0;
  Want want_ = Want::kNothing;
  unsigned want_anchor_ = 0;
  unsigned want_unit_ = 0;
  uint64_t last_generation_ = 0;
  bool generation_known_ = false;
  std::vector<uint64_t> committed_;
  std::optional<Oob> newest_[2];
  uint64_t newest_pua_[2] = {0, 0};
  Attempt attempt_;

  // Erases the model waits for: previous images, failed attempts, recovery
  std::set<uint64_t> releases_;
  std::set<uint64_t> recovery_erases_;
  std::set<uint64_t> retired_;
  std::set<uint64_t> format_erases_;
  bool formatting_ = false;
  bool recovering_ = false;
  std::vector<uint64_t> recovery_image_;
  uint64_t recovery_reads_ = 0;
  std::map<unsigned, FlashCmd> inflight_;

  uint64_t commits_ = 0;
  uint64_t openings_ = 0;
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

bool AnchorLog::opening_in_flight() const {
  for (const auto& [id, cmd] : inflight_) {
    if ((id >> 6) == ckpt::kClientCkpt && cmd.op == kFlashErase && (cmd.pua >> 10) >= pb_count_) {
      return true;
    }
  }
  return false;
}

std::optional<Oob> AnchorLog::newest_copy(unsigned copy) const { return newest_[copy & 1]; }
uint64_t AnchorLog::newest_unit(unsigned copy) const { return newest_pua_[copy & 1]; }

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
  if (client != ckpt::kClientCkpt) {
    if (anchor) bench_.fail("client " + std::to_string(client) + " command at anchor PB " + std::to_string(pb));
    return;
  }
  const std::string what = "checkpoint client op " + std::to_string(cmd.op) + " at PB " +
                           std::to_string(pb) + " unit " + std::to_string(cmd.pua & 1023);
  if (formatting_) {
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
      if (unit >= units_ || index >= recovery_image_.size() ||
          cmd.pua != ((recovery_image_[index] << 10) | (unit & 1023)) ||
          cmd.dram_addr != bench_.image[unit]) {
        bench_.fail(what + ": image read " + std::to_string(unit) + " to DRAM " +
                    hex(cmd.dram_addr) + ", want " +
                    (unit < units_ && index < recovery_image_.size()
                         ? sys::place((recovery_image_[index] << 10) | (unit & 1023), 0) +
                               " to " + hex(bench_.image[unit])
                         : std::string("no read")));
      }
      return;
    }
    case kFlashReadOob:
      if (!recovering_) bench_.fail(what + ": OOB read outside recovery");
      return;
    default:
      bench_.fail(what + ": not a command of the checkpoint client");
      return;
  }
}

void AnchorLog::image_unit(const FlashCmd& cmd) {
  const uint64_t pb = cmd.pua >> 10;
  const ImageOob fields = image_oob(cmd.oob);
  std::string what = "image unit " + std::to_string(attempt_.issued) + " at " +
                     sys::place(cmd.pua, 0);
  if (recovering_) {
    bench_.fail(what + ": image program during recovery");
    return;
  }
  if (!attempt_.active || attempt_.failed) {
    // A new attempt starts at image unit 0
    if (attempt_.active && attempt_.failed) {
      bench_.fail(what + ": program after the attempt of generation " +
                  std::to_string(attempt_.generation) + " failed");
      return;
    }
    attempt_ = Attempt{};
    attempt_.active = true;
    attempt_.generation = fields.generation;
    attempt_.timestamp = fields.timestamp;
    attempt_.start = bench_.now();
    if (generation_known_ && fields.generation != last_generation_ + 1) {
      bench_.fail(what + ": generation " + std::to_string(fields.generation) + ", want " +
                  std::to_string(last_generation_ + 1));
    }
    last_generation_ = fields.generation;
    generation_known_ = true;
    want_ = Want::kNothing;

    // Quiet point: nothing of the write path in flight
    for (const auto& [id, other] : inflight_) {
      const unsigned client = id >> 6;
      if ((client == ckpt::kClientPacker && other.op == kFlashProgram) ||
          (client == ckpt::kClientGc && other.op == kFlashErase)) {
        bench_.fail(what + ": the copy starts with client " + std::to_string(client) + " op " +
                    std::to_string(other.op) + " in flight at " + sys::place(other.pua, 0));
        break;
      }
    }
  }
  const uint64_t unit = attempt_.issued++;
  const uint64_t index = unit >> 10;
  what = "image unit " + std::to_string(unit) + " of generation " +
         std::to_string(attempt_.generation) + " at " + sys::place(cmd.pua, 0);
  if (unit >= units_) {
    bench_.fail(what + ": the image has " + std::to_string(units_) + " units");
    return;
  }
  if ((cmd.pua & 1023) != (unit & 1023)) {
    bench_.fail(what + ": want unit " + std::to_string(unit & 1023) + " of its PB");
  }
  if ((unit & 1023) == 0) {
    // A new image PB: never one of the newest image, nor of this attempt
    if (std::find(committed_.begin(), committed_.end(), pb) != committed_.end() ||
        std::find(attempt_.pbs.begin(), attempt_.pbs.end(), pb) != attempt_.pbs.end()) {
      bench_.fail(what + ": PB " + std::to_string(pb) + " already holds an image");
    }
    if (index > 0 && attempt_.next.count(attempt_.pbs[index - 1]) &&
        attempt_.next[attempt_.pbs[index - 1]] != pb) {
      bench_.fail(what + ": image PB " + std::to_string(index - 1) + " names PB " +
                  std::to_string(attempt_.next[attempt_.pbs[index - 1]]) + " as the next");
    }
    attempt_.pbs.push_back(pb);
  } else if (index >= attempt_.pbs.size() || attempt_.pbs[index] != pb) {
    bench_.fail(what + ": not in image PB " + std::to_string(index));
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

// The next anchor in the order 0, 1, 2, 3, 0, ... that is neither bad nor home
void AnchorLog::open_next() {
  if (attempt_.opened == 3) {
    fail_attempt("a fourth anchor would be opened");
    return;
  }
  const int from = active_ < 0 ? kAnchorCount - 1 : active_;
  for (unsigned step = 1; step <= kAnchorCount; ++step) {
    const unsigned anchor = (static_cast<unsigned>(from) + step) % kAnchorCount;
    if ((bad_mask_ >> anchor) & 1) continue;
    if (static_cast<int>(anchor) == home_) continue;
    want_ = Want::kOpen;
    want_anchor_ = anchor;
    ++attempt_.opened;
    return;
  }
  fail_attempt("no anchor left to open");
}

void AnchorLog::image_done() {
  if (leave_ || write_point_ > kLastRecordUnit) {
    open_next();
  } else {
    want_ = Want::kCopy0;
    want_anchor_ = static_cast<unsigned>(active_);
    want_unit_ = write_point_;
  }
}

void AnchorLog::fail_attempt(const std::string& why) {
  bench_.report("generation " + std::to_string(attempt_.generation) + " fails: " + why);
  attempt_.failed = true;
  want_ = Want::kNothing;
  for (uint64_t pb : attempt_.pbs) {
    if (retired_.count(pb) == 0) releases_.insert(pb);
  }
}

void AnchorLog::anchor_erase(unsigned anchor) {
  const std::string what = "erase of anchor " + std::to_string(anchor);
  if (recovering_ && !attempt_.active) {
    bench_.fail(what + " during recovery");
    return;
  }
  if (want_ != Want::kOpen || want_anchor_ != anchor) {
    std::string wanted = want_ == Want::kOpen ? "the opening of anchor " + std::to_string(want_anchor_)
                         : want_ == Want::kCopy0 ? "copy 0 at anchor " + std::to_string(want_anchor_) + " unit " + std::to_string(want_unit_)
                         : want_ == Want::kCopy1 ? "copy 1 at anchor " + std::to_string(want_anchor_) + " unit " + std::to_string(want_unit_)
                                                 : "no anchor command";
    bench_.fail(what + ", want " + wanted + " (active " + std::to_string(active_) + ", write point " +
                std::to_string(write_point_) + ", home " + std::to_string(home_) + ", bad " +
                hex(bad_mask_) + ")");
  }
  if (static_cast<int>(anchor) == home_) bench_.fail(what + ", which holds the newest record");
  want_ = Want::kNothing;
}

void AnchorLog::record_copy(const FlashCmd& cmd, unsigned anchor) {
  const unsigned unit = static_cast<unsigned>(cmd.pua & 1023);
  const RecordOob record = record_oob(cmd.oob);
  const unsigned copy = record.fields.copy;
  const std::string what = "record copy " + std::to_string(copy) + " of generation " +
                           std::to_string(record.fields.generation) + " at anchor " +
                           std::to_string(anchor) + " unit " + std::to_string(unit);
  const Want want = copy == 0 ? Want::kCopy0 : Want::kCopy1;
  if (want_ != want || want_anchor_ != anchor || want_unit_ != unit) {
    bench_.fail(what + ", want " +
                (want_ == Want::kNothing ? std::string("no record")
                 : want_ == Want::kOpen  ? "the opening of anchor " + std::to_string(want_anchor_)
                                         : "copy " + std::to_string(want_ == Want::kCopy1) +
                                               " at anchor " + std::to_string(want_anchor_) +
                                               " unit " + std::to_string(want_unit_)));
  }
  want_ = Want::kNothing;
  check_record(cmd.oob, copy, what);
  if (cmd.dram_addr != bench_.env.drive_config().ckpt_base) {
    bench_.fail(what + ": from DRAM " + hex(cmd.dram_addr) + ", want CKPT_BASE");
  }
  if (copy == 1 && record_body(cmd.oob) != record_body(attempt_.copy0)) {
    bench_.fail(what + ": differs from copy 0 in more than the copy bit");
  }
  if (copy == 0) {
    attempt_.copy0 = cmd.oob;
    attempt_.copy0_pua = cmd.pua;

    // The image on the flash against DRAM and the map model
    std::vector<uint64_t> puas;
    for (uint64_t u = 0; u < units_; ++u) puas.push_back((attempt_.pbs[u >> 10] << 10) | (u & 1023));
    unsigned reported = 0;
    for (uint64_t u = 0; u < units_ && reported < 2; ++u) {
      const FlashModel::Unit* stored = bench_.flash.unit(puas[u]);
      if (stored == nullptr || !stored->from_dram || stored->data.size() != kPuBytes / 4) {
        bench_.fail(what + ": image unit " + std::to_string(u) + " is not on the flash");
        ++reported;
        continue;
      }
      for (unsigned i = 0; i < kPuBytes / 4; ++i) {
        const uint64_t addr = bench_.image[u] + 4 * uint64_t{i};
        if (stored->data[i] != bench_.env.dram().read_word(addr)) {
          bench_.fail(what + ": image unit " + std::to_string(u) + " holds " +
                      hex(stored->data[i]) + " for DRAM " + hex(addr) + ", which holds " +
                      hex(bench_.env.dram().read_word(addr)));
          ++reported;
          break;
        }
      }
    }
    bench_.check_image_units(puas, attempt_.start, static_cast<uint32_t>(attempt_.generation));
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
  expect(fields.copy == copy, "copy " + std::to_string(fields.copy));
  expect(record.zero, "bits above anchor_bad set");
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
  const std::string what = "checkpoint client erase of data PB " + std::to_string(pb);
  if (recovery_erases_.erase(pb) != 0) return;
  if (releases_.erase(pb) != 0) {
    ++release_erases_;
    return;
  }

  // A PB granted to a failed attempt before any unit was programmed into it
  const FlashModel::Pb* block = bench_.flash.pb(pb);
  if (attempt_.failed && (block == nullptr || block->units.empty())) return;
  bench_.fail(what + ", which is neither of the image replaced, of a failed attempt nor " +
              "found by recovery");
}

void AnchorLog::completion(const FlashCmd& cmd, unsigned status) {
  inflight_.erase(cmd.id);
  if ((cmd.id >> 6) != ckpt::kClientCkpt || formatting_) return;
  const uint64_t pb = cmd.pua >> 10;
  const bool anchor = pb >= pb_count_ && pb < pb_count_ + kAnchorCount;

  if (cmd.op == kFlashErase && anchor && !formatting_) {
    const unsigned number = static_cast<unsigned>(pb - pb_count_);
    ++openings_;
    if (status == kFlashOk) {
      active_ = static_cast<int>(number);
      write_point_ = 0;
      leave_ = false;
      want_ = Want::kCopy0;
      want_anchor_ = number;
      want_unit_ = 0;
    } else {
      ++anchor_erase_fails_;
      bad_mask_ |= 1u << number;
      open_next();
    }
    return;
  }
  if (cmd.op != kFlashProgramDram || !attempt_.active) return;

  if (!anchor) {
    if (status != kFlashOk) {
      retired_.insert(pb);
      if (!attempt_.failed) fail_attempt("image program at " + sys::place(cmd.pua, 0) + " failed");
      releases_.erase(pb);
      return;
    }
    if (attempt_.failed) return;
    if (++attempt_.done == units_) image_done();
    return;
  }

  // Record copies
  const unsigned unit = static_cast<unsigned>(cmd.pua & 1023);
  const unsigned copy = record_oob(cmd.oob).fields.copy;
  if (copy == 0) {
    if (status == kFlashOk) {
      want_ = Want::kCopy1;
      want_anchor_ = static_cast<unsigned>(active_);
      want_unit_ = unit + 1;
      write_point_ = unit + 1;
    } else {
      write_point_ = unit + 1;
      if (write_point_ > kLastRecordUnit) {
        open_next();
      } else {
        want_ = Want::kCopy0;
        want_anchor_ = static_cast<unsigned>(active_);
        want_unit_ = write_point_;
      }
    }
    return;
  }
  write_point_ = unit + 1;
  if (status == kFlashOk) {
    commit(cmd);
    return;
  }
  if (write_point_ > kLastRecordUnit + 1) {
    open_next();
  } else {
    want_ = Want::kCopy1;
    want_anchor_ = static_cast<unsigned>(active_);
    want_unit_ = write_point_;
  }
}

void AnchorLog::commit(const FlashCmd& cmd) {
  ++commits_;
  home_ = active_;
  for (uint64_t pb : committed_) releases_.insert(pb);
  committed_ = attempt_.pbs;
  bench_.image_pbs = std::set<uint64_t>(committed_.begin(), committed_.end());
  newest_[0] = attempt_.copy0;
  newest_[1] = cmd.oob;
  newest_pua_[0] = attempt_.copy0_pua;
  newest_pua_[1] = cmd.pua;
  CkptBench::Record record;
  record.oob = attempt_.copy0;
  record.start = attempt_.start;
  record.issued = bench_.now();
  record.done = bench_.now();
  record.pbs = committed_;
  bench_.record_committed(record);
  attempt_ = Attempt{};
}

// ---------------------------------------------------------------------------
// Recovery's search, from doc/recovery.rst ("Commit record" and "Image")
// ---------------------------------------------------------------------------

AnchorLog::Kind AnchorLog::kind(uint64_t pua, Oob* oob) const {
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
    if (heads[a] == Head::kUsed && (active < 0 || first[a] > first[static_cast<unsigned>(active)])) {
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
  uint64_t best = 0;
  bool have = false;
  for (unsigned u = 0; u < kUnitsPerPb; ++u) {
    Oob oob;
    const Kind read = kind((anchor_pb(found.anchor) << 10) | u, &oob);
    if (read == Kind::kErased) break;
    walk.push_back({u, read});
    if (read == Kind::kValid && (!have || oob.seq > best)) {
      best = oob.seq;
      have = true;
      found.record = oob;
      found.unit = u;
    }
  }
  unsigned last_valid = 0;
  for (const auto& [u, read] : walk) {
    Oob oob;
    if (read == Kind::kValid && kind((anchor_pb(found.anchor) << 10) | u, &oob) == Kind::kValid &&
        oob.seq == best) {
      last_valid = u;
    }
  }
  unsigned behind = 0;
  for (const auto& [u, read] : walk) behind += u > last_valid && read == Kind::kUnreadable;
  if (behind >= 2) {
    found.why = std::to_string(behind) + " unreadable units after the newest record in anchor " +
                std::to_string(found.anchor);
    return found;
  }
  const RecordOob record = record_oob(found.record);
  for (unsigned a = 0; a < kAnchorCount; ++a) {
    if (a != found.anchor && heads[a] == Head::kSuspect && ((record.anchor_bad >> a) & 1) == 0) {
      found.why = "anchor " + std::to_string(a) + " is suspect and not marked bad";
      return found;
    }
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
    bool have_next = false;
    for (uint64_t u = uint64_t{k} << 10; u < units_ && u < (uint64_t{k} + 1) << 10; ++u) {
      const FlashModel::Unit* unit = bench_.flash.unit((pb << 10) | (u & 1023));
      const ImageOob fields = unit == nullptr ? ImageOob{} : image_oob(unit->oob);
      if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed ||
          unit->unreadable || fields.stream != ckpt::kStreamCkpt ||
          fields.generation != best || fields.index != k) {
        found.why = "image unit " + std::to_string(u) + " of generation " +
                    std::to_string(best) + " in PB " + std::to_string(pb) + " does not read back";
        return found;
      }
      if (!have_next) next = fields.next;
      have_next = true;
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
  formatting_ = true;
  format_erases_.clear();
  active_ = kAnchorCount - 1;
  write_point_ = 0;
  home_ = -1;
  leave_ = true;
  bad_mask_ = 0;
  want_ = Want::kNothing;
  committed_.clear();
  newest_[0].reset();
  newest_[1].reset();
  attempt_ = Attempt{};
  releases_.clear();
  recovery_erases_.clear();
  last_generation_ = 0;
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
}

void AnchorLog::power_cycle() {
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
    const std::optional<CkptBench::Record> newest = bench_.newest();
    if (!newest || newest->oob.seq != found.record.seq) {
      CkptBench::Record record;
      record.oob = found.record;
      record.pbs = found.image;
      bench_.record_found(record);
    }

    // The log state recovery hands over: the active anchor is home and is left
    active_ = static_cast<int>(found.anchor);
    home_ = active_;
    leave_ = true;
    bad_mask_ = record_oob(found.record).anchor_bad;
    committed_ = found.image;
    last_generation_ = found.record.seq;
    generation_known_ = true;
    bench_.image_pbs = std::set<uint64_t>(committed_.begin(), committed_.end());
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
  bench_.check(!pending_releases(), std::to_string(releases_.size()) +
                                        " image PBs not erased when the checkpoint ended, PB " +
                                        std::to_string(releases_.empty() ? 0 : *releases_.begin()) +
                                        " first");
}

// ---------------------------------------------------------------------------
// Settings and helpers
// ---------------------------------------------------------------------------

// 8 LBs, a 64 KiB heap and 12 PBs: an image of 19 units in one PB
Drive anchor_drive() {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 12;
  drive.area_pbs = 0;
  drive.anchors = true;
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
  }
  return loaded;
}

// Block table state of a PB, read from DRAM after a flush
unsigned entry_state(CkptBench& bench, uint64_t pb) {
  bench.flush();
  const uint64_t entry = bench.env.drive_config().block_base + 32 * pb;
  return (bench.env.dram().read_word(entry + 4) >> 16) & 7;
}

// Every anchor PB erased by the rule of "Wear": once at format, once per 512
// records it takes, once per recovery and once per failed opening at most
void check_wear(CkptBench& bench, const AnchorLog& log, uint64_t checkpoints) {
  uint64_t total = 0;
  std::string counts;
  for (unsigned a = 0; a < kAnchorCount; ++a) {
    const FlashModel::Pb* block = bench.flash.pb(log.anchor_pb(a));
    const unsigned erases = block == nullptr ? 0 : block->erases;
    total += erases;
    counts += (a == 0 ? "" : ", ") + std::to_string(erases);
  }
  const uint64_t bound = kAnchorCount + checkpoints / 512 + 1 + log.recoveries() +
                         log.anchor_erase_fails();
  bench.report(std::to_string(checkpoints) + " records after " + std::to_string(log.recoveries()) +
               " recoveries: anchor erases " + counts + " (" + std::to_string(log.openings()) +
               " openings), " + std::to_string(log.release_erases()) + " image PBs released");
  bench.check(total == kAnchorCount + log.openings(),
              "anchor PBs erased " + std::to_string(total) + " times, format and " +
                  std::to_string(log.openings()) + " openings give " +
                  std::to_string(kAnchorCount + log.openings()));
  bench.check(total <= bound, "anchor PBs erased " + std::to_string(total) + " times for " +
                                  std::to_string(checkpoints) + " records, the wear rule allows " +
                                  std::to_string(bound));
}

}  // namespace

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// More records than one anchor holds, with power cut during the opening of the
// next anchor, during image programs and during each record copy
int test_anchor_log(const Args& args) {
  Drive drive = anchor_drive();
  const uint64_t extra = plusarg(args, "checkpoints", 24);
  return ckpt::run_ckpt_test("anchor_log", args, drive, [extra](CkptBench& bench) {
    AnchorLog log(bench);
    log.format();
    bench.check(log.active_anchor() == 0 && log.commits() == 1,
                "the checkpoint after the format did not commit in anchor 0");
    uint64_t checkpoints = log.commits();

    // Anchor 0 fills with 512 records
    while (log.active_anchor() == 0 && log.write_point() <= kLastRecordUnit) {
      if (checkpoints % 32 == 0) some_writes(bench, 48);
      log.checkpoint();
      ++checkpoints;
    }
    bench.check(log.write_point() == kUnitsPerPb && log.commits() == 512,
                "anchor 0 took " + std::to_string(log.commits()) + " records up to unit " +
                    std::to_string(log.write_point()) + ", want 512 up to unit 1,024");
    bench.check_invariants();

    // Power cut while the next checkpoint erases anchor 1
    some_writes(bench, 32);
    bench.start_checkpoint();
    bench.run_until([&] { return log.opening_in_flight(); }, 400000);
    bench.check(log.opening_in_flight(), "record 513 did not open anchor 1");
    bench.tick(bench.env.random() % 8);
    bench.report("power cut while anchor 1 is erased, cycle " + std::to_string(bench.now()));
    power_cycle_and_recover(bench, log);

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
          case 0: return log.image_in_flight() && log.image_issued() > cut_unit;
          case 1: return log.copy_in_flight(0);
          default: return log.copy_in_flight(1);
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

    // The log wraps to anchor 0 again
    for (uint64_t i = 0; i < extra; ++i) {
      if (i % 8 == 0) some_writes(bench, 24);
      log.checkpoint();
    }
    bench.check_invariants();
    check_wear(bench, log, log.commits());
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
    }
    power_cycle_and_recover(bench, log);
    some_writes(bench, 100);
    log.checkpoint();
    bench.check_invariants();
  });
}

// Anchor erases and record programs that fail: the anchor is marked bad and
// left out of the log for good, a failed copy is stepped over
int test_anchor_erase_fail(const Args& args) {
  Drive drive = anchor_drive();
  return ckpt::run_ckpt_test("anchor_erase_fail", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);

    // The first opening after the format fails, at anchor 0. The format's own
    // erase of anchor 0 comes first.
    unsigned erases = 0;
    bool failed_once = false;
    bench.before_command = [&](const FlashCmd& cmd) {
      if ((cmd.id >> 6) == ckpt::kClientCkpt && cmd.op == kFlashErase &&
          (cmd.pua >> 10) == log.anchor_pb(0) && ++erases == 2) {
        bench.flash.fail_erase_of(log.anchor_pb(0));
        failed_once = true;
      }
    };
    const uint32_t bad_before = bench.read_reg(THB_REG_BAD_BLOCKS);
    log.format();
    bench.check(failed_once, "the checkpoint after the format did not erase anchor 0");
    bench.check(log.anchor_bad() == 1 && log.active_anchor() == 1,
                "after the failed erase of anchor 0 the log is at anchor " +
                    std::to_string(log.active_anchor()) + " with mask " + hex(log.anchor_bad()));
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == bad_before,
                "BAD_BLOCKS counted the erase failure of an anchor");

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
    log.checkpoint();

    // Recoveries move the log on; anchor 0 is never opened again
    for (unsigned round = 0; round < 4; ++round) {
      some_writes(bench, 40);
      log.checkpoint();
      power_cycle_and_recover(bench, log);
      bench.check(log.anchor_bad() == 1, "the mask " + hex(log.anchor_bad()) +
                                             " lost anchor 0 after recovery");
    }
    const FlashModel::Pb* zero = bench.flash.pb(log.anchor_pb(0));
    bench.check(zero != nullptr && zero->erases == 2,
                "anchor 0 erased " + std::to_string(zero ? zero->erases : 0) +
                    " times, want the format's and the failed one");
    check_wear(bench, log, log.commits());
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

// The head of an older anchor reads uncorrectable throughout: it may be where
// the log went on, so recovery must fail
int test_anchor_suspect(const Args& args) {
  Drive drive = anchor_drive();
  return ckpt::run_ckpt_test("anchor_suspect", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    log.format();
    for (unsigned i = 0; i < 2; ++i) {
      some_writes(bench, 40);
      log.checkpoint();
    }
    const unsigned old_anchor = static_cast<unsigned>(log.active_anchor());
    const unsigned used = log.write_point();
    power_cycle_and_recover(bench, log);
    for (unsigned i = 0; i < 2; ++i) {
      some_writes(bench, 40);
      log.checkpoint();
    }
    bench.check(log.active_anchor() != static_cast<int>(old_anchor), "the log did not move on");
    for (unsigned unit = 0; unit < used; ++unit) {
      bench.flash.make_unreadable((log.anchor_pb(old_anchor) << 10) | unit);
    }
    const AnchorLog::Search search = log.search();
    bench.check(!search.ok, "the search ignores suspect anchor " + std::to_string(old_anchor));
    log.power_cycle();
    bench.check(!log.recover(), "recovery loaded a record with a suspect anchor");
  });
}

// GC waits on a victim that the newest checkpoint bars while the host waits at
// the reserve: the checkpoint GC asks for finds its image PB, and both go on
int test_anchor_gc_barred(const Args& args) {
  Drive drive = anchor_drive();
  drive.lb_count = 2;
  drive.reserve = 2;
  drive.pb_count = drive.reserve + 4 + 2;  // the smallest drive with an image of one PB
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
    power_cycle_and_recover(bench, log);
  });
}

// The free-space rule with checkpoints on: PB_COUNT below RESERVE + 4 + 2 * I
// is refused, one PB more formats and runs
int test_anchor_space_rule(const Args& args) {
  Drive drive = anchor_drive();
  drive.heap_size = 0x400000;  // two image PBs
  drive.reserve = 3;
  drive.pb_count = drive.reserve + 4 + 2 * 2;
  drive.gc_threshold = 0;
  return ckpt::run_ckpt_test("anchor_space_rule", args, drive, [](CkptBench& bench) {
    AnchorLog log(bench);
    const unsigned image_pbs = image_pbs_of(bench);
    bench.check(image_pbs == 2, "the image takes " + std::to_string(image_pbs) + " PBs, want 2");
    const uint32_t smallest = bench.drive.reserve + 4 + 2 * image_pbs;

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
    power_cycle_and_recover(bench, log);
  });
}

}  // namespace thb::top
