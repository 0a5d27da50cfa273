// System bench for the GC, scrub and space tests
#include "sys_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <unordered_set>

#include "Vthb_top.h"
#include "thb_regs.h"
#include "verilated.h"
#include "write_ref.h"

namespace thb::top::sys {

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

bool has_plusarg(const Args& args, const char* name) {
  for (int i = 1; i < args.argc; ++i) {
    if (std::strcmp(args.argv[i], name) == 0) return true;
  }
  return false;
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

Env::Options bench_options(uint64_t seed, const Drive& drive) {
  Env::Options options = options_for(seed);
  options.regions.lb_count = drive.lb_count;
  if (drive.heap_size != 0) options.regions.heap_size = drive.heap_size;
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

SysBench::SysBench(Env& environment, const Drive& settings)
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

void SysBench::tick(uint64_t cycles) {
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
      env.check_reset_quiet();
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
    const bool busy = !host_idle() || (apb_ != Apb::kIdle && !poll_active_) || !flash.idle();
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

bool SysBench::run_until(const std::function<bool()>& done, uint64_t limit) {
  const uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) return false;
    tick();
  }
  return true;
}

bool SysBench::drain(uint64_t limit) {
  const bool done = run_until([this] { return host_idle(); }, limit);
  if (!done) {
    fail(std::to_string(outstanding()) + " requests still open after " + std::to_string(limit) +
         " cycles");
    throw TestAbort{};
  }
  tick(4);
  return done;
}

// Host idle, no flash command for quiet cycles in a row, and scrub not busy:
// GC and scrub have nothing more to do or wait for a victim or a token. Scrub's
// check pass sends lookups only, so flash alone can look quiet while it runs.
void SysBench::settle(uint64_t quiet, uint64_t limit) {
  drain(limit);
  const uint64_t span = std::min<uint64_t>(limit, 400000);
  const uint64_t end = cycle_ + span;
  for (;;) {
    uint64_t last = cycle_;
    uint64_t seen = flash.stats().commands;
    while (cycle_ - last < quiet) {
      if (cycle_ >= end) {
        fail("flash or scrub still busy " + std::to_string(span) +
             " cycles after the host went idle");
        return;
      }
      tick();
      if (flash.stats().commands != seen || !flash.idle()) {
        seen = flash.stats().commands;
        last = cycle_;
      }
    }
    if ((read_reg(THB_REG_STATUS) & THB_STATUS_SCRUB_BUSY_MASK) == 0) break;
    if (cycle_ >= end) {
      fail("scrub still busy " + std::to_string(span) + " cycles after the host went idle");
      return;
    }
  }
  run_until([this] { return env.dram().idle(); }, 20000);
}

// ---------------------------------------------------------------------------
// Host model
// ---------------------------------------------------------------------------

void SysBench::write(uint64_t lpn, unsigned size, bool front) {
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

void SysBench::lookup(uint64_t lpn, bool front) {
  Ask ask;
  ask.lpn = lpn;
  if (front) {
    directed_.push_front({ask, true});
  } else {
    directed_.push_back({ask, true});
  }
}

bool SysBench::host_idle() const {
  if (req_valid_ || rel_valid_ || csz_valid_ || !directed_.empty() || !sizes_.empty() ||
      (source_ && source_left_ != 0)) {
    return false;
  }
  for (const Tag& tag : tags_) {
    if (tag.state != kFree) return false;
  }
  return true;
}

unsigned SysBench::outstanding() const {
  unsigned count = 0;
  for (const Tag& tag : tags_) count += tag.state == kOut;
  return count;
}

unsigned SysBench::draw_size() {
  const double roll = static_cast<double>(env.random() % 1000000) / 1000000.0;
  if (roll < traffic.size_tiny) return 1 + static_cast<unsigned>(env.random() % 400);
  if (roll < traffic.size_tiny + traffic.size_medium) {
    return 400 + static_cast<unsigned>(env.random() % 3200);
  }
  return 4096;
}

int SysBench::pick_tag() {
  unsigned free_tags[kTags];
  unsigned count = 0;
  for (unsigned tag = 0; tag < kTags; ++tag) {
    if (tags_[tag].state == kFree) free_tags[count++] = tag;
  }
  if (count == 0) return -1;
  return static_cast<int>(free_tags[env.random() % count]);
}

bool SysBench::next_request(Ask& ask, unsigned& tag) {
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

void SysBench::host_drive() {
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

void SysBench::host_sample() {
  if (req_valid_ && top.xlt_req_ready_o) {
    req_valid_ = false;
    Tag& tag = tags_[req_tag_];
    tag.state = kOut;
    tag.op = req_.op;
    tag.lpn = req_.lpn;
    tag.order = ++order_;
    tag.accepted = cycle_;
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
      version.accepted = cycle_;
      versions_[req_.lpn].push_back(version);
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
    const Tag& released = tags_[rel_tag_];
    if (released.holds) {
      auto victim = victims_.find(released.held_pua >> 10);
      if (victim != victims_.end() && victim->second.relocated != 0 && !victim->second.erased) {
        ++fenced_;
      }
    }
    rel_valid_ = false;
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

void SysBench::response(unsigned tag_index, unsigned status, uint64_t pua, unsigned slot) {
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
      if (write_errors.count(status) == 0) fail(what + ": got " + rsp_name(status));
      version->state = 2;
      version->at = cycle_;
      refusals_.push_back({tag.lpn, status, version->accepted, cycle_});
    }
    write_answers_.push_back({tag.lpn, status, version->accepted, cycle_});
    for (size_t i = pending_.size(); i-- > 0;) {
      if (pending_[i].lpn == tag.lpn) judge(i);
    }
    return;
  }

  ++lookups_done_;
  lookup_answers_.push_back({tag.lpn, status, tag.accepted, cycle_});
  if (status != kRspOk && status != kRspUnmapped) {
    if (lookup_errors.count(status) == 0) fail(what + ": got " + rsp_name(status));
    ++lookup_errors_seen_;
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
// committed, wherever GC or scrub has moved it; judged once those writes are
// answered
void SysBench::judge(size_t index) {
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

uint64_t SysBench::latest_token(uint64_t lpn) const {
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
bool SysBench::rewrite_waits(uint64_t lpn, uint64_t after_order) const {
  auto found = versions_.find(lpn);
  if (found == versions_.end()) return false;
  for (const Version& version : found->second) {
    if (version.order > after_order && version.state == 0) return true;
  }
  return false;
}

ref::Location SysBench::committed(uint64_t lpn) const {
  auto found = versions_.find(lpn);
  ref::Location location;
  if (found == versions_.end()) return location;
  for (const Version& version : found->second) {
    if (version.state == 1) location = version.location;
  }
  return location;
}

uint64_t SysBench::accepted_after(uint64_t lpn, uint64_t cycle) const {
  auto found = versions_.find(lpn);
  uint64_t count = 0;
  if (found == versions_.end()) return count;
  for (const Version& version : found->second) count += version.accepted > cycle;
  return count;
}

std::vector<uint64_t> SysBench::written() const {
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

void SysBench::flash_command(const FlashCmd& cmd) {
  if (before_command) before_command(cmd);
  inflight_[cmd.id] = cmd;
  const unsigned client = cmd.id >> 6;
  const uint64_t pb = cmd.pua >> 10;
  if (cmd.op == kFlashErase) {
    if (formatted_ && client != kClientGc) {
      fail("erase of PB " + std::to_string(pb) + " from flash client " + std::to_string(client));
    }
    if (client == kClientGc) {
      check_erase(pb);
      for (const auto& [id, other] : inflight_) {
        if (other.op != kFlashProgram || other.oob.stream == kStreamHost) continue;
        for (unsigned slot = 0; slot < other.oob.count && slot < 8; ++slot) {
          if ((other.oob.slots[slot].src_pua >> 10) == pb) {
            fail("GC erase of PB " + std::to_string(pb) + " while the stream " +
                 std::to_string(other.oob.stream) + " program of " + place(other.pua, slot) +
                 " that copies from it is in flight");
            break;
          }
        }
      }
      erase_issued_.insert(pb);
      victims_[pb].erase_at = cycle_;
      auto read = scrub_reads_of_.find(pb);
      if (read != scrub_reads_of_.end() && read->second != 0) fenced_with_scrub_.insert(pb);
      scrub_reads_of_.erase(pb);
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
      victim.first_read = cycle_;
      const FlashModel::Pb* block = flash.pb(pb);
      if (block != nullptr) {
        victim.lus = block->lus;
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
  if (cmd.op == kFlashReadOob && client == kClientScrub) {
    ++scrub_reads_;
    ++scrub_reads_of_[pb];
    check(erase_issued_.count(pb) == 0,
          "scrub OOB read of " + place(cmd.pua, 0) + " after GC issued the PB's erase");
    if (on_scrub_read) on_scrub_read(cmd);
    return;
  }
  if (cmd.op != kFlashProgram) return;
  erase_issued_.erase(pb);
  programs_.push_back(cmd);
  program_cycles_.push_back(cycle_);
  const unsigned stream = cmd.oob.stream;
  if (stream != kStreamGc && stream != kStreamScrub) return;
  if (stream == kStreamGc) ++gc_units_;
  check(client == kClientPacker, "program of stream " + std::to_string(stream) +
                                     " from flash client " + std::to_string(client));
  check_sources(cmd);
  for (unsigned slot = 0; slot < cmd.oob.count && slot < 8; ++slot) {
    const OobSlot& entry = cmd.oob.slots[slot];
    Copy copy;
    copy.stream = stream;
    copy.lpn = entry.lpn;
    copy.pua = cmd.pua;
    copy.slot = slot;
    copy.size = cmd.oob.size(slot);
    copy.src_pua = entry.src_pua;
    copy.src_slot = entry.src_slot;
    const FlashModel::Unit* source = flash.unit(entry.src_pua);
    if (source != nullptr && entry.src_slot < 8) copy.token = source->tokens[entry.src_slot];
    copy.stale = copy.token != latest_token(entry.lpn);
    copy.at = cycle_;
    copy.program = programs_.size() - 1;
    copies_.push_back(copy);
    if (stream == kStreamGc) ++victims_[entry.src_pua >> 10].relocated;
  }
}

// A copy whose source PB GC has started to erase would program garbage under
// a valid OOB record
void SysBench::check_sources(const FlashCmd& cmd) {
  for (unsigned slot = 0; slot < cmd.oob.count && slot < 8; ++slot) {
    const uint64_t source = cmd.oob.slots[slot].src_pua >> 10;
    if (erase_issued_.count(source) != 0) {
      fail("stream " + std::to_string(cmd.oob.stream) + " program of " + place(cmd.pua, slot) +
           " copies from " + place(cmd.oob.slots[slot].src_pua, cmd.oob.slots[slot].src_slot) +
           " after GC issued that PB's erase");
    }
  }
}

void SysBench::flash_completion(const uint32_t* words) {
  const unsigned id = static_cast<unsigned>(get_field(words, 0, 8));
  const unsigned status = static_cast<unsigned>(get_field(words, 8, 3));
  auto found = inflight_.find(id);
  if (found == inflight_.end()) return;
  const FlashCmd cmd = found->second;
  inflight_.erase(found);
  if (on_completion) on_completion(cmd, status);
  const unsigned client = cmd.id >> 6;
  if (cmd.op == kFlashErase && client == kClientGc) {
    victims_[cmd.pua >> 10].erased = true;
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

SysBench::Races SysBench::races() const {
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
    if (copy.stream != kStreamGc) continue;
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

bool SysBench::holds_waiting_write(uint64_t pb) const {
  const FlashModel::Pb* block = flash.pb(pb);
  if (block == nullptr) return false;
  for (const auto& [index, unit] : block->units) {
    for (unsigned slot = 0; slot < unit.oob.count && slot < 8; ++slot) {
      if (waiting_tokens_.count(unit.tokens[slot]) != 0) return true;
    }
  }
  return false;
}

// An erase by GC must lose no data the host can still reach: the latest
// committed data of an LPN, a write not yet answered, or the location of a
// lookup whose tag has not been released
void SysBench::check_erase(uint64_t pb) {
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

// ---------------------------------------------------------------------------
// Registers
// ---------------------------------------------------------------------------

void SysBench::apb_drive() {
  if (apb_ == Apb::kIdle && polling_ && !in_reset_) {
    apb_write_ = false;
    const bool free_newer = !free_samples_.empty() && free_samples_.back().first > status_at_;
    apb_addr_ = poll_status_only_ || (poll_status_ && free_newer) ? THB_REG_STATUS
                                                                  : THB_REG_FREE_PBS;
    apb_ = Apb::kSetup;
    poll_active_ = true;
  }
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

void SysBench::apb_sample() {
  if (apb_ == Apb::kSetup) {
    apb_ = Apb::kAccess;
  } else if (apb_ == Apb::kAccess && top.pready_o) {
    apb_rdata_ = top.prdata_o;
    apb_error_ = top.pslverr_o;
    apb_ = Apb::kDone;
    if (poll_active_) {
      if (apb_addr_ == THB_REG_STATUS) {
        status_at_ = cycle_;
        status_sample_ = apb_rdata_;
        if (poll_status_only_) status_samples_.push_back({cycle_, apb_rdata_});
      } else {
        free_samples_.push_back({cycle_, apb_rdata_});
      }
      poll_active_ = false;
      apb_ = Apb::kIdle;
    }
  }
}

uint32_t SysBench::read_reg(uint32_t addr) {
  const bool polling = polling_;
  polling_ = false;
  run_until([this] { return !poll_active_; }, 100);
  apb_write_ = false;
  apb_addr_ = addr;
  apb_ = Apb::kSetup;
  if (!run_until([this] { return apb_ == Apb::kDone; }, 1000)) fail("APB read never completed");
  apb_ = Apb::kIdle;
  polling_ = polling;
  check(!apb_error_, "PSLVERR on read of " + hex(addr));
  return apb_rdata_;
}

void SysBench::write_reg(uint32_t addr, uint32_t data) {
  const bool polling = polling_;
  polling_ = false;
  run_until([this] { return !poll_active_; }, 100);
  apb_write_ = true;
  apb_addr_ = addr;
  apb_data_ = data;
  apb_ = Apb::kSetup;
  if (!run_until([this] { return apb_ == Apb::kDone; }, 1000)) fail("APB write never completed");
  apb_ = Apb::kIdle;
  polling_ = polling;
  check(!apb_error_, "PSLVERR on write of " + hex(addr));
}

// Configuration of the drive, with the block disabled
void SysBench::write_config() {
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
  write_reg(THB_REG_SCRUB_PERIOD, drive.scrub_period);
  write_reg(THB_REG_SCRUB_AGE, drive.scrub_age);
  write_reg(THB_REG_SCRUB_COUNT, drive.scrub_count);
  write_reg(THB_REG_SCRUB_SCAN, drive.scrub_scan);
  write_reg(THB_REG_CKPT_PERIOD, 0);
  write_reg(THB_REG_CKPT_ON, 0);
  write_reg(THB_REG_IRQ_ENABLE, THB_IRQ_ALL_MASK);
}

void SysBench::format() {
  write_config();
  write_reg(THB_REG_CMD, THB_CMD_FORMAT_MASK);
  const uint64_t start = cycle_;
  const uint64_t limit =
      50000 + 400 * uint64_t{drive.pb_count} + 4 * uint64_t{env.regions().lb_count};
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

void SysBench::forget_drive() {
  check(host_idle(), "host model reset with requests open");
  versions_.clear();
  pending_.clear();
  waiting_tokens_.clear();
  victims_.clear();
  history_.clear();
  erase_issued_.clear();
  scrub_reads_of_.clear();
  flash.restart_order();
  formatted_ = false;
}

void SysBench::reset(unsigned cycles) {
  check(host_idle(), "reset with requests open");
  in_reset_ = true;
  apb_ = Apb::kIdle;
  poll_active_ = false;
  flash.reset();
  inflight_.clear();
  tick(cycles);
  in_reset_ = false;
  last_progress_ = cycle_;

  // WRITES and LOOKUPS restart with the block
  writes_ok_ = 0;
  lookups_done_ = 0;
}

bool SysBench::irq() const { return top.irq_o; }

void SysBench::reconfigure(const std::vector<std::pair<uint32_t, uint32_t>>& writes) {
  write_reg(THB_REG_CTRL, 0);
  for (const auto& [addr, data] : writes) write_reg(addr, data);
  write_reg(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
}

void SysBench::set_scrub(uint32_t period, uint32_t age, uint32_t count) {
  drive.scrub_period = period;
  drive.scrub_age = age;
  drive.scrub_count = count;
  reconfigure({{THB_REG_SCRUB_PERIOD, period},
               {THB_REG_SCRUB_AGE, age},
               {THB_REG_SCRUB_COUNT, count},
               {THB_REG_SCRUB_SCAN, drive.scrub_scan}});
}

// ---------------------------------------------------------------------------
// Invariants
// ---------------------------------------------------------------------------

void SysBench::check_invariants(unsigned max_lookups) {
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
           " written LPNs; curpgs is not checked");
  }
  // With a sample, only the sampled positions can be compared
  const bool partial = sample.size() < lpns.size();
  const std::set<uint64_t> sampled(sample.begin(), sample.end());
  const Traffic saved = traffic;
  traffic.rsp_ready = 1.0;
  traffic.stall_start = 0.0;
  traffic.release_min = 0;
  traffic.release_max = 4;
  seen_.clear();
  collect_ = true;
  for (uint64_t lpn : sample) lookup(lpn);
  drain(2000000 + 64 * uint64_t{sample.size()});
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
    const unsigned want = referenced.count(pb) ? referenced[pb] : 0;

    // A bad PB keeps counting: curpgs follows the LPNs that still resolve to
    // it and pending its commits. After a failed erase the flash no longer
    // shows what was programmed, so maxpgs is left alone there.
    bool failed = false;
    if (block != nullptr) {
      for (const auto& [index, unit] : block->units) {
        failed = failed || unit.state == FlashModel::UnitState::kFailed;
      }
    }
    const bool erase_failed = block != nullptr && block->bad;
    if (erase_failed || failed || retired.count(pb) != 0) {
      const char* why = erase_failed ? "a failed erase" : failed ? "a failed program" : "its retirement";
      check(state == 5, at + ": state " + std::to_string(state) + ", want 5 (bad) after " + why);
      check(partial || curpgs == want, at + ": bad PB with curpgs " + std::to_string(curpgs) +
                                           ", " + std::to_string(want) + " LPNs resolve to it");
      check(pending == 0, at + ": bad PB with pending " + std::to_string(pending) + " at idle");
      if (!erase_failed) {
        const uint64_t lus = block == nullptr ? 0 : block->lus;
        check(maxpgs == lus, at + ": bad PB with maxpgs " + std::to_string(maxpgs) + ", " +
                                 std::to_string(lus) + " LUs programmed since its erase");
      }
      continue;
    }
    const uint64_t lus = block == nullptr ? 0 : block->lus;
    check(partial || curpgs == want, at + ": curpgs " + std::to_string(curpgs) + ", " +
                                         std::to_string(want) + " LPNs resolve to it");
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
      if (partial && sampled.count(lpn_of(lbn, p)) == 0) continue;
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

int run_bench(const std::string& name, const Args& args, Drive& drive,
              const std::function<void(SysBench&)>& body) {
  drive.pb_count = static_cast<uint32_t>(plusarg(args, "pbs", drive.pb_count));
  drive.reserve = static_cast<uint32_t>(plusarg(args, "reserve", drive.reserve));
  drive.batch_timeout = static_cast<uint32_t>(plusarg(args, "batch_timeout", drive.batch_timeout));
  for (int i = 1; i < args.argc; ++i) {
    drive.keep_going = drive.keep_going || std::strcmp(args.argv[i], "+keep_going") == 0;
  }
  const Env::Options options = bench_options(args.seed, drive);
  Env env(name, options, args.argc, args.argv);
  try {
    SysBench bench(env, drive);
    body(bench);
  } catch (const TestAbort&) {
  } catch (const std::exception& error) {
    env.fail(std::string("exception: ") + error.what());
  }
  return env.finish();
}

}  // namespace thb::top::sys
