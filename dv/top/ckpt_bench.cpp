// Checkpoint bench of the top-level testbench
#include "ckpt_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <unordered_set>

#include "Vthb_top.h"
#include "verilated.h"
#include "vpi_user.h"
#include "write_ref.h"

namespace thb::top::ckpt {

namespace {

constexpr unsigned kOobBits = kFlashCplBits - 11;
constexpr unsigned kOobWords = (kOobBits + 31) / 32;
constexpr unsigned kStartBits = 1 + kSerialBits + kSeqBits + 3;

// Bit positions of thb_ckpt_record_t, from bit 0 up
struct RecordLayout {
  unsigned generation = 30;
  unsigned seq_next = generation + kSeqBits;
  unsigned start = seq_next + kSeqBits;
  unsigned serial_next = start + 3 * kStartBits;
  unsigned units = serial_next + 3 * kSerialBits;
  unsigned magic = units + 32;
  unsigned copy = magic + 40;
  unsigned image_head = copy + 1;
  unsigned image_pbs = image_head + 30;
  unsigned anchor_bad = image_pbs + 30;
  unsigned next_anchor = anchor_bad + 4;
  unsigned next_ready = next_anchor + 2;
  unsigned end = next_ready + 1;
};

// Image unit OOB (thb_ckpt_image_oob_t): next and index above the generation
constexpr unsigned kImageNext = 94;
constexpr unsigned kImageIndex = 124;
constexpr unsigned kImageEnd = 154;

struct ImageFields {
  uint64_t next = 0;
  uint64_t index = 0;
  bool zero = true;
};

ImageFields image_fields(const Oob& oob) {
  uint32_t words[kOobWords] = {};
  pack_oob(oob, words, 0);
  ImageFields fields;
  fields.next = get_field(words, kImageNext, 30);
  fields.index = get_field(words, kImageIndex, 30);
  for (unsigned bit = kImageEnd; bit < kOobBits && fields.zero; bit += 32) {
    fields.zero = get_field(words, bit, std::min(32u, kOobBits - bit)) == 0;
  }
  return fields;
}

}  // namespace

RecordFields record_fields(const Oob& oob) {
  RecordFields fields;
  fields.stream = oob.stream;
  fields.timestamp = oob.timestamp;
  fields.generation = oob.seq;
  uint32_t words[kOobWords] = {};
  pack_oob(oob, words, 0);
  const RecordLayout at;
  if (get_field(words, at.magic, 40) == kCkptMagic) {
    fields.seq_next = get_field(words, at.seq_next, kSeqBits);
    for (unsigned s = 0; s < 3; ++s) {
      const unsigned base = at.start + s * kStartBits;
      fields.start[s].slot = static_cast<unsigned>(get_field(words, base, 3));
      fields.start[s].seq = get_field(words, base + 3, kSeqBits);
      fields.start[s].serial = get_field(words, base + 3 + kSeqBits, kSerialBits);
      fields.start[s].valid = get_field(words, base + 3 + kSeqBits + kSerialBits, 1) != 0;
      fields.serial_next[s] = get_field(words, at.serial_next + s * kSerialBits, kSerialBits);
    }
    fields.units = get_field(words, at.units, 32);
    fields.magic = kCkptMagic;
    fields.copy = static_cast<unsigned>(get_field(words, at.copy, 1));
    fields.image_head = get_field(words, at.image_head, 30);
    fields.image_pbs = get_field(words, at.image_pbs, 30);
    fields.anchor_bad = static_cast<unsigned>(get_field(words, at.anchor_bad, 4));
    fields.next_anchor = static_cast<unsigned>(get_field(words, at.next_anchor, 2));
    fields.next_ready = get_field(words, at.next_ready, 1) != 0;
    for (unsigned bit = at.end; bit < kOobBits && fields.zero; bit += 32) {
      fields.zero = get_field(words, bit, std::min(32u, kOobBits - bit)) == 0;
    }
    return fields;
  }

  // Older layout over the slots
  fields.overlay = false;
  fields.seq_next = oob.slots[3].lpn;
  fields.units = oob.slots[3].src_pua;
  fields.magic = oob.slots[7].lpn;
  for (unsigned s = 0; s < 3; ++s) {
    fields.start[s].valid = (oob.slots[s].src_pua >> 32) & 1;
    fields.start[s].serial = oob.slots[s].src_pua & 0xffffffffull;
    fields.start[s].seq = oob.slots[s].lpn;
    fields.start[s].slot = oob.slots[s].src_slot;
    fields.serial_next[s] = oob.slots[4 + s].lpn;
  }
  fields.zero = oob.open_serial == 0 && oob.count == 0 && oob.end_offset == 0;
  for (unsigned s = 0; s < 3; ++s) fields.zero = fields.zero && oob.slots[s].offset == 0;
  return fields;
}

Oob record_oob(const RecordFields& fields) {
  Oob oob;
  oob.stream = fields.stream;
  oob.timestamp = fields.timestamp;
  oob.seq = static_cast<decltype(oob.seq)>(fields.generation);
  if (fields.overlay) {
    uint32_t words[kOobWords] = {};
    pack_oob(oob, words, 0);
    const RecordLayout at;
    put_field(words, at.seq_next, kSeqBits, fields.seq_next);
    for (unsigned s = 0; s < 3; ++s) {
      const unsigned base = at.start + s * kStartBits;
      put_field(words, base, 3, fields.start[s].slot);
      put_field(words, base + 3, kSeqBits, fields.start[s].seq);
      put_field(words, base + 3 + kSeqBits, kSerialBits, fields.start[s].serial);
      put_field(words, base + 3 + kSeqBits + kSerialBits, 1, fields.start[s].valid);
      put_field(words, at.serial_next + s * kSerialBits, kSerialBits, fields.serial_next[s]);
    }
    put_field(words, at.units, 32, fields.units);
    put_field(words, at.magic, 40, fields.magic);
    put_field(words, at.copy, 1, fields.copy);
    put_field(words, at.image_head, 30, fields.image_head);
    put_field(words, at.image_pbs, 30, fields.image_pbs);
    put_field(words, at.anchor_bad, 4, fields.anchor_bad);
    put_field(words, at.next_anchor, 2, fields.next_anchor);
    put_field(words, at.next_ready, 1, fields.next_ready ? 1 : 0);
    return unpack_oob(words, 0);
  }
  oob.slots[3].lpn = fields.seq_next;
  oob.slots[3].src_pua = fields.units;
  oob.slots[7].lpn = fields.magic;
  for (unsigned s = 0; s < 3; ++s) {
    oob.slots[s].src_pua =
        (uint64_t{fields.start[s].valid} << 32) | (fields.start[s].serial & 0xffffffffull);
    oob.slots[s].lpn = fields.start[s].seq;
    oob.slots[s].src_slot = fields.start[s].slot;
    oob.slots[4 + s].lpn = fields.serial_next[s];
  }
  return oob;
}

Env::Options ckpt_options(uint64_t seed, const Drive& drive) {
  Env::Options options = options_for(seed);
  options.regions.lb_count = drive.lb_count;
  options.regions.heap_size = drive.heap_size;
  options.flash_ready = 0.9;
  options.flash.cpl_valid = 0.9;
  options.flash.program_min = 20;
  options.flash.program_max = 120;
  options.flash.erase_min = 10;
  options.flash.erase_max = 80;
  options.flash.read_min = 10;
  options.flash.read_max = 60;
  options.flash.pb_limit = drive.pb_count + (drive.ckpt_on ? 4 : 0);
  if (drive.ckpt_on) options.flash.garble_cut_from = drive.pb_count;
  options.watchdog = drive.watchdog;
  options.max_cycles = drive.max_cycles;
  options.drive.pb_count = drive.pb_count;
  options.drive.gc_threshold = drive.gc_threshold;
  options.drive.reserve = drive.reserve;
  options.drive.batch_timeout = drive.batch_timeout;
  options.drive.ts_prescale = drive.ts_prescale;
  return options;
}


// DRAM address of every image unit: directory, heap, heap metadata, block table
std::vector<uint64_t> image_layout(const ref::Regions& regions, const DriveConfig& config) {
  const uint64_t meta = 64 * std::min<uint64_t>(regions.heap_size >> 13, uint64_t{1} << 23);
  const std::pair<uint64_t, uint64_t> parts[] = {
      {regions.dir_base, 4 * uint64_t{regions.lb_count}},
      {regions.heap_base, regions.heap_size},
      {config.heap_meta_base, meta},
      {config.block_base, 32 * uint64_t{config.pb_count}},
  };
  std::vector<uint64_t> units;
  for (const auto& [base, bytes] : parts) {
    for (uint64_t offset = 0; offset < bytes; offset += kPuBytes) units.push_back(base + offset);
  }
  return units;
}

CkptBench::CkptBench(Env& environment, const Drive& settings)
    : env(environment),
      top(environment.top()),
      flash(environment.flash()),
      drive(settings),
      image(image_layout(environment.regions(), environment.drive_config())),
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
  // The image in at most 1,024 PBs, and room for two of them and the spare
  // beyond the reserve
  if (drive.image_fits && drive.ckpt_on &&
      (image_pbs() > 1024 || drive.pb_count < drive.reserve + 5 + 2 * image_pbs())) {
    fail("the image of " + std::to_string(image.size()) + " units in " + std::to_string(image_pbs()) +
         " PBs does not fit PB_COUNT " + std::to_string(drive.pb_count));
  }
  in_reset_ = true;
  tick(8 + env.random() % 8);
  in_reset_ = false;
  last_progress_ = cycle_;
}

// ---------------------------------------------------------------------------
// Cycle loop
// ---------------------------------------------------------------------------

void CkptBench::tick(uint64_t cycles) {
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
    if (lu_trace && !in_reset_) trace_lus();

    // Transfers of this cycle
    axi_sample(top, master_);
    env.dram().step(master_, slave_, in_reset_);
    if (in_reset_) {
      env.check_reset_quiet();
    } else {
      host_sample();
      apb_sample();
      uint32_t cmd_words[kFlashCmdWords];
      for (unsigned word = 0; word < kFlashCmdWords; ++word) cmd_words[word] = top.flash_cmd_o[word];
      const bool issues = top.flash_cmd_valid_o && flash_ready_;
      const bool completes = flash_cpl_valid_ && top.flash_cpl_ready_o;
      std::vector<uint32_t> completed;
      if (completes) completed = cpl_words_;
      if (issues) flash_command(unpack_cmd(cmd_words));
      if (issues && before_command) before_command(unpack_cmd(cmd_words));
      const uint64_t events = flash.stats().commands + flash.stats().completions;
      flash.sample(top.flash_cmd_valid_o, cmd_words, top.flash_cpl_ready_o, cycle_);
      if (flash.stats().commands + flash.stats().completions != events) last_progress_ = cycle_;
      for (const std::string& error : flash.take_errors()) fail("flash: " + error);
      if (completes) {
        auto found = inflight_.find(static_cast<unsigned>(get_field(completed.data(), 0, 8)));
        const bool known = found != inflight_.end();
        const FlashCmd done = known ? found->second.cmd : FlashCmd{};
        flash_completion(completed.data());
        if (known && on_completion) {
          on_completion(done, static_cast<unsigned>(get_field(completed.data(), 8, 3)),
                        completed.data());
        }
      }
      if (issues && on_command) on_command(unpack_cmd(cmd_words));
    }

    top.clk_i = 1;
    top.eval();
    ++cycle_;
    top.contextp()->timeInc(1);
    if (pool_trace && !in_reset_) trace_pool();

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
           std::to_string(writes_ok_) + " writes answered, " + std::to_string(sizes_.size()) +
           " sizes unsent, flash " + std::to_string(flash.outstanding()) +
           " commands open, req_ready " + std::to_string(top.xlt_req_ready_o) + ")");
      throw TestAbort{};
    }
  }
}

bool CkptBench::run_until(const std::function<bool()>& done, uint64_t limit) {
  const uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) return false;
    tick();
  }
  return true;
}

void CkptBench::drain(uint64_t limit) {
  if (!run_until([this] { return host_idle(); }, limit)) {
    fail(std::to_string(outstanding()) + " requests still open after " + std::to_string(limit) +
         " cycles");
    throw TestAbort{};
  }
  tick(4);
}

// Host idle and no flash command for quiet cycles in a row
void CkptBench::settle(uint64_t quiet, uint64_t limit) {
  drain(limit);
  const uint64_t span = std::min<uint64_t>(limit, 600000);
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

void CkptBench::write(uint64_t lpn, unsigned size) {
  Ask ask;
  ask.op = kWrite;
  ask.lpn = lpn;
  ask.size = size;
  directed_.push_back(ask);
}

void CkptBench::lookup(uint64_t lpn) {
  Ask ask;
  ask.lpn = lpn;
  directed_.push_back(ask);
}

bool CkptBench::host_idle() const {
  if (req_valid_ || rel_valid_ || csz_valid_ || !sizes_.empty()) return false;
  if (online_ && (!directed_.empty() || (source_ && source_left_ != 0))) return false;
  for (const Tag& tag : tags_) {
    if (tag.state != kFree) return false;
  }
  return true;
}

unsigned CkptBench::outstanding() const {
  unsigned count = 0;
  for (const Tag& tag : tags_) count += tag.state == kOut;
  return count;
}

unsigned CkptBench::draw_size() {
  const double roll = static_cast<double>(env.random() % 1000000) / 1000000.0;
  if (roll < traffic.size_tiny) return 1 + static_cast<unsigned>(env.random() % 400);
  if (roll < traffic.size_tiny + traffic.size_medium) {
    return 400 + static_cast<unsigned>(env.random() % 3200);
  }
  return 4096;
}

int CkptBench::pick_tag() {
  unsigned free_tags[kTags];
  unsigned count = 0;
  for (unsigned tag = 0; tag < kTags; ++tag) {
    if (tags_[tag].state == kFree) free_tags[count++] = tag;
  }
  if (count == 0) return -1;
  return static_cast<int>(free_tags[env.random() % count]);
}

bool CkptBench::next_request(Ask& ask, unsigned& tag) {
  if (!online_ || outstanding() >= traffic.max_outstanding) return false;
  const int pick = pick_tag();
  if (pick < 0) return false;
  if (!directed_.empty()) {
    ask = directed_.front();
    directed_.pop_front();
  } else {
    if (!source_ || source_left_ == 0) return false;
    if (!source_(ask)) return false;
    --source_left_;
  }
  tag = static_cast<unsigned>(pick);
  return true;
}

void CkptBench::host_drive() {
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
      tags_[tag].state = kOut;
      tags_[tag].op = ask.op;
      tags_[tag].lpn = ask.lpn;
      tags_[tag].size_sent = false;
      tags_[tag].token = 0;
    }
  }
  top.xlt_req_valid_i = req_valid_;
  top.xlt_req_i = req_valid_ ? (uint64_t{req_.op & 1} << 46) | (uint64_t{req_tag_} << 40) |
                                   (req_.lpn & ((uint64_t{1} << 40) - 1))
                             : (env.random() & ((uint64_t{1} << 47) - 1));

  rsp_ready_ = env.chance(traffic.rsp_ready);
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

  // Compressed sizes, out of order
  if (!csz_valid_ && !sizes_.empty()) {
    std::vector<size_t> due;
    for (size_t i = 0; i < sizes_.size(); ++i) {
      if (sizes_[i].due <= cycle_) due.push_back(i);
    }
    if (!due.empty()) {
      const size_t pick = due[env.random() % due.size()];
      csz_ = sizes_[pick];
      sizes_.erase(sizes_.begin() + static_cast<long>(pick));
      csz_valid_ = true;
    }
  }
  top.csz_valid_i = csz_valid_;
  top.csz_i = csz_valid_ ? ((csz_.tag & 63) << 13) | (csz_.size & 0x1fff)
                         : static_cast<uint32_t>(env.random() & 0x7ffff);
}

void CkptBench::host_sample() {
  if (req_valid_ && top.xlt_req_ready_o) {
    req_valid_ = false;
    Tag& tag = tags_[req_tag_];
    tag.order = ++order_;
    tag.accepted = cycle_;
    if (req_.op == kWrite) {
      tag.size = req_.size != 0 ? req_.size : draw_size();
      tag.token = ++tokens_;
      Version version;
      version.order = tag.order;
      version.token = tag.token;
      lpns_[req_.lpn].versions.push_back(version);
      waiting_tokens_[tag.token] = req_tag_;
      const unsigned span = traffic.size_delay_max - traffic.size_delay_min + 1;
      sizes_.push_back({req_tag_, tag.size, cycle_ + traffic.size_delay_min + env.random() % span});
    }
    last_progress_ = cycle_;
  }

  if (top.xlt_rsp_valid_o && rsp_ready_) {
    const Response answer = unpack_response(top.xlt_rsp_o);
    response(answer.tag, answer.status, answer.pua, answer.slot);
    last_progress_ = cycle_;
  }

  if (rel_valid_ && top.rel_ready_o) {
    rel_valid_ = false;
    tags_[rel_tag_].state = kFree;
    last_progress_ = cycle_;
  }

  if (csz_valid_ && top.csz_ready_o) {
    csz_valid_ = false;
    tags_[csz_.tag].size_sent = true;
    last_progress_ = cycle_;
  }
}

void CkptBench::response(unsigned tag_index, unsigned status, uint64_t pua, unsigned slot) {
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
  if (status != kRspOk && (pua != 0 || slot != 0)) fail(what + ": " + rsp_name(status) + " with a location");
  if (on_answer) on_answer(tag.op, tag.lpn, status, tag.accepted);

  Lpn& state = lpns_[tag.lpn];
  uint64_t token = 0;
  const bool superseded = tag.op == kWrite && state.versions.back().order != tag.order;
  if (status == kRspOk && !superseded) {
    const FlashModel::Unit* unit = flash.unit(pua);
    if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed ||
        slot >= unit->oob.count || unit->oob.slots[slot].lpn != tag.lpn) {
      fail(what + ": answered with " + place(pua, slot) + ", which does not hold this LPN");
    } else {
      token = unit->tokens[slot];
    }
  }

  if (tag.op == kWrite) {
    waiting_tokens_.erase(tag.token);
    auto unit = token_unit_.find(tag.token);
    if (unit != token_unit_.end()) {
      HostUnit& host = host_units_[unit->second];
      if (host.open != 0 && --host.open == 0) host.committed_at = cycle_;
      token_unit_.erase(unit);
    }
    Version* version = nullptr;
    for (Version& candidate : state.versions) {
      if (candidate.order == tag.order) version = &candidate;
    }
    if (version == nullptr) {
      fail(what + ": no such write in the model");
      return;
    }
    version->at = cycle_;
    if (status == kRspOk) {
      if (!superseded && token != tag.token) {
        fail(what + ": answered with " + place(pua, slot) + ", which holds other data");
      }
      version->state = 1;
      ++writes_ok_;
      ++writes_since_reset_;
    } else {
      if (!accept_write_errors) fail(what + ": got " + rsp_name(status));
      version->state = 2;
      version->status = status;
      ++write_errors_;
    }
    for (size_t i = pending_.size(); i-- > 0;) {
      if (pending_[i].lpn == tag.lpn) judge(i);
    }
    return;
  }

  ++lookups_since_reset_;
  if (status == kRspErrMem && accept_lookup_errors) return;
  if (status != kRspOk && status != kRspUnmapped) {
    fail(what + ": got " + rsp_name(status));
    return;
  }
  Pending pending;
  pending.lpn = tag.lpn;
  pending.order = tag.order;
  pending.token = token;
  pending.location = ref::Location{status == kRspOk, pua, slot};
  pending.tag = tag_index;
  if (status == kRspOk && token == 0) return;  // reported above
  pending_.push_back(pending);
  judge(pending_.size() - 1);
}

// A lookup sees the last write accepted before it that was answered RspOk, or
// with none since the last power cycle, one of the data the LPN may have kept
// through it. Judged once the writes ahead of it are answered.
void CkptBench::judge(size_t index) {
  const Pending pending = pending_[index];
  Lpn& state = lpns_[pending.lpn];
  std::set<uint64_t> want = state.floor;
  bool answered = false;
  for (const Version& version : state.versions) {
    if (version.order > pending.order) break;
    if (version.state == 0) return;
    if (version.state == 1) {
      want = {version.token};
      answered = true;
    }
  }
  pending_.erase(pending_.begin() + static_cast<long>(index));
  const std::string what = "lookup tag " + std::to_string(pending.tag) + " lpn " +
                           lpn_text(pending.lpn);
  if (want.count(pending.token) == 0) {
    std::string text;
    if (pending.token == 0) {
      text = "got RspUnmapped";
    } else {
      text = "got " + place(pending.location.pua, pending.location.slot) + " holding write " +
             std::to_string(pending.token);
    }
    std::string wanted;
    for (uint64_t token : want) {
      wanted += std::string(wanted.empty() ? "" : " or ") +
                (token == 0 ? std::string("unmapped") : "write " + std::to_string(token));
    }
    fail(what + ": " + text + ", want " + wanted);
    return;
  }

  // What survived a power cycle is settled by the first lookup that sees it
  if (!answered) state.floor = {pending.token};
  if (collect_) seen_[pending.lpn] = pending.location;
}

std::set<uint64_t> CkptBench::possible(uint64_t lpn) const {
  auto found = lpns_.find(lpn);
  if (found == lpns_.end()) return {0};
  std::set<uint64_t> tokens = found->second.floor;
  for (const Version& version : found->second.versions) {
    if (version.state == 1) tokens = {version.token};
    if (version.state == 0) tokens.insert(version.token);
  }
  return tokens;
}

std::vector<CkptBench::WriteState> CkptBench::writes_to(uint64_t lpn) const {
  std::vector<WriteState> writes;
  auto found = lpns_.find(lpn);
  if (found == lpns_.end()) return writes;
  for (const Version& version : found->second.versions) {
    writes.push_back({version.token, version.state, version.status, version.at});
  }
  return writes;
}

std::optional<uint64_t> CkptBench::max_data_seq() const {
  std::optional<uint64_t> seq;
  for (const auto& [pbn, block] : flash.pbs()) {
    if (pbn >= drive.pb_count) continue;
    for (const auto& [index, unit] : block.units) {
      if (unit.state != FlashModel::UnitState::kProgrammed || unit.oob.stream == kStreamCkpt) continue;
      if (!seq || seq_older(*seq, unit.oob.seq)) seq = unit.oob.seq;
    }
  }
  return seq;
}

void CkptBench::check_answered() {
  unsigned count = 0;
  for (const auto& [lpn, state] : lpns_) {
    const std::set<uint64_t> tokens = possible(lpn);
    if (tokens.size() == 1 && *tokens.begin() == 0) continue;
    lookup(lpn);
    ++count;
  }
  drain();
  report(std::to_string(count) + " written LPNs looked up after the power cycle");
}

// ---------------------------------------------------------------------------
// Flash port
// ---------------------------------------------------------------------------

int64_t CkptBench::image_unit(const std::vector<uint64_t>& pbs, uint64_t pua) const {
  for (size_t index = 0; index < pbs.size(); ++index) {
    if (pbs[index] == (pua >> 10)) return static_cast<int64_t>(index * kUnitsPerPb + (pua & 1023));
  }
  return -1;
}

void CkptBench::flash_command(const FlashCmd& cmd) {
  inflight_[cmd.id] = {cmd, cycle_};
  const unsigned client = cmd.id >> 6;
  const uint64_t pb = cmd.pua >> 10;
  const int anchor = anchor_of(pb);
  if (trace) {
    std::string slots;
    for (unsigned slot = 0; cmd.op == kFlashProgram && slot < cmd.oob.count && slot < 8; ++slot) {
      const OobSlot& entry = cmd.oob.slots[slot];
      const uint64_t token = cmd.oob.stream == kStreamHost ? tags_[cmd.host_tag[slot]].token : 0;
      slots += " " + hex(entry.lpn) + (token != 0 ? "=" + std::to_string(token) : "<" + place(entry.src_pua, entry.src_slot));
    }
    std::printf("cycle %llu: client %u op %u PB %llu unit %llu DRAM %s stream %u seq %u serial %s%s\n",
                static_cast<unsigned long long>(cycle_), client, cmd.op,
                static_cast<unsigned long long>(pb), static_cast<unsigned long long>(cmd.pua & 1023),
                hex(cmd.dram_addr).c_str(), cmd.oob.stream, cmd.oob.seq, hex(cmd.oob.open_serial).c_str(),
                slots.c_str());
  }
  const bool copying = ckpt_.issued != 0 && !ckpt_.record_done && !ckpt_.failed;
  const std::string what = "flash command id " + std::to_string(cmd.id) + " op " +
                           std::to_string(cmd.op) + " at PB " + std::to_string(pb) + " unit " +
                           std::to_string(cmd.pua & 1023);

  switch (cmd.op) {
    case kFlashErase:
      if (!formatted_) return;
      if (anchor >= 0) {
        check(client == kClientCkpt, what + ": erase of an anchor from client " + std::to_string(client));
        if (newest_ && static_cast<int>(newest_->anchor) == anchor) {
          fail(what + ": a checkpoint erases anchor " + std::to_string(anchor) +
               ", which holds the newest record (generation " + std::to_string(newest_->oob.seq) + ")");
        }
        ckpt_.anchor_erase = true;
        return;
      }
      if (client == kClientCkpt) {
        check_release(pb);
        return;
      }
      if (client != kClientGc) {
        fail(what + ": erase of a data PB from client " + std::to_string(client));
        return;
      }
      check(!copying, what + ": GC erase while a checkpoint copies DRAM");
      check_erase(pb);
      return;

    case kFlashProgram:
      check(anchor < 0, what + ": FlashProgram into an anchor");
      check(image_held_.count(pb) == 0, what + ": data program into a PB that holds image units");
      check(!copying, what + ": data program while a checkpoint copies DRAM");
      if (client == kClientPacker && cmd.oob.stream == kStreamGc) ++gc_units_;
      if (client == kClientPacker && cmd.oob.stream == kStreamHost) {
        HostUnit& unit = host_units_[cmd.pua];
        unit = HostUnit{};
        unit.seq = cmd.oob.seq;
        for (unsigned slot = 0; slot < cmd.oob.count && slot < 8; ++slot) {
          const unsigned tag = cmd.host_tag[slot];
          if (tags_[tag].state != kOut || tags_[tag].op != kWrite) continue;
          unit.tokens.insert(tags_[tag].token);
          token_unit_[tags_[tag].token] = cmd.pua;
          ++unit.open;
        }
      }
      return;

    case kFlashProgramDram: {
      if (client != kClientCkpt) {
        fail(what + ": FlashProgramDram from client " + std::to_string(client));
        return;
      }
      if (anchor >= 0) {
        check(cmd.dram_addr == env.drive_config().ckpt_base,
              what + ": record copy from DRAM " + hex(cmd.dram_addr) + ", want CKPT_BASE");
        const RecordFields fields = record_fields(cmd.oob);
        if (fields.copy == 0) {
          record_program(cmd, static_cast<unsigned>(anchor));
        } else {
          check(ckpt_.copy0_done, what + ": copy 1 of the record before copy 0 completed");
          check(record_fields(ckpt_.record.oob).generation == fields.generation,
                what + ": copy 1 of generation " + std::to_string(fields.generation) +
                    " after copy 0 of another");
        }
        return;
      }
      const ImageFields fields = image_fields(cmd.oob);
      check(cmd.oob.stream == kStreamCkpt && fields.zero, what + ": image unit OOB is not an image unit's");
      const uint64_t unit = fields.index * kUnitsPerPb + (cmd.pua & 1023);
      if (fields.index >= image_pbs() || unit >= image.size()) {
        fail(what + ": image unit " + std::to_string(unit) + " beyond the image of " +
             std::to_string(image.size()) + " units");
        return;
      }
      image_program(cmd, fields.index, unit);
      return;
    }

    case kFlashReadDram: {
      if (client != kClientCkpt || anchor >= 0) {
        fail(what + ": FlashReadDram from client " + std::to_string(client) + " outside the image PBs");
        return;
      }
      check(recovering_, what + ": image read outside recovery");
      const int64_t unit = loadable_ ? image_unit(loadable_->pbs, cmd.pua) : -1;
      if (unit < 0 || static_cast<uint64_t>(unit) >= image.size()) {
        fail(what + ": image read outside the image of the newest record");
        return;
      }
      check(cmd.dram_addr == image[unit], what + ": image unit " + std::to_string(unit) +
                                              " read to " + hex(cmd.dram_addr) + ", want " +
                                              hex(image[unit]));
      ++recover_reads_;
      return;
    }

    default:
      return;
  }
}

void CkptBench::image_program(const FlashCmd& cmd, uint64_t index, uint64_t unit) {
  const uint64_t pb = cmd.pua >> 10;
  const std::string what = "image unit " + std::to_string(unit) + " in PB " + std::to_string(pb);
  if (unit == 0) {
    ckpt_ = Checkpoint{};
    ckpt_.start = cycle_;

    // Quiet point: nothing of the write path in flight
    for (const auto& [id, inflight] : inflight_) {
      const unsigned client = id >> 6;
      if (client == kClientPacker && inflight.cmd.op == kFlashProgram) {
        fail(what + ": the copy starts while the data program of unit " +
             std::to_string(inflight.cmd.pua & 1023) + " of PB " +
             std::to_string(inflight.cmd.pua >> 10) + " issued at cycle " +
             std::to_string(inflight.at) + " is in flight");
        break;
      }
      if (client == kClientGc && inflight.cmd.op == kFlashErase) {
        fail(what + ": the copy starts while GC erases PB " + std::to_string(inflight.cmd.pua >> 10));
        break;
      }
    }
  }
  check(unit == ckpt_.issued, what + ": issued after " + std::to_string(ckpt_.issued) +
                                  " image units, out of order");
  check(cmd.dram_addr == image[unit], what + ": from DRAM " + hex(cmd.dram_addr) + ", want " +
                                          hex(image[unit]));
  check(cmd.oob.seq > generation(), what + ": generation " + std::to_string(cmd.oob.seq) +
                                        " not above the newest record's");
  if (ckpt_.pbs.size() <= index) ckpt_.pbs.resize(index + 1, ~uint64_t{0});
  if (ckpt_.pbs[index] == ~uint64_t{0}) {
    ckpt_.pbs[index] = pb;
    check(image_held_.count(pb) == 0, what + ": a PB still holding another image");
    if (newest_) {
      for (uint64_t held : newest_->pbs) check(held != pb, what + ": a PB of the newest record's image");
    }
  }
  check(ckpt_.pbs[index] == pb, what + ": image PB " + std::to_string(index) + " was PB " +
                                    std::to_string(ckpt_.pbs[index]));
  check((cmd.pua & 1023) == 0 || ckpt_.unit0_done.count(pb) != 0,
        what + ": issued before unit 0 of its PB completed");
  image_held_.insert(pb);
  ++ckpt_.issued;
}

void CkptBench::record_program(const FlashCmd& cmd, unsigned anchor) {
  ++records_issued_;
  const std::string what = "commit record in anchor " + std::to_string(anchor);
  check(ckpt_.issued == image.size() && ckpt_.done == image.size(),
        what + ": programmed after " + std::to_string(ckpt_.done) + " of " +
            std::to_string(image.size()) + " image units completed");
  if (trace) {
    const RecordFields fields = record_fields(cmd.oob);
    std::string starts;
    for (unsigned s = 0; s < kStreams; ++s) {
      const RecordFields::Start& start = fields.start[s];
      starts += " start " + std::to_string(s) + " " +
                (start.valid ? "serial " + hex(start.serial) + " seq " + std::to_string(start.seq) +
                                   " slot " + std::to_string(start.slot)
                             : std::string("none")) +
                " serial_next " + hex(fields.serial_next[s]);
    }
    std::printf("cycle %llu: record generation %llu timestamp %u in anchor %u unit %llu seq_next %llu%s\n",
                static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(cmd.oob.seq),
                cmd.oob.timestamp, anchor, static_cast<unsigned long long>(cmd.pua & 1023),
                static_cast<unsigned long long>(fields.seq_next), starts.c_str());
  }
  ckpt_.record_issued = true;
  ckpt_.record.pbs = ckpt_.pbs;
  ckpt_.record.anchor = anchor;
  ckpt_.record.oob = cmd.oob;
  ckpt_.record.start = ckpt_.start;
  ckpt_.record.issued = cycle_;
  ckpt_.record.copy_pua = {cmd.pua, 0};
  check_record(ckpt_.record);

  // The chain: every image PB names the next, the last one none
  for (size_t index = 0; index < ckpt_.pbs.size(); ++index) {
    const FlashModel::Unit* first = flash.unit(ckpt_.pbs[index] << 10);
    if (first == nullptr) continue;
    const ImageFields fields = image_fields(first->oob);
    const uint64_t want = index + 1 < ckpt_.pbs.size() ? ckpt_.pbs[index + 1] : (uint64_t{1} << 30) - 1;
    check(fields.index == index && fields.next == want,
          what + ": image PB " + std::to_string(index) + " names index " + std::to_string(fields.index) +
              " and next " + std::to_string(fields.next) + ", want " + std::to_string(want));
  }
  check_image(ckpt_.pbs, ckpt_.start, cmd.oob.seq);

  // The image holds DRAM as it stands, since nothing writes it until the record completes
  unsigned reported = 0;
  for (uint64_t unit = 0; unit < image.size() && reported < 2; ++unit) {
    const FlashModel::Unit* stored = flash.unit(image_pua(ckpt_.pbs, unit));
    if (stored == nullptr || !stored->from_dram || stored->data.size() != kPuBytes / 4) {
      fail(what + ": image unit " + std::to_string(unit) + " is not in the flash");
      ++reported;
      continue;
    }
    for (unsigned i = 0; i < kPuBytes / 4; ++i) {
      const uint64_t addr = image[unit] + 4 * uint64_t{i};
      if (stored->data[i] != env.dram().read_word(addr)) {
        fail(what + ": image unit " + std::to_string(unit) + " holds " + hex(stored->data[i]) +
             " for DRAM " + hex(addr) + ", which now holds " + hex(env.dram().read_word(addr)));
        ++reported;
        break;
      }
    }
  }
}

// The image decoded from the flash against the map model: an LPN whose last
// write was answered before the copy began maps to that write's data, or to a
// write still open then, which may have committed before the quiet point
void CkptBench::check_image(const std::vector<uint64_t>& pbs, uint64_t start, uint32_t generation) {
  std::map<uint64_t, const std::vector<uint32_t>*> units;
  for (uint64_t unit = 0; unit < image.size(); ++unit) {
    const FlashModel::Unit* stored = flash.unit(image_pua(pbs, unit));
    if (stored == nullptr || stored->data.size() != kPuBytes / 4) return;
    units[image[unit]] = &stored->data;
  }
  auto word = [&units](uint64_t addr) -> uint32_t {
    auto found = units.upper_bound(addr);
    if (found == units.begin()) return 0;
    --found;
    if (addr - found->first >= kPuBytes) return 0;
    return (*found->second)[(addr - found->first) / 4];
  };
  const ref::Regions& regions = env.regions();
  std::map<uint32_t, ref::FlatLb> flats;
  for (uint32_t lbn = 0; lbn < regions.lb_count; ++lbn) {
    const uint32_t entry = word(regions.dir_base + 4 * uint64_t{lbn});
    if (entry == 0) continue;
    const uint64_t base = regions.heap_base + 16 * uint64_t{entry};
    auto read = [&word, base](uint64_t index) { return word(base + 4 * index); };
    const ref::StoredDescriptor stored = ref::read_stored(read, lbn);
    for (const std::string& fault : stored.faults) {
      fail("image of generation " + std::to_string(generation) + ", LB " + std::to_string(lbn) +
           ": " + fault);
    }
    if (stored.faults.empty()) flats[lbn] = ref::flat_of(stored.parsed.state);
  }

  unsigned reported = 0;
  for (const auto& [lpn, state] : lpns_) {
    std::set<uint64_t> want = state.floor;
    size_t first_open = 0;
    for (size_t i = 0; i < state.versions.size(); ++i) {
      const Version& version = state.versions[i];
      if (version.state == 1 && version.at < start) {
        want = {version.token};
        first_open = i + 1;
      }
    }
    for (size_t i = first_open; i < state.versions.size(); ++i) {
      if (state.versions[i].state != 2 || state.versions[i].at >= start) {
        want.insert(state.versions[i].token);
      }
    }
    const uint32_t lbn = static_cast<uint32_t>(lpn >> ref::kPosBits);
    auto flat = flats.find(lbn);
    ref::Location location;
    if (flat != flats.end()) location = flat->second[lpn & (ref::kLusPerLb - 1)];
    uint64_t token = 0;
    if (location.mapped) {
      const FlashModel::Unit* unit = flash.unit(location.pua);
      token = unit != nullptr && location.slot < 8 ? unit->tokens[location.slot] : ~uint64_t{0};
    }
    if (want.count(token) == 0 && reported++ < 4) {
      std::string wanted;
      for (uint64_t candidate : want) {
        wanted += std::string(wanted.empty() ? "" : " or ") +
                  (candidate == 0 ? std::string("unmapped") : "write " + std::to_string(candidate));
      }
      fail("image of generation " + std::to_string(generation) + " maps LPN " + lpn_text(lpn) +
           " to " + (location.mapped ? place(location.pua, location.slot) : std::string("nothing")) +
           " (write " + std::to_string(token) + "), want " + wanted);
    }
  }
}

// Commit record fields, computed from the configuration and what the flash
// port showed
void CkptBench::check_record(const Record& record) {
  const RecordFields fields = record_fields(record.oob);
  const std::string what = "commit record in anchor " + std::to_string(record.anchor);
  const uint32_t want_gen = generation() + 1;
  check(fields.stream == kStreamCkpt, what + ": stream " + std::to_string(fields.stream));
  check(fields.generation >= want_gen, what + ": generation " + std::to_string(fields.generation) +
                                           ", want " + std::to_string(want_gen) + " or more");
  check(fields.zero, what + ": bits outside the record's fields are not 0");
  check(fields.magic == kCkptMagic, what + ": magic " + hex(fields.magic));
  check(fields.units == image.size(), what + ": U = " + std::to_string(fields.units) +
                                          ", the configuration gives " +
                                          std::to_string(image.size()));
  check(fields.copy == 0, what + ": copy " + std::to_string(fields.copy) + " first");
  check(!record.pbs.empty() && fields.image_head == record.pbs[0] && fields.image_pbs == image_pbs() &&
            record.pbs.size() == image_pbs(),
        what + ": image head " + std::to_string(fields.image_head) + " and " +
            std::to_string(fields.image_pbs) + " PBs, the image took " + std::to_string(record.pbs.size()));
  check(!fields.next_ready || fields.next_anchor != record.anchor,
        what + ": names its own anchor as the prepared one");
  const uint64_t seq_next = fields.seq_next;
  const std::optional<uint64_t> highest = max_data_seq();
  check(!highest || seq_older(*highest, seq_next),
        what + ": seq_next " + std::to_string(seq_next) + " not above the programmed seq " +
            std::to_string(highest.value_or(0)));
  check(fields.timestamp >= max_timestamp_, what + ": timestamp " + std::to_string(fields.timestamp) +
                                                " before the last data program's " +
                                                std::to_string(max_timestamp_));
  for (unsigned s = 0; s < kStreams; ++s) {
    const RecordFields::Start& start = fields.start[s];
    const uint64_t serial_next = fields.serial_next[s];
    const std::string stream = what + ": stream " + std::to_string(s);
    check((serial_next >> (kSerialBits - 2)) == s,
          stream + " serial_next " + hex(serial_next) + " is not {s, n}");
    if (!start.valid) continue;
    const uint64_t serial = start.serial;
    check((serial >> (kSerialBits - 2)) == s,
          stream + " start serial " + hex(serial) + " is not {s, n}");
    check(serial_before(static_cast<uint32_t>(serial), static_cast<uint32_t>(serial_next)),
          stream + " start serial " + hex(serial) + " not below serial_next " + hex(serial_next));
    check(!seq_before(static_cast<uint32_t>(seq_next), static_cast<uint32_t>(start.seq)),
          stream + " start seq " + std::to_string(start.seq) + " above seq_next " +
              std::to_string(seq_next));
  }
}

void CkptBench::flash_completion(const uint32_t* words) {
  const unsigned id = static_cast<unsigned>(get_field(words, 0, 8));
  const unsigned status = static_cast<unsigned>(get_field(words, 8, 3));
  auto found = inflight_.find(id);
  if (found == inflight_.end()) return;
  const FlashCmd cmd = found->second.cmd;
  inflight_.erase(found);
  const unsigned client = cmd.id >> 6;
  const uint64_t pb = cmd.pua >> 10;
  const int anchor = anchor_of(pb);
  if (trace && status != kFlashOk) {
    std::printf("cycle %llu: client %u op %u PB %llu unit %llu completes with status %u\n",
                static_cast<unsigned long long>(cycle_), client, cmd.op,
                static_cast<unsigned long long>(pb), static_cast<unsigned long long>(cmd.pua & 1023), status);
  }
  if (cmd.op == kFlashErase && client == kClientGc) {
    ++gc_erases_;
    host_units_.erase(host_units_.lower_bound(pb << 10), host_units_.lower_bound((pb + 1) << 10));
  }
  if (cmd.op == kFlashProgram && status == kFlashOk) {
    max_timestamp_ = std::max(max_timestamp_, cmd.oob.timestamp);
  }
  if (cmd.op == kFlashErase && anchor >= 0) ckpt_.anchor_erase = false;
  if (cmd.op != kFlashProgramDram || client != kClientCkpt) return;
  if (anchor < 0) {
    if (status != kFlashOk) {
      ckpt_.failed = true;
      retired_images_.insert(pb);
      return;
    }
    ++ckpt_.done;
    if ((cmd.pua & 1023) == 0) ckpt_.unit0_done.insert(pb);
    return;
  }
  if (status != kFlashOk || !ckpt_.record_issued) return;
  const RecordFields fields = record_fields(cmd.oob);
  if (fields.copy == 0) {
    // A record with copy 0 is the one recovery takes, committed or not
    ckpt_.copy0_done = true;
    ckpt_.record.copy_pua[0] = cmd.pua;
    ckpt_.record.oob = cmd.oob;
    loadable_ = ckpt_.record;
    return;
  }
  ckpt_.record_done = true;
  ckpt_.record.done = cycle_;
  ckpt_.record.copy_pua[1] = cmd.pua;
  records_.push_back(ckpt_.record);
  newest_ = ckpt_.record;
  loadable_ = ckpt_.record;
  since_reset_ = ckpt_.record;
  if (!first_since_reset_) first_since_reset_ = ckpt_.record;
  ++records_since_reset_;
}

// A release erases a PB of a replaced or failed image, never one of the
// image recovery would load. A PB holding data is a victim GC set aside, and
// its erase must keep the rules of a GC erase.
void CkptBench::check_release(uint64_t pb) {
  const std::string what = "checkpoint erase of data PB " + std::to_string(pb);
  if (loadable_) {
    for (uint64_t held : loadable_->pbs) {
      check(held != pb, what + ": a PB of the image of generation " +
                            std::to_string(loadable_->oob.seq) + ", which recovery would load");
    }
  }
  const FlashModel::Pb* block = flash.pb(pb);
  bool data = false;
  if (block != nullptr) {
    for (const auto& [index, unit] : block->units) {
      data = data || (unit.state == FlashModel::UnitState::kProgrammed && unit.oob.stream != kStreamCkpt);
    }
  }
  if (data) {
    check(image_held_.count(pb) == 0, what + ": it also holds checkpoint image units");
    check_erase(pb);
  }
  image_held_.erase(pb);
}

// A GC erase must wait for a checkpoint that no longer needs the PB (erase
// bar) and must lose no data the host can still reach
void CkptBench::check_erase(uint64_t pb) {
  const std::string what = "GC erase of PB " + std::to_string(pb);
  check(image_held_.count(pb) == 0, what + ", which holds checkpoint image units");
  // With checkpoints off no floor bars an erase
  if (!drive.ckpt_on) return;
  const FlashModel::Pb* block = flash.pb(pb);
  if (block == nullptr) return;
  const FlashModel::Unit* first = nullptr;
  for (const auto& [index, unit] : block->units) {
    if (unit.state == FlashModel::UnitState::kProgrammed) {
      first = &unit;
      break;
    }
  }
  if (!since_reset_) {
    fail(what + " before a checkpoint committed since the last reset or format");
  } else if (first != nullptr) {
    const Record& newest = *since_reset_;
    const unsigned stream = first->oob.stream;
    const uint32_t serial = first->oob.open_serial;
    if (stream < kStreams) {
      const uint64_t floor = record_fields(newest.oob).floor(stream);
      check(serial_before(serial, static_cast<uint32_t>(floor)),
            what + ": its serial " + hex(serial) + " is at or above the floor " + hex(floor) +
                " of generation " + std::to_string(newest.oob.seq));
    }
    for (const auto& [index, unit] : block->units) {
      if (unit.state != FlashModel::UnitState::kProgrammed) continue;
      const uint64_t pua = (pb << 10) | index;
      if (unit.programmed_at >= newest.start) {
        fail(what + ": unit " + std::to_string(index) + " completed at cycle " +
             std::to_string(unit.programmed_at) + ", after the copy of generation " +
             std::to_string(newest.oob.seq) + " began at " + std::to_string(newest.start));
        break;
      }
      auto host = host_units_.find(pua);
      if (host != host_units_.end() &&
          (host->second.committed_at == 0 || host->second.committed_at >= newest.start)) {
        fail(what + ": the writes of unit " + std::to_string(index) +
             " were answered after the copy of generation " + std::to_string(newest.oob.seq) +
             " began");
        break;
      }
    }
  }

  // Data the host can still reach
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
    for (unsigned slot = 0; slot < unit.oob.count && slot < 8 && reported < 4; ++slot) {
      const uint64_t token = unit.tokens[slot];
      if (token == 0 || elsewhere.count(token) != 0) continue;
      const uint64_t lpn = unit.oob.slots[slot].lpn;
      if (possible(lpn).count(token) != 0) {
        fail(what + " drops write " + std::to_string(token) + " of LPN " + lpn_text(lpn) +
             " at " + place((pb << 10) | index, slot) + ", which the LPN may still resolve to");
        ++reported;
      }
    }
  }
}

// ---------------------------------------------------------------------------
// Registers and commands
// ---------------------------------------------------------------------------

void CkptBench::apb_drive() {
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

void CkptBench::apb_sample() {
  if (apb_ == Apb::kSetup) {
    apb_ = Apb::kAccess;
  } else if (apb_ == Apb::kAccess && top.pready_o) {
    apb_rdata_ = top.prdata_o;
    apb_error_ = top.pslverr_o;
    apb_ = Apb::kDone;
  }
}

ApbResult CkptBench::apb(bool write, uint32_t addr, uint32_t data) {
  apb_write_ = write;
  apb_addr_ = addr;
  apb_data_ = data;
  apb_ = Apb::kSetup;
  if (!run_until([this] { return apb_ == Apb::kDone; }, 1000)) {
    fail("APB access to " + hex(addr) + " never completed");
    apb_ = Apb::kIdle;
    throw TestAbort{};
  }
  apb_ = Apb::kIdle;
  return {apb_rdata_, apb_error_};
}

uint32_t CkptBench::read_reg(uint32_t addr) {
  const ApbResult result = apb(false, addr);
  check(!result.slverr, "PSLVERR on read of " + hex(addr));
  return result.data;
}

void CkptBench::write_reg(uint32_t addr, uint32_t data) {
  const ApbResult result = apb(true, addr, data);
  check(!result.slverr, "PSLVERR on write of " + hex(addr));
}

// Every configuration register, with CTRL.ENABLE 0
void CkptBench::configure() {
  const ref::Regions& regions = env.regions();
  const DriveConfig& config = env.drive_config();
  auto wide = [this](uint32_t low, uint64_t value) {
    write_reg(low, static_cast<uint32_t>(value));
    write_reg(low + 4, static_cast<uint32_t>(value >> 32));
  };
  write_reg(THB_REG_CTRL, 0);
  wide(THB_REG_DIR_BASE_LO, regions.dir_base);
  wide(THB_REG_HEAP_BASE_LO, regions.heap_base);
  wide(THB_REG_HEAP_SIZE_LO, regions.heap_size);
  wide(THB_REG_HEAP_META_BASE_LO, config.heap_meta_base);
  wide(THB_REG_BLOCK_BASE_LO, config.block_base);
  wide(THB_REG_CKPT_BASE_LO, config.ckpt_base);
  write_reg(THB_REG_LB_COUNT, regions.lb_count);
  write_reg(THB_REG_PB_COUNT, drive.pb_count);
  write_reg(THB_REG_GC_THRESHOLD, drive.gc_threshold);
  write_reg(THB_REG_RESERVE, drive.reserve);
  write_reg(THB_REG_BATCH_TIMEOUT, drive.batch_timeout);
  write_reg(THB_REG_TS_PRESCALE, drive.ts_prescale);
  write_reg(kRegCkptOn, drive.ckpt_on ? 1 : 0);
  write_reg(kRegCkptPeriod, drive.ckpt_period);
  if (drive.scrub_period != 0) {
    write_reg(kRegScrubPeriod, drive.scrub_period);
    write_reg(kRegScrubAge, 0);
    write_reg(kRegScrubCount, 32);
    write_reg(kRegScrubScan, 16);
  }
  write_reg(THB_REG_IRQ_ENABLE, kIrqAll);
}

void CkptBench::format(bool in_use) {
  configure();
  write_reg(THB_REG_IRQ_STATUS, kIrqAll);
  flash.take_erase_log();
  flash.restart_order();
  formatted_ = false;
  online_ = false;
  records_.clear();
  newest_.reset();
  loadable_.reset();
  image_held_.clear();
  since_reset_.reset();
  first_since_reset_.reset();
  ckpt_ = Checkpoint{};

  // Format clears the directory, so every LPN reads unmapped afterwards. A
  // drive in use is formatted only with its host requests answered.
  check(host_idle(), "CMD.FORMAT while host requests are open");
  lpns_.clear();

  write_reg(THB_REG_CMD, kCmdFormat);
  const uint64_t start = cycle_;
  // Format reads the anchor heads one unit at a time, all 1,024 units of a
  // head that reads uncorrectable throughout
  const uint64_t limit = 50000 + 400 * uint64_t{drive.pb_count + 4} +
                         (drive.ckpt_on ? 4 * uint64_t{kUnitsPerPb} * 100 : 0);
  bool busy = true;
  while (busy && cycle_ - start < limit) {
    tick(64);
    busy = read_reg(THB_REG_STATUS) & kStatusFormatBusy;
  }
  if (busy) {
    fail("format still busy after " + std::to_string(limit) + " cycles");
    throw TestAbort{};
  }
  formatted_ = true;
  run_until([this] { return flash.idle(); }, 10000);

  // Data PBs erased once each and the anchors at least once, since the
  // checkpoint that follows format opens anchor 0 again
  const std::map<uint64_t, unsigned> erased = flash.take_erase_log();
  const uint64_t pbs = drive.pb_count + (drive.ckpt_on ? 4 : 0);
  for (uint64_t pb = 0; pb < pbs; ++pb) {
    auto found = erased.find(pb);
    check(found != erased.end() && (found->second == 1 || (pb >= drive.pb_count && found->second == 2)),
          "format did not erase PB " + std::to_string(pb) + " exactly once");
  }
  const uint64_t ckpt_start = cycle_;
  while ((read_reg(THB_REG_STATUS) & kStatusCkptBusy) && cycle_ - ckpt_start < 400000) tick(64);
  // A stream's request that waited at the command is served from the new
  // pool as its open PB, and the stream then asks for its spare as it does
  // whenever it opens a PB. Each of the three streams can have one request
  // out, so it ends with at most two PBs, both open with nothing programmed.
  // Format restarts the block-open serials, so a stream's PBs must carry the
  // counts 0 and 1 of its first grants.
  uint64_t granted = 0;
  if (in_use) {
    flush();
    const uint64_t base = env.drive_config().block_base;
    std::vector<std::vector<uint64_t>> counts(3);
    std::string listed;
    for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
      const uint64_t entry = base + 32 * pb;
      const uint32_t word0 = env.dram().read_word(entry);
      const uint32_t word1 = env.dram().read_word(entry + 4);
      const FlashModel::Pb* block = flash.pb(pb);
      if (((word1 >> 16) & 7) != 1 || word0 != 0 || (block != nullptr && block->lus != 0)) continue;
      const uint64_t serial =
          (uint64_t{env.dram().read_word(entry + 20)} << 32) | env.dram().read_word(entry + 8);
      const uint64_t stream = serial >> 62;
      const uint64_t count = serial & ((uint64_t{1} << 62) - 1);
      listed += " " + std::to_string(pb) + " (stream " + std::to_string(stream) + ", grant " +
                std::to_string(count) + ")";
      ++granted;
      if (stream < counts.size()) {
        counts[stream].push_back(count);
      } else {
        fail("PB " + std::to_string(pb) + " open after the format with serial stream " + std::to_string(stream));
      }
    }
    report(std::to_string(granted) + " PBs granted to waiting stream requests after the format:" +
           (listed.empty() ? std::string(" none") : listed));
    for (size_t stream = 0; stream < counts.size(); ++stream) {
      std::vector<uint64_t>& seen = counts[stream];
      std::sort(seen.begin(), seen.end());
      bool first = seen.size() <= 2;
      for (size_t i = 0; i < seen.size(); ++i) first = first && seen[i] == i;
      check(first, "stream " + std::to_string(stream) + ": " + std::to_string(seen.size()) +
                       " empty open PBs after the format, want its first one or two grants since the format");
    }
  }
  const uint32_t free_pbs = read_reg(THB_REG_FREE_PBS);
  const uint64_t want_free = drive.pb_count - (drive.ckpt_on ? image_pbs() : 0) - granted;
  check(free_pbs == want_free, "FREE_PBS " + std::to_string(free_pbs) + " after the format and its checkpoint, want " +
                                   std::to_string(want_free));
  write_reg(THB_REG_IRQ_STATUS, kIrqAll);
  enable(true);
  online_ = true;
}

// GC_THRESHOLD is locked while the block is enabled
void CkptBench::set_gc_threshold(uint32_t value) {
  drive.gc_threshold = value;
  enable(false);
  write_reg(THB_REG_GC_THRESHOLD, value);
  enable(true);
}

// CMD is refused while another command is busy, for example a checkpoint that
// GC asked for, so the write is tried again
void CkptBench::start_checkpoint() {
  if (ckpt_.record_done) ckpt_ = Checkpoint{};
  write_reg(THB_REG_IRQ_STATUS, kIrqCkptDone | kIrqCkptFail);
  fails_before_ = read_reg(kRegCkptFails);
  issued_before_ = records_issued_;
  generation_before_ = generation();
  for (unsigned attempt = 0;; ++attempt) {
    const ApbResult result = apb(true, THB_REG_CMD, kCmdCheckpoint);
    if (!result.slverr) break;
    const uint32_t status = read_reg(THB_REG_STATUS);
    if (attempt > 2000 || !(status & (kStatusCkptBusy | kStatusFlushBusy))) {
      fail("CMD.CHECKPOINT refused with STATUS " + hex(status));
      throw TestAbort{};
    }
    tick(64);
  }
  const uint32_t status = read_reg(THB_REG_STATUS);
  check(status & kStatusCkptBusy, "STATUS.CKPT_BUSY not set after CMD.CHECKPOINT");
}

void CkptBench::wait_checkpoint(bool expect_ok) {
  const uint64_t start = cycle_;
  while (read_reg(THB_REG_STATUS) & kStatusCkptBusy) {
    if (cycle_ - start > 2000000) {
      fail("STATUS.CKPT_BUSY still set 2,000,000 cycles after CMD.CHECKPOINT");
      throw TestAbort{};
    }
    tick(32);
  }
  tick(4);
  const uint32_t irq = read_reg(THB_REG_IRQ_STATUS);
  if (expect_ok) {
    check(irq & kIrqCkptDone, "IRQ_STATUS.CKPT_DONE not set after the checkpoint");
    check(!(irq & kIrqCkptFail), "IRQ_STATUS.CKPT_FAIL set by a checkpoint that should commit");
    check(generation() > generation_before_, "the checkpoint committed no record");
    check(read_reg(kRegCkptFails) == fails_before_, "CKPT_FAILS moved");
  } else {
    check(irq & kIrqCkptFail, "IRQ_STATUS.CKPT_FAIL not set after a failed checkpoint");
    check(!(irq & kIrqCkptDone), "IRQ_STATUS.CKPT_DONE set by a failed checkpoint");
    check(records_issued_ == issued_before_, "a failed checkpoint programmed a commit record");
    check(read_reg(kRegCkptFails) == fails_before_ + 1,
          "CKPT_FAILS " + std::to_string(read_reg(kRegCkptFails)) + ", want " +
              std::to_string(fails_before_ + 1));
  }
  check(read_reg(kRegCkpts) == records_since_reset_,
        "CKPTS " + std::to_string(read_reg(kRegCkpts)) + ", " +
            std::to_string(records_since_reset_) + " records committed since reset");
  check(read_reg(kRegCkptGen) == generation(), "CKPT_GEN " + std::to_string(read_reg(kRegCkptGen)) +
                                                   ", newest record is generation " +
                                                   std::to_string(generation()));
  write_reg(THB_REG_IRQ_STATUS, kIrqCkptDone | kIrqCkptFail);
  report("checkpoint ended after " + std::to_string(cycle_ - start) + " cycles, generation " +
         std::to_string(generation()));
}

void CkptBench::flush() {
  for (unsigned attempt = 0;; ++attempt) {
    const ApbResult result = apb(true, THB_REG_CMD, kCmdFlush);
    if (!result.slverr) break;
    if (attempt > 2000) {
      fail("CMD.FLUSH refused for 2,000 attempts");
      throw TestAbort{};
    }
    tick(64);
  }
  const uint64_t start = cycle_;
  while (read_reg(THB_REG_STATUS) & kStatusFlushBusy) {
    if (cycle_ - start > 500000) {
      fail("STATUS.FLUSH_BUSY still set 500,000 cycles after CMD.FLUSH");
      throw TestAbort{};
    }
    tick(32);
  }
  run_until([this] { return env.dram().idle(); }, 20000);
}

// DRAM is lost, the flash keeps its contents and forgets the commands in
// flight, and the command engine forgets every request not yet answered
void CkptBench::power_cycle() {
  ++power_cycles_;
  report("power cycle " + std::to_string(power_cycles_) + " at cycle " + std::to_string(cycle_) +
         ", " + std::to_string(outstanding()) + " requests open, " +
         std::to_string(flash.outstanding()) + " flash commands open");
  in_reset_ = true;
  online_ = false;
  flash.reset();
  env.dram().clear_injected_errors();
  env.dram().config().fill = AxiDram::kFillPattern;
  env.dram().clear_memory();

  // Writes not answered may or may not have reached flash and a descriptor,
  // and so may a write whose commit failed after its programs, since recovery
  // replays its units like any other
  for (auto& [lpn, state] : lpns_) {
    std::set<uint64_t> next = state.floor;
    for (const Version& version : state.versions) {
      const bool commit_error = version.status == kRspErrHeap || version.status == kRspErrMem ||
                                version.status == kRspErrDesc;
      if (version.state == 1) next = {version.token};
      if (version.state == 0 || (version.state == 2 && commit_error)) {
        next.insert(version.token);
        open_tokens_.insert(version.token);
      }
    }
    state.floor = next;
    state.versions.clear();
  }
  tags_.fill(Tag{});
  sizes_.clear();
  directed_.clear();
  pending_.clear();
  waiting_tokens_.clear();
  token_unit_.clear();
  req_valid_ = false;
  rel_valid_ = false;
  csz_valid_ = false;
  apb_ = Apb::kIdle;

  // A programmed unit whose writes were not all answered is replayed by recovery
  for (auto it = host_units_.begin(); it != host_units_.end();) {
    const FlashModel::Unit* unit = flash.unit(it->first);
    if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed) {
      it = host_units_.erase(it);
      continue;
    }
    if (it->second.open != 0) {
      it->second.open = 0;
      it->second.committed_at = cycle_;
    }
    ++it;
  }
  inflight_.clear();
  ckpt_ = Checkpoint{};
  // An image PB whose programs the reset cut before any completed holds
  // nothing, and recovery returns it without an erase
  for (auto it = image_held_.begin(); it != image_held_.end();) {
    const FlashModel::Pb* block = flash.pb(*it);
    bool programmed = false;
    if (block != nullptr) {
      for (const auto& [index, unit] : block->units) {
        programmed = programmed || unit.state == FlashModel::UnitState::kProgrammed;
      }
    }
    it = programmed ? std::next(it) : image_held_.erase(it);
  }
  since_reset_.reset();
  first_since_reset_.reset();
  records_since_reset_ = 0;
  max_timestamp_ = 0;
  writes_since_reset_ = 0;
  writes_open_ = 0;
  lookups_since_reset_ = 0;

  tick(8 + env.random() % 8);
  in_reset_ = false;
  last_progress_ = cycle_;
}

void CkptBench::forget_writes() {
  check(host_idle(), "host model reset with requests open");
  lpns_.clear();
  pending_.clear();
  waiting_tokens_.clear();
  token_unit_.clear();
  host_units_.clear();
}

void CkptBench::recover(bool expect_ok) { run_recovery(expect_ok ? 1 : 0); }

bool CkptBench::recover_either() { return run_recovery(-1); }

void CkptBench::recover_without_reset() {
  check(host_idle(), "CMD.RECOVER without a reset while host requests are open");
  first_since_reset_.reset();
  run_recovery(1);
}

void CkptBench::forge_record(const RecordFields& fields) {
  if (!newest_) {
    fail("no record to preset");
    throw TestAbort{};
  }
  Oob oob;
  for (unsigned copy = 0; copy < 2; ++copy) {
    const uint64_t pua = newest_->copy_pua[copy];
    if (copy == 1 && (pua == 0 || flash.unit(pua) == nullptr)) break;
    RecordFields written = fields;
    written.copy = copy;
    if (!flash.set_oob(pua, record_oob(written))) {
      fail("the record at " + place(pua, 0) + " is not on the flash");
      throw TestAbort{};
    }
    if (copy == 0) oob = record_oob(written);
  }
  newest_->oob = oob;
  if (!records_.empty()) records_.back().oob = oob;
  if (since_reset_) since_reset_->oob = oob;
  if (loadable_ && loadable_->oob.seq == newest_->oob.seq) loadable_->oob = oob;
}

// expect: 1 must recover, 0 must fail, -1 either
bool CkptBench::run_recovery(int expect) {
  configure();
  write_reg(THB_REG_IRQ_STATUS, kIrqAll);
  const uint32_t recoveries = read_reg(kRegRecoveries);
  const uint32_t recover_fails = read_reg(kRegRecoverFails);
  const std::optional<Record> loaded = loadable_;
  const std::pair<uint64_t, uint64_t> replay =
      loaded ? replayed_host_lus(*loaded) : std::pair<uint64_t, uint64_t>{0, 0};
  const uint64_t replayed = replay.first;
  recover_reads_ = 0;
  recovering_ = true;

  const uint64_t start = cycle_;
  const ApbResult result = apb(true, THB_REG_CMD, kCmdRecover);
  if (result.slverr) {
    fail("CMD.RECOVER refused with CTRL.ENABLE 0");
    throw TestAbort{};
  }
  check(read_reg(THB_REG_STATUS) & kStatusRecoverBusy,
        "STATUS.RECOVER_BUSY not set after CMD.RECOVER");
  const uint64_t limit = 3000000;
  while (read_reg(THB_REG_STATUS) & (kStatusRecoverBusy | kStatusCkptBusy)) {
    if (cycle_ - start > limit) {
      fail("recovery still busy after " + std::to_string(limit) + " cycles");
      throw TestAbort{};
    }
    tick(64);
  }
  recovering_ = false;
  tick(4);
  const uint32_t irq = read_reg(THB_REG_IRQ_STATUS);
  recovery_irq_ = irq;
  report("recovery ended after " + std::to_string(cycle_ - start) + " cycles, " +
         std::to_string(recover_reads_) + " image units read");
  const bool expect_ok = expect < 0 ? (irq & kIrqRecoverFail) == 0 : expect == 1;
  if (expect < 0) report(std::string("recovery ended with ") + (expect_ok ? "RECOVER_DONE" : "RECOVER_FAIL"));
  if (!expect_ok) {
    check(irq & kIrqRecoverFail, "IRQ_STATUS.RECOVER_FAIL not set");
    check(!(irq & kIrqRecoverDone), "IRQ_STATUS.RECOVER_DONE set with no valid record");
    check(read_reg(kRegRecoveries) == recoveries, "RECOVERIES moved on a failed recovery");
    check(read_reg(kRegRecoverFails) == recover_fails + 1, "RECOVER_FAILS did not count");
    if (expect == 0 && !loaded) check(recover_reads_ == 0, "image read with no valid record");
    return false;
  }

  check(irq & kIrqRecoverDone, "IRQ_STATUS.RECOVER_DONE not set after recovery");
  check(!(irq & kIrqRecoverFail), "IRQ_STATUS.RECOVER_FAIL set");
  check(read_reg(kRegRecoveries) == recoveries + 1, "RECOVERIES did not count the recovery");
  check(read_reg(kRegRecoverFails) == recover_fails, "RECOVER_FAILS moved");
  if (loaded) {
    check(recover_reads_ == image.size(),
          "recovery read " + std::to_string(recover_reads_) + " image units, want the " +
              std::to_string(image.size()) + " of generation " + std::to_string(loaded->oob.seq));
    if (recovery_ckpt_fails) {
      check(!first_since_reset_,
            "the checkpoint after recovery committed although it was made to fail");
      check(irq & kIrqCkptFail,
            "IRQ_STATUS.CKPT_FAIL not set after the checkpoint of the recovery");
    } else {
      check(first_since_reset_ && first_since_reset_->oob.seq == loaded->oob.seq + 1,
            "recovery did not end with a checkpoint of generation " +
                std::to_string(loaded->oob.seq + 1));
    }
  }
  check(read_reg(kRegCkptGen) == generation(), "CKPT_GEN " + std::to_string(read_reg(kRegCkptGen)) +
                                                   " after recovery, newest record is generation " +
                                                   std::to_string(generation()));
  writes_since_reset_ += replayed - replay.second;
  writes_open_ += replay.second;
  report(std::to_string(replayed) + " host LUs replayed, " + std::to_string(replay.second) +
         " of writes not answered RspOk");
  write_reg(THB_REG_IRQ_STATUS, kIrqAll);
  enable(true);
  online_ = true;
  Source source = std::move(source_);
  const uint64_t left = source_left_;
  source_left_ = 0;
  narrow();
  source_ = std::move(source);
  source_left_ = left;
  return true;
}

// Host LUs that recovery replays from the record, walked the way recovery
// walks them: a PB is placed by the serial of any readable unit, and its walk
// passes over failed and unreadable units and ends 31 units past the first
// erased one. Each LU of a write answered RspOk counts in WRITES, and the
// others may.
std::pair<uint64_t, uint64_t> CkptBench::replayed_host_lus(const Record& record) const {
  const RecordFields fields = record_fields(record.oob);
  const RecordFields::Start& start = fields.start[kStreamHost];
  const uint32_t floor = static_cast<uint32_t>(fields.floor(kStreamHost));
  const uint32_t start_seq = static_cast<uint32_t>(start.seq);
  auto readable = [](const FlashModel::Unit& unit) {
    return unit.state == FlashModel::UnitState::kProgrammed && !unit.unreadable;
  };
  uint64_t lus = 0;
  uint64_t open = 0;
  for (const auto& [pbn, block] : flash.pbs()) {
    if (pbn >= drive.pb_count) break;
    const FlashModel::Unit* first = nullptr;
    for (const auto& [index, unit] : block.units) {
      if (readable(unit)) {
        first = &unit;
        break;
      }
    }
    if (first == nullptr || first->oob.stream != kStreamHost) continue;
    const uint32_t serial = first->oob.open_serial;
    if (serial_before(serial, floor) || ((serial - floor) & kSerialCount) >= drive.pb_count) continue;
    // The walk reads on up to 31 units past the first erased one, where
    // programs that completed behind a cut one are replayed
    int erased_at = -1;
    for (unsigned index = 0; index < kUnitsPerPb; ++index) {
      if (erased_at >= 0 && index > static_cast<unsigned>(erased_at) + 31) break;
      auto unit = block.units.find(index);
      if (unit == block.units.end()) {
        if (erased_at < 0) erased_at = static_cast<int>(index);
        continue;
      }
      if (!readable(unit->second)) continue;
      const Oob& oob = unit->second.oob;
      const uint32_t first_seq = static_cast<uint32_t>(first_seq_of(oob, 0));
      if (seq_before(first_seq, start_seq)) continue;
      const unsigned skip = first_seq == start_seq ? start.slot : 0;
      for (unsigned slot = skip; slot < oob.count && slot < 8; ++slot) {
        ++lus;
        if (open_tokens_.count(unit->second.tokens[slot]) != 0) ++open;
      }
    }
  }
  return {lus, open};
}

// Looks up every LPN that had a write in flight at the power cycle, which
// settles what it kept
void CkptBench::narrow() {
  unsigned count = 0;
  for (const auto& [lpn, state] : lpns_) {
    if (state.floor.size() > 1 && state.versions.empty()) {
      lookup(lpn);
      ++count;
    }
  }
  drain();
  report(std::to_string(count) + " LPNs with a write in flight at the power cycle looked up");
}

// Pool, GC and checkpoint states through VPI, printed when they change. For
// reading a failure only, never for an expected value.
void CkptBench::trace_pool() {
  static const char* const kNames[] = {
      "u_blocks.u_list.free_count_q", "u_blocks.u_list.ckpt_need_i", "u_blocks.u_list.gc_held_i",
      "u_blocks.u_list.lent_q",       "u_blocks.u_list.gc_claim_q",  "u_blocks.u_list.pb_req_valid_i",
      "u_blocks.full_o",              "u_ckpt.state_q",              "u_ckpt.attempt_q",
      "u_gc.state_q",                 "u_gc.pbn_q"};
  constexpr size_t kCount = sizeof(kNames) / sizeof(kNames[0]);
  if (pool_probes_.empty()) {
    for (const char* name : kNames) {
      vpiHandle object = nullptr;
      for (const char* scope : {"thb_top.", "TOP.thb_top."}) {
        const std::string path = std::string(scope) + name;
        object = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
        if (object != nullptr) break;
      }
      if (object == nullptr) std::printf("pool trace: no %s\n", name);
      pool_probes_.push_back(object);
    }
  }
  std::string text;
  for (size_t i = 0; i < kCount; ++i) {
    s_vpi_value value;
    value.format = vpiIntVal;
    value.value.integer = -1;
    if (pool_probes_[i] != nullptr) vpi_get_value(static_cast<vpiHandle>(pool_probes_[i]), &value);
    const char* name = std::strrchr(kNames[i], '.') + 1;
    text += std::string(i == 0 ? "" : " ") + (i == 7 ? "ckpt." : i == 9 ? "gc." : "") + name + " " +
            std::to_string(value.value.integer);
  }
  if (text == pool_state_) return;
  pool_state_ = text;
  std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
}

// The LUs the update engine takes, from the packer or recovery, and its
// commits, sampled before the clock edge. For reading a failure only.
void CkptBench::trace_lus() {
  static const char* const kNames[] = {"upd_lu_valid", "upd_lu_ready", "upd_lu",
                                       "upd_commit_valid", "upd_commit_ready", "commit"};
  if (lu_probes_.empty()) {
    for (const char* name : kNames) {
      vpiHandle object = nullptr;
      for (const char* scope : {"thb_top.", "TOP.thb_top."}) {
        const std::string path = std::string(scope) + name;
        object = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
        if (object != nullptr) break;
      }
      if (object == nullptr) std::printf("LU trace: no %s\n", name);
      lu_probes_.push_back(object);
    }
  }
  auto words = [this](size_t index, uint32_t* out, unsigned count) {
    for (unsigned i = 0; i < count; ++i) out[i] = 0;
    if (lu_probes_[index] == nullptr) return;
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(static_cast<vpiHandle>(lu_probes_[index]), &value);
    const int size = vpi_get(vpiSize, static_cast<vpiHandle>(lu_probes_[index]));
    for (int i = 0; i < (size + 31) / 32 && i < static_cast<int>(count); ++i) out[i] = value.value.vector[i].aval;
  };
  uint32_t bits[8];
  words(0, bits, 1);
  const bool lu_valid = bits[0] & 1;
  words(1, bits, 1);
  if (lu_valid && (bits[0] & 1)) {
    words(2, bits, 8);
    std::printf("cycle %llu: LU stream %llu last %llu tag %llu lpn %s to %s from %s\n",
                static_cast<unsigned long long>(cycle_),
                static_cast<unsigned long long>(get_field(bits, 165, 2)),
                static_cast<unsigned long long>(get_field(bits, 164, 1)),
                static_cast<unsigned long long>(get_field(bits, 158, 6)),
                hex(get_field(bits, 118, 40)).c_str(),
                place(get_field(bits, 78, 40), static_cast<unsigned>(get_field(bits, 75, 3))).c_str(),
                place(get_field(bits, 35, 40), static_cast<unsigned>(get_field(bits, 32, 3))).c_str());
  }
  words(3, bits, 1);
  const bool commit_valid = bits[0] & 1;
  words(4, bits, 1);
  if (commit_valid && (bits[0] & 1)) {
    words(5, bits, 2);
    std::printf("cycle %llu: commit tag %llu status %llu at %s\n", static_cast<unsigned long long>(cycle_),
                static_cast<unsigned long long>(get_field(bits, 47, 6)),
                static_cast<unsigned long long>(get_field(bits, 43, 4)),
                place(get_field(bits, 0, 40), static_cast<unsigned>(get_field(bits, 40, 3))).c_str());
  }
}

// ---------------------------------------------------------------------------
// End checks
// ---------------------------------------------------------------------------

std::vector<uint32_t> CkptBench::dram_descriptor(uint32_t entry) {
  if (entry == 0) return {};
  const uint64_t start = env.regions().heap_base + 16 * uint64_t{entry};
  AxiDram& dram = env.dram();
  auto word = [&dram, start](uint64_t index) { return dram.read_word(start + 4 * index); };
  const ref::Parsed parsed = ref::parse_descriptor(word);
  const unsigned total = std::min<unsigned>(std::max<unsigned>(parsed.total_words, 4), 2048);
  std::vector<uint32_t> words;
  for (unsigned i = 0; i < total; ++i) words.push_back(word(i));
  return words;
}

void CkptBench::check_counters() {
  const uint32_t writes = read_reg(THB_REG_WRITES);
  if (writes_open_ == 0) {
    check(writes == writes_since_reset_, "WRITES " + std::to_string(writes) + ", want " +
                                             std::to_string(writes_since_reset_));
  } else {
    check(writes >= writes_since_reset_ && writes <= writes_since_reset_ + writes_open_,
          "WRITES " + std::to_string(writes) + ", want " + std::to_string(writes_since_reset_) +
              " to " + std::to_string(writes_since_reset_ + writes_open_));
  }
  const uint32_t lookups = read_reg(THB_REG_LOOKUPS);
  check(lookups == lookups_since_reset_, "LOOKUPS " + std::to_string(lookups) + ", want " +
                                             std::to_string(lookups_since_reset_));
  const uint32_t ckpts = read_reg(kRegCkpts);
  check(ckpts == records_since_reset_, "CKPTS " + std::to_string(ckpts) + ", " +
                                           std::to_string(records_since_reset_) +
                                           " records committed since reset");
  const uint32_t gen = read_reg(kRegCkptGen);
  check(gen == generation(), "CKPT_GEN " + std::to_string(gen) + ", newest record is generation " +
                                 std::to_string(generation()));
}

// The three invariants on an idle drive. CMD.FLUSH first, so DRAM holds what
// the design holds.
void CkptBench::check_invariants(unsigned max_lookups) {
  // GC can hold a victim until a checkpoint lifts its erase bar
  const uint32_t busy = THB_STATUS_GC_BUSY_MASK | THB_STATUS_SCRUB_BUSY_MASK | kStatusCkptBusy;
  auto wait_quiet = [this, busy] {
    settle(4000, 3000000);
    const uint64_t start = cycle_;
    while (read_reg(THB_REG_STATUS) & busy) {
      if (cycle_ - start > 2000000) {
        fail("GC, scrub or a checkpoint still busy 2,000,000 cycles into the end checks");
        break;
      }
      tick(256);
    }
    settle(4000, 3000000);
  };
  wait_quiet();
  check(pending_.empty(), std::to_string(pending_.size()) + " lookups wait for writes ahead of them");

  // Invariant 1: every LPN resolves to data it may hold
  std::vector<uint64_t> lpns;
  for (const auto& [lpn, state] : lpns_) {
    const std::set<uint64_t> tokens = possible(lpn);
    if (!(tokens.size() == 1 && *tokens.begin() == 0)) lpns.push_back(lpn);
  }
  std::sort(lpns.begin(), lpns.end());
  if (lpns.size() > max_lookups) {
    fail("the end checks look up " + std::to_string(max_lookups) + " LPNs, " +
         std::to_string(lpns.size()) + " were written");
    lpns.resize(max_lookups);
  }
  // A checkpoint request held back by the retry delay shows in no busy bit,
  // and the checkpoint can start in the middle of these checks and take a
  // PB. We therefore take the lookups and the block table again until no
  // flash command was issued and nothing was busy across them.
  struct EntryWords {
    uint32_t word0;
    uint32_t word1;
    uint64_t serial;
  };
  const ref::Regions& regions = env.regions();
  const DriveConfig& config = env.drive_config();
  AxiDram& dram = env.dram();
  std::vector<EntryWords> entries;
  uint32_t free_pbs = 0;
  for (unsigned attempt = 0;; ++attempt) {
    const uint64_t commands = flash.stats().commands;
    const Traffic saved = traffic;
    traffic.rsp_ready = 1.0;
    traffic.release_min = 0;
    traffic.release_max = 4;
    seen_.clear();
    collect_ = true;
    for (uint64_t lpn : lpns) lookup(lpn);
    drain();
    collect_ = false;
    traffic = saved;
    flush();

    entries.clear();
    for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
      const uint64_t entry = config.block_base + 32 * pb;
      // The serial's upper half is in word 5 once serials are 64 bits
      uint64_t serial = dram.read_word(entry + 8);
      if (kSerialBits > 32) serial |= uint64_t{dram.read_word(entry + 20)} << 32;
      entries.push_back({dram.read_word(entry), dram.read_word(entry + 4), serial});
    }
    free_pbs = read_reg(THB_REG_FREE_PBS);
    const bool quiet = !(read_reg(THB_REG_STATUS) & (busy | kStatusFlushBusy)) &&
                       flash.stats().commands == commands;
    if (quiet) break;
    if (attempt == 3) {
      fail("GC, scrub or a checkpoint started during each of four tries at the end checks");
      break;
    }
    report("GC, scrub or a checkpoint started during the end checks, which are taken again");
    wait_quiet();
  }
  check(seen_.size() == lpns.size(), std::to_string(lpns.size() - seen_.size()) +
                                         " end lookups were not judged");

  // Invariant 1, flash side: each location holds the LPN's data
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

  // Invariant 2: curpgs is the count of LPNs resolving into the PB
  uint32_t free_entries = 0;
  for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
    const uint32_t word0 = entries[pb].word0;
    const uint32_t word1 = entries[pb].word1;
    const uint64_t serial = entries[pb].serial;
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

    // A PB with a failed program is bad, unless a recovery since then found
    // it open again, which then holds its counts
    if (state == 5 && block != nullptr) {
      bool program_failed = false;
      for (const auto& [index, unit] : block->units) {
        program_failed = program_failed || unit.state == FlashModel::UnitState::kFailed;
      }
      if (program_failed) continue;
    }
    // An image PB with a failed program is retired without an erase, and
    // recovery may erase it later, which leaves it bad with nothing in it
    if (state == 5 && retired_images_.count(pb) != 0) continue;

    // The newest image's PBs, and only they, are image PBs at idle
    bool newest_image = false;
    if (loadable_) {
      for (uint64_t held : loadable_->pbs) newest_image = newest_image || held == pb;
    }
    if (newest_image || state == 6) {
      check(newest_image && state == 6, at + ": state " + std::to_string(state) +
                                            (newest_image ? ", holds the newest image" : ", holds no image of the newest record"));
      continue;
    }
    const unsigned want = referenced.count(pb) ? referenced[pb] : 0;
    const uint64_t lus = block == nullptr ? 0 : block->lus;
    check(curpgs == want, at + ": curpgs " + std::to_string(curpgs) + ", " + std::to_string(want) +
                              " LPNs resolve to it");
    // Recovery cannot count the LUs of a unit that reads uncorrectable
    uint64_t unreadable = 0;
    if (block != nullptr) {
      for (const auto& [index, unit] : block->units) {
        if (unit.unreadable) unreadable += unit.oob.count;
      }
    }
    check(maxpgs <= lus && maxpgs + unreadable >= lus,
          at + ": maxpgs " + std::to_string(maxpgs) + ", " + std::to_string(lus) +
              " LUs programmed since its erase" +
              (unreadable != 0 ? ", " + std::to_string(unreadable) + " of them unreadable" : ""));
    check(pending == 0, at + ": pending " + std::to_string(pending) + " at idle");
    if (lus == 0) {
      check(state <= 1, at + ": PB with nothing programmed in state " + std::to_string(state));
    } else {
      // A set-aside victim keeps its data until a commit releases it, and
      // nothing may resolve to it
      check((state >= 1 && state <= 3) || state == 7, at + ": programmed PB in state " + std::to_string(state));
      check(state != 7 || want == 0, at + ": set aside while " + std::to_string(want) + " LPNs resolve to it");
      check(block == nullptr || !block->has_serial || serial == block->serial,
            at + ": serial " + hex(serial) + ", its programs carry " +
                hex(block ? block->serial : 0));
    }
    free_entries += state == 0;
  }
  check(free_pbs == free_entries, "FREE_PBS " + std::to_string(free_pbs) + ", " +
                                      std::to_string(free_entries) + " block table entries free");

  // Invariant 3: every descriptor decodes to the flat map
  unsigned reported = 0;
  for (uint32_t lbn = 0; lbn < regions.lb_count; ++lbn) {
    const uint32_t entry = dram.read_word(regions.dir_base + 4 * uint64_t{lbn});
    const std::vector<uint32_t> words = dram_descriptor(entry);
    auto flat = flats.find(lbn);
    const std::string where = "LB " + std::to_string(lbn) + " descriptor";
    if (words.empty()) {
      check(flat == flats.end(), where + ": LB has mapped LUs but directory entry 0");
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
  check_counters();
  report(std::to_string(lpns.size()) + " LPNs checked, " + std::to_string(writes_ok_) +
         " writes answered, " + std::to_string(records_.size()) + " records committed, " +
         std::to_string(power_cycles_) + " power cycles, " + std::to_string(gc_erases_) +
         " GC erases, " + std::to_string(gc_units_) + " GC units");
}



// Random writes, and lookups in the given share, over the first LBs
void random_source(CkptBench& bench, uint32_t lbs, double writes, unsigned size, uint64_t count) {
  bench.set_source(
      [&bench, lbs, writes, size](CkptBench::Ask& ask) {
        ask.op = bench.env.chance(writes) ? kWrite : kLookup;
        ask.lpn = lpn_of(static_cast<uint32_t>(bench.env.random() % lbs),
                         static_cast<unsigned>(bench.env.random() % ref::kLusPerLb));
        ask.size = size;
        return true;
      },
      count);
}

// Writes of positions first to first + count - 1 of an LB, in order
void sequential_writes(CkptBench& bench, uint32_t lbn, unsigned first, unsigned count,
                       unsigned size) {
  for (unsigned p = first; p < first + count; ++p) bench.write(lpn_of(lbn, p), size);
}

// The PB holding the flash copy of a write
int64_t pb_of_token(const CkptBench& bench, uint64_t token, int64_t other_than) {
  for (const auto& [pbn, block] : bench.flash.pbs()) {
    if (static_cast<int64_t>(pbn) == other_than) continue;
    for (const auto& [index, unit] : block.units) {
      for (unsigned slot = 0; slot < unit.oob.count && slot < 8; ++slot) {
        if (unit.tokens[slot] == token) return static_cast<int64_t>(pbn);
      }
    }
  }
  return -1;
}

// The host stream's open PB: that of its newest unit, unless it is full
int64_t host_open_pb(const CkptBench& bench) {
  uint32_t seq = 0;
  int64_t open = -1;
  for (const auto& [pua, unit] : bench.host_units()) {
    if (open < 0 || static_cast<int32_t>(unit.seq - seq) > 0) {
      seq = unit.seq;
      open = static_cast<int64_t>(pua >> 10);
    }
  }
  const FlashModel::Pb* block = open < 0 ? nullptr : bench.flash.pb(static_cast<uint64_t>(open));
  if (block == nullptr || block->last_unit == static_cast<int>(kUnitsPerPb) - 1) return -1;
  return open;
}

}  // namespace thb::top::ckpt
