// Top-level testbench environment
#include "env.h"

#include <cstdio>
#include <cstring>
#include <sstream>

#include "Vthb_top.h"
#include "thb_regs.h"
#include "verilated.h"
#include "verilated_vpi.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace thb::top {

const char* rsp_name(unsigned status) {
  static const char* names[9] = {"RspOk",     "RspUnmapped", "RspErrRange", "RspErrTag",  "RspErrDesc",
                                 "RspErrMem", "RspErrHeap",  "RspErrWrite", "RspErrFull"};
  return status < 9 ? names[status] : "?";
}

Response unpack_response(uint64_t word) {
  Response response;
  response.pua = word & ref::kPuaMask;
  response.slot = static_cast<unsigned>((word >> 40) & 7);
  response.status = static_cast<unsigned>((word >> 43) & 15);
  response.tag = static_cast<unsigned>((word >> 47) & 63);
  return response;
}

namespace {

// Translation port fields
constexpr unsigned kLpnBits = 40;
constexpr uint64_t kLpnMask = (uint64_t{1} << kLpnBits) - 1;

uint64_t pack_request(const Request& request, unsigned tag) {
  return (uint64_t{request.op & 1} << 46) | (uint64_t{tag & 63} << 40) | (request.lpn & kLpnMask);
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

// ---------------------------------------------------------------------------
// Command engine
// ---------------------------------------------------------------------------

bool CommandEngine::idle() const {
  if (req_valid_ || rel_valid_ || csz_valid_ || !directed_.empty() || !raw_releases_.empty() ||
      !sizes_.empty() || !pending_sizes_.empty() || (source_ && source_left_ != 0)) {
    return false;
  }
  for (const Tag& tag : tags_) {
    if (tag.state != kFree || tag.tag_errors != 0) return false;
  }
  return true;
}

unsigned CommandEngine::outstanding() const {
  unsigned count = 0;
  for (const Tag& tag : tags_) count += tag.state == kOutstanding;
  return count;
}

bool CommandEngine::tag_free(unsigned tag) const {
  return tags_[tag].state == kFree && tags_[tag].tag_errors == 0;
}

FlashModel::HostLu CommandEngine::host_lu(unsigned tag) const {
  FlashModel::HostLu lu;
  const Tag& entry = tags_[tag & 63];
  lu.waiting = entry.state == kOutstanding && entry.request.op == kWrite && entry.size_sent &&
               entry.want.model;
  lu.lpn = entry.request.lpn;
  lu.size = entry.size;
  lu.token = entry.token;
  return lu;
}

unsigned CommandEngine::draw_size() {
  const double roll = static_cast<double>(env_.random() % 1000000) / 1000000.0;
  if (roll < config_.size_tiny) return 1 + static_cast<unsigned>(env_.random() % 400);
  if (roll < config_.size_tiny + config_.size_medium) {
    return 400 + static_cast<unsigned>(env_.random() % 3200);
  }
  return 4096;
}

void CommandEngine::clear() {
  pending_sizes_.clear();
  tags_.fill(Tag{});
  req_valid_ = false;
  rel_valid_ = false;
  csz_valid_ = false;
  rsp_ready_ = false;
}

int CommandEngine::pick_tag() {
  unsigned free_tags[kTags];
  unsigned count = 0;
  for (unsigned tag = 0; tag < kTags; ++tag) {
    if (tag_free(tag) && !reserved_[tag] && !(req_valid_ && req_.tag == static_cast<int>(tag))) {
      free_tags[count++] = tag;
    }
  }
  if (count == 0) return -1;
  return static_cast<int>(free_tags[env_.random() % count]);
}

bool CommandEngine::next_request(Request& request) {
  if (!directed_.empty()) {
    request = directed_.front();
    if (request.tag < 0) {
      request.tag = pick_tag();
      if (request.tag < 0) return false;
    } else if (!request.dup && !request.with_release &&
               !tag_free(static_cast<unsigned>(request.tag))) {
      return false;
    }
    directed_.pop_front();
    return true;
  }
  if (!source_ || source_left_ == 0 || outstanding() >= config_.max_outstanding) return false;
  const int tag = pick_tag();
  if (tag < 0) return false;
  if (!source_(request)) return false;
  if (request.tag < 0) request.tag = tag;
  if (source_left_ != ~uint64_t{0}) --source_left_;
  return true;
}

void CommandEngine::drive(Vthb_top& top) {
  // Request channel: valid and payload hold until the transfer
  if (!req_valid_ && env_.chance(config_.issue)) {
    Request request;
    if (next_request(request)) {
      req_ = request;
      req_valid_ = true;
      const unsigned tag = static_cast<unsigned>(request.tag);
      if (request.with_release && !rel_valid_ && tags_[tag].state == kDone) {
        rel_tag_ = tag;
        rel_valid_ = true;
        rel_raw_ = false;
        tags_[tag].state = kReleasing;
      }
    }
  }
  top.xlt_req_valid_i = req_valid_;
  top.xlt_req_i = req_valid_ ? pack_request(req_, static_cast<unsigned>(req_.tag))
                             : (env_.random() & ((uint64_t{1} << 47) - 1));

  rsp_ready_ = env_.chance(config_.rsp_ready);
  top.xlt_rsp_ready_i = rsp_ready_;

  // Release channel; a due release may go out with its own response
  if (!rel_valid_) {
    if (!raw_releases_.empty()) {
      rel_tag_ = raw_releases_.front();
      raw_releases_.pop_front();
      rel_valid_ = true;
      rel_raw_ = true;
    } else if (!hold_releases_ && env_.chance(config_.rel_valid)) {
      const Response shown = unpack_response(top.xlt_rsp_o);
      const bool same_cycle = top.xlt_rsp_valid_o && rsp_ready_ &&
                              tags_[shown.tag].state == kOutstanding &&
                              shown.status != kRspErrTag && env_.chance(config_.release_same_cycle);
      if (same_cycle) {
        rel_tag_ = shown.tag;
        rel_valid_ = true;
        rel_raw_ = false;
        tags_[shown.tag].release_at = env_.now();
      } else {
        const unsigned start = static_cast<unsigned>(env_.random() % kTags);
        for (unsigned i = 0; i < kTags; ++i) {
          const unsigned tag = (start + i) % kTags;
          if (tags_[tag].state == kDone && tags_[tag].release_at <= env_.now()) {
            rel_tag_ = tag;
            rel_valid_ = true;
            rel_raw_ = false;
            tags_[tag].state = kReleasing;
            break;
          }
        }
      }
    }
  }
  top.rel_valid_i = rel_valid_;
  top.rel_tag_i = rel_valid_ ? rel_tag_ : static_cast<unsigned>(env_.random() & 63);

  // Sizes: raw ones a test sends, then the compressor's
  if (!csz_valid_ && !sizes_.empty()) {
    csz_ = sizes_.front();
    sizes_.pop_front();
    csz_valid_ = true;
    csz_raw_ = true;
  }
  if (!csz_valid_ && !pending_sizes_.empty() && env_.chance(config_.size_valid)) {
    size_t pick = pending_sizes_.size();
    if (config_.size_in_order) {
      if (pending_sizes_.front().due <= env_.now()) pick = 0;
    } else {
      std::vector<size_t> due;
      for (size_t i = 0; i < pending_sizes_.size(); ++i) {
        if (pending_sizes_[i].due <= env_.now()) due.push_back(i);
      }
      if (!due.empty()) pick = due[env_.random() % due.size()];
    }
    if (pick < pending_sizes_.size()) {
      csz_ = {pending_sizes_[pick].tag, pending_sizes_[pick].size};
      pending_sizes_.erase(pending_sizes_.begin() + static_cast<long>(pick));
      csz_valid_ = true;
      csz_raw_ = false;
    }
  }
  top.csz_valid_i = csz_valid_;
  top.csz_i = csz_valid_ ? ((csz_.first & 63) << 13) | (csz_.second & 0x1fff)
                         : static_cast<uint32_t>(env_.random() & 0x7ffff);
}

void CommandEngine::check_response(const Response& response) {
  Tag& tag = tags_[response.tag];
  if (response.status == kRspErrTag && tag.tag_errors != 0) {
    --tag.tag_errors;
    ++stats_.status[kRspErrTag];
    env_.check(response.pua == 0 && response.slot == 0,
               "tag " + std::to_string(response.tag) + ": RspErrTag with nonzero fields");
    return;
  }
  if (tag.state != kOutstanding) {
    env_.fail("response " + std::string(rsp_name(response.status)) + " for tag " +
              std::to_string(response.tag) + " that has no request outstanding");
    return;
  }

  const Want& want = tag.want;
  if (want.model) {
    env_.model_response(tag.request, tag.order, tag.token, want.allowed, response);
  }
  const std::string what = "tag " + std::to_string(response.tag) + " lpn " + hex(tag.request.lpn) +
                           " (LB " + std::to_string(tag.request.lpn >> ref::kPosBits) + " p " +
                           std::to_string(tag.request.lpn & (ref::kLusPerLb - 1)) + ")";
  if (want.model) {
    // checked by the map model
  } else if (!want.allows(response.status)) {
    std::string allowed;
    for (unsigned status = 0; status < 8; ++status) {
      if (want.allows(status))
        allowed += std::string(allowed.empty() ? "" : " or ") + rsp_name(status);
    }
    if (want.allows(kRspOk)) {
      allowed += " " + hex(want.pua) + " slot " + std::to_string(want.slot);
    }
    env_.fail(what + ": got " + rsp_name(response.status) + ", want " + allowed +
              (want.note.empty() ? "" : " (" + want.note + ")"));
    env_.describe(tag.request.lpn);
  } else if (response.status == kRspOk) {
    if (response.pua != want.pua || response.slot != want.slot) {
      env_.fail(what + ": got " + hex(response.pua) + " slot " + std::to_string(response.slot) +
                ", want " + hex(want.pua) + " slot " + std::to_string(want.slot));
      env_.describe(tag.request.lpn);
    }
  } else {
    env_.check(response.pua == 0 && response.slot == 0,
               what + ": " + rsp_name(response.status) + " with nonzero slot or PUA");
  }

  ++stats_.status[response.status];
  if (tag.request.op == kLookup && response.status != kRspErrRange) ++stats_.lookup_responses;
  if (tag.request.op == kWrite && want.model) {
    if (response.status == kRspOk) ++stats_.writes_ok;
    if (response.status == kRspErrDesc || response.status == kRspErrMem ||
        response.status == kRspErrHeap) {
      ++stats_.write_errors;
    }
  }
  const uint64_t latency = env_.now() - tag.accepted;
  stats_.latency_sum += latency;
  if (latency > stats_.latency_max) stats_.latency_max = latency;
  stats_.last_response = env_.now();
  stats_.response_cycles.push_back(env_.now());
  tag.state = kDone;
  if (tag.release_at != env_.now()) {
    const unsigned span = config_.release_max - config_.release_min + 1;
    tag.release_at = env_.now() + config_.release_min + env_.random() % span;
  }
}

void CommandEngine::sample(const Vthb_top& top) {
  // A request is checked against the tag state of earlier cycles, so it is
  // taken before a release of the same cycle
  if (req_valid_ && top.xlt_req_ready_o) {
    req_valid_ = false;
    if (rel_valid_ && top.rel_ready_o && rel_tag_ == static_cast<unsigned>(req_.tag)) {
      ++stats_.same_cycle_pairs;
    }
    Tag& tag = tags_[req_.tag];
    const bool in_use = tag.state != kFree;
    const Want want = env_.want(req_, in_use);
    if (in_use) {
      ++tag.tag_errors;
    } else {
      tag.state = kOutstanding;
      tag.request = req_;
      tag.want = want;
      tag.accepted = env_.now();
      tag.release_at = 0;
      tag.size_sent = false;
      tag.token = 0;
      tag.size = 0;
      if (want.model) {
        tag.order = env_.accept_order();
        if (req_.op == kWrite) {
          tag.size = req_.size != 0 ? req_.size : draw_size();
          tag.token = env_.write_accepted(req_.lpn, tag.order);
          const unsigned span = config_.size_delay_max - config_.size_delay_min + 1;
          pending_sizes_.push_back({static_cast<unsigned>(req_.tag), tag.size,
                                    env_.now() + config_.size_delay_min + env_.random() % span});
        }
      }
    }
    if (stats_.accepted == 0) stats_.first_accept = env_.now();
    ++stats_.accepted;
    env_.progress();
  }

  if (top.xlt_rsp_valid_o && rsp_ready_) {
    const Response response = unpack_response(top.xlt_rsp_o);
    ++stats_.responses;
    check_response(response);
    env_.progress();
  }

  if (rel_valid_ && top.rel_ready_o) {
    rel_valid_ = false;
    if (rel_raw_) {
      ++stats_.raw_releases;
    } else {
      Tag& tag = tags_[rel_tag_];
      if (tag.state != kDone && tag.state != kReleasing) {
        env_.fail("release of tag " + std::to_string(rel_tag_) + " went out before its response");
      }
      tag.state = kFree;
      ++stats_.releases;
    }
    env_.progress();
  }

  if (csz_valid_ && top.csz_ready_o) {
    csz_valid_ = false;
    ++stats_.sizes;
    if (!csz_raw_) tags_[csz_.first].size_sent = true;
    env_.progress();
  }
}

// ---------------------------------------------------------------------------
// Environment
// ---------------------------------------------------------------------------

Env::Env(const std::string& name, const Options& options, int argc, char** argv)
    : name_(name),
      options_(options),
      context_(new VerilatedContext),
      dram_(options.dram),
      cmd_(*this),
      random_state_(options.seed * 0x2545f4914f6cdd1dull + 0x1234567),
      flash_([&options] {
        FlashModel::Config config = options.flash;
        config.cmd_ready = options.flash_ready;
        config.seed = options.seed * 131 + 17;
        return config;
      }()),
      flash_cpl_words_(kFlashCplWords, 0) {
  flash_.set_host_lookup([this](unsigned tag) { return cmd_.host_lu(tag); });
  flash_.set_dram([this](uint64_t addr) { return dram_.read_word(addr); },
                  [this](uint64_t addr, uint32_t value) { dram_.write_word(addr, value); });
  context_->commandArgs(argc, argv);

  // +keep_going runs on past a $stop, to see what a test does after it
  // +flash_in_order completes flash commands in the order they were issued
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    keep_going_ = keep_going_ || arg == "+keep_going";
    if (arg == "+flash_in_order") flash_.config().in_order = true;
  }
  context_->fatalOnError(false);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed & 0x7fffffff));
  top_.reset(new Vthb_top(context_.get(), "TOP"));
  oracle_.reset(new ref::Oracle(image_, options_.regions));

  // Reset falls after time zero so that the asynchronous reset sees an edge
  Vthb_top& top = *top_;
  top.clk_i = 0;
  top.rst_ni = 1;
  top.test_en_i = 0;
  top.xlt_req_valid_i = 0;
  top.xlt_rsp_ready_i = 0;
  top.rel_valid_i = 0;
  top.csz_valid_i = 0;
  top.flash_cmd_ready_i = 0;
  top.flash_cpl_valid_i = 0;
  top.psel_i = 0;
  top.penable_i = 0;
  top.eval();
  top.rst_ni = 0;
  top.eval();
  reset_asserted_ = true;
}

Env::~Env() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

uint64_t Env::random() {
  random_state_ ^= random_state_ << 13;
  random_state_ ^= random_state_ >> 7;
  random_state_ ^= random_state_ << 17;
  return random_state_;
}

bool Env::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return static_cast<double>(random() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

void Env::fail(const std::string& text) {
  if (failures_ == 0) first_failure_ = text;
  ++failures_;
  if (failures_ <= 20)
    std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
  if (failures_ == 20) std::printf("(further errors not shown)\n");
  if (failures_ >= 200) throw TestAbort{};
}

void Env::describe(uint64_t lpn) {
  const uint32_t lbn = static_cast<uint32_t>(lpn >> ref::kPosBits);
  if (described_.size() >= 4 || !described_.insert(lbn).second) return;
  const ref::Expected expected = oracle_->expect(lpn);
  if (expected.desc_addr == 0) return;
  std::vector<uint32_t> words;
  for (unsigned i = 0; i < expected.desc_words; ++i) {
    words.push_back(image_.read_word(expected.desc_addr + 4 * i));
  }
  std::printf("  LB %u descriptor at %s, %zu words: %s\n", lbn, hex(expected.desc_addr).c_str(),
              words.size(), ref::to_hex(words).c_str());
}

void Env::note(const std::string& text) { std::printf("%s: %s\n", name_.c_str(), text.c_str()); }

int Env::finish() {
  for (const std::string& error : dram_.errors()) fail("DRAM model: " + error);
  if (failures_ == 0) {
    std::printf("PASS %s\n", name_.c_str());
  } else {
    std::string reason = first_failure_.substr(0, 160);
    for (char& c : reason) {
      if (c == '\n') c = ' ';
    }
    std::printf("FAIL %s: %s\n", name_.c_str(), reason.c_str());
  }
  return failures_ == 0 ? 0 : 1;
}

void Env::check_reset_quiet() {
  const Vthb_top& top = *top_;
  const bool quiet = !top.xlt_req_ready_o && !top.xlt_rsp_valid_o && !top.rel_ready_o &&
                     !top.csz_ready_o && !top.m_axi_arvalid_o && !top.m_axi_awvalid_o &&
                     !top.m_axi_wvalid_o && !top.m_axi_rready_o && !top.m_axi_bready_o &&
                     !top.flash_cmd_valid_o && !top.flash_cpl_ready_o && !top.pready_o;
  if (!quiet) fail("a ready or valid output is high during reset");
}

void Env::tick(uint64_t cycles) {
  Vthb_top& top = *top_;
  for (uint64_t i = 0; i < cycles; ++i) {
    // Inputs for this cycle
    top.rst_ni = !reset_asserted_;
    cmd_.drive(top);
    apb_drive();
    axi_drive(top, slave_);
    bool flash_cmd_ready = false;
    bool flash_cpl_valid = false;
    flash_.drive(flash_cmd_ready, flash_cpl_valid, flash_cpl_words_.data());
    top.flash_cmd_ready_i = !reset_asserted_ && flash_cmd_ready;
    top.flash_cpl_valid_i = !reset_asserted_ && flash_cpl_valid;
    for (unsigned word = 0; word < kFlashCplWords; ++word) top.flash_cpl_i[word] = flash_cpl_words_[word];

    top.clk_i = 0;
    top.eval();

    // Outputs settle before the edge: take every transfer of this cycle
    // The block leaves reset only after its reset synchronizer
    if (reset_asserted_ || cycle_ < reset_release_ + kResetSyncCycles) check_reset_quiet();
    axi_sample(top, master_);
    dram_.step(master_, slave_, reset_asserted_);
    if (!reset_asserted_) {
      cmd_.sample(top);
      apb_sample();
    }
    if (!reset_asserted_) {
      uint32_t cmd_words[kFlashCmdWords];
      for (unsigned word = 0; word < kFlashCmdWords; ++word) cmd_words[word] = top.flash_cmd_o[word];
      const uint64_t flash_events = flash_.stats().commands + flash_.stats().completions;
      flash_.sample(top.flash_cmd_valid_o, cmd_words, top.flash_cpl_ready_o, cycle_);
      if (flash_.stats().commands + flash_.stats().completions != flash_events) progress();
      for (const std::string& error : flash_.take_errors()) fail("flash: " + error);
    }

    top.clk_i = 1;
    top.eval();
    ++cycle_;
    context_->timeInc(1);

    if (context_->gotError()) {
      fail("assertion or $error in the design");
      context_->gotError(false);
    }
    if (context_->gotFinish()) {
      fail("$finish or $stop in the design");
      if (!keep_going_) throw TestAbort{};
      context_->gotFinish(false);
    }
    if (cycle_ >= options_.max_cycles) {
      fail("test ran past its cycle limit");
      throw TestAbort{};
    }
    const bool busy = !cmd_.idle() || apb_phase_ != ApbPhase::kIdle || !flash_.idle();
    if (!busy) last_progress_ = cycle_;
    if (busy && cycle_ - last_progress_ > options_.watchdog) {
      const AxiDram::Stats& dram = dram_.stats();
      fail("watchdog: no progress for " + std::to_string(options_.watchdog) + " cycles (" +
           std::to_string(cmd_.outstanding()) + " requests outstanding, " +
           std::to_string(cmd_.sizes_pending()) + " sizes unsent, flash " +
           std::to_string(flash_.outstanding()) + " commands open, DRAM " +
           std::to_string(dram.outstanding_reads) + " reads open, " + std::to_string(dram.reads) +
           " reads in all, req_ready " + std::to_string(top.xlt_req_ready_o) + ", rsp_valid " +
           std::to_string(top.xlt_rsp_valid_o) + ", arvalid " +
           std::to_string(top.m_axi_arvalid_o) + ")");
      throw TestAbort{};
    }
  }
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit) {
  const uint64_t end = cycle_ + limit;
  while (!done()) {
    if (cycle_ >= end) return false;
    tick();
  }
  return true;
}

bool Env::drain(uint64_t limit) {
  const bool done = run_until([this] { return cmd_.idle(); }, limit);
  if (!done) fail("requests still open after " + std::to_string(limit) + " cycles");

  // Event pulses reach the counters and IRQ_STATUS two cycles late
  tick(4);
  return done;
}

void Env::reset(unsigned cycles) {
  reset_asserted_ = true;
  flash_.reset();
  write_mode_ = false;
  pending_lookups_.clear();
  cmd_.clear();
  cmd_.stats() = CommandEngine::Stats{};
  apb_phase_ = ApbPhase::kIdle;
  tick(cycles);
  reset_asserted_ = false;
  reset_release_ = cycle_;
  progress();
}

// ---------------------------------------------------------------------------
// Memory and expectations
// ---------------------------------------------------------------------------

void Env::load_image() {
  image_.for_each_line([this](uint64_t addr, const ref::DramImage::Line& line) {
    for (unsigned i = 0; i < line.size(); ++i) dram_.write_word(addr + 4 * i, line[i]);
  });
  oracle_->forget();
}

std::string Env::check_dram_unchanged() {
  std::string mismatch;
  image_.for_each_line([&](uint64_t addr, const ref::DramImage::Line& line) {
    for (unsigned i = 0; i < line.size() && mismatch.empty(); ++i) {
      if (dram_.read_word(addr + 4 * i) != line[i])
        mismatch = "DRAM word " + hex(addr + 4 * i) + " changed";
    }
  });
  return mismatch;
}

void Env::inject_line_error(uint64_t addr, AxiDram::Resp resp) {
  dram_.inject_error(addr, resp, AxiDram::kRead, -1);
  error_lines_.insert(addr >> 6);
}

void Env::clear_line_errors() {
  dram_.clear_injected_errors();
  error_lines_.clear();
}

Want Env::want(const Request& request, bool tag_in_use) {
  Want want;
  auto allow = [&want](unsigned status) { want.allowed |= 1u << status; };
  if (tag_in_use) {
    allow(kRspErrTag);
    return want;
  }
  const uint64_t lbn = (request.lpn >> ref::kPosBits) & ref::kLbnMask;
  if (lbn >= options_.regions.lb_count) {
    allow(kRspErrRange);
    return want;
  }
  if (write_mode_) {
    want.model = true;
    allow(kRspOk);
    want.allowed |= request.op == kWrite ? write_errors_ : (1u << kRspUnmapped) | lookup_errors_;
    return want;
  }
  if (request.op == kWrite) {
    fail("write to LB " + std::to_string(lbn) + " of a drive that was not formatted");
    return want;
  }

  const ref::Expected expected = oracle_->expect(request.lpn);
  if (request.force_status >= 0) {
    allow(static_cast<unsigned>(request.force_status));
    want.pua = expected.pua;
    want.slot = expected.slot;
    want.note = "forced by the test";
    return want;
  }
  want.note = expected.reason;
  switch (expected.status) {
    case ref::Expect::kOk:
      allow(kRspOk);
      want.pua = expected.pua;
      want.slot = expected.slot;
      break;
    case ref::Expect::kUnmapped:
      allow(kRspUnmapped);
      break;
    case ref::Expect::kErrRange:
      allow(kRspErrRange);
      break;
    case ref::Expect::kErrDesc:
      allow(kRspErrDesc);
      break;
  }
  if (expected.lenient) allow(kRspErrDesc);

  // Memory errors: the directory line and the header line are always read,
  // the rest of the descriptor only as far as the lookup needs it
  if (!error_lines_.empty()) {
    const uint64_t dir_line = (options_.regions.dir_base + 4 * lbn) >> 6;
    bool must = error_lines_.count(dir_line) != 0;
    bool may = false;
    if (expected.desc_addr != 0 && expected.reason != "descriptor starts past the heap") {
      must = must || error_lines_.count(expected.desc_addr >> 6) != 0;
      const uint64_t last = (expected.desc_addr + 4 * uint64_t{expected.desc_words} - 1) >> 6;
      for (uint64_t line = expected.desc_addr >> 6; line <= last; ++line) {
        may = may || error_lines_.count(line) != 0;
      }
    }
    if (must) {
      want.allowed = 0;
      want.note = "memory error on a line every lookup of this LB reads";
    }
    if (must || may) allow(kRspErrMem);
  }
  return want;
}

// ---------------------------------------------------------------------------
// APB
// ---------------------------------------------------------------------------

void Env::apb_drive() {
  Vthb_top& top = *top_;
  switch (apb_phase_) {
    case ApbPhase::kIdle:
    case ApbPhase::kDone:
      top.psel_i = 0;
      top.penable_i = 0;
      top.paddr_i = static_cast<uint32_t>(random() & 0xffc);
      top.pwrite_i = random() & 1;
      top.pwdata_i = static_cast<uint32_t>(random());
      break;
    case ApbPhase::kSetup:
      top.psel_i = 1;
      top.penable_i = 0;
      top.paddr_i = apb_addr_;
      top.pwrite_i = apb_write_;
      top.pwdata_i = apb_write_ ? apb_wdata_ : 0;
      top.pstrb_i = apb_write_ ? apb_strb_ : 0;
      top.pprot_i = 0;
      break;
    case ApbPhase::kAccess:
      top.penable_i = 1;
      break;
  }
}

void Env::apb_sample() {
  const Vthb_top& top = *top_;
  if (apb_phase_ == ApbPhase::kSetup) {
    apb_phase_ = ApbPhase::kAccess;
  } else if (apb_phase_ == ApbPhase::kAccess && top.pready_o) {
    apb_result_.data = top.prdata_o;
    apb_result_.slverr = top.pslverr_o;
    apb_phase_ = ApbPhase::kDone;
    progress();
  }
}

ApbResult Env::apb(bool write, uint32_t addr, uint32_t data, uint32_t strb) {
  apb_write_ = write;
  apb_addr_ = addr;
  apb_wdata_ = data;
  apb_strb_ = strb;
  apb_phase_ = ApbPhase::kSetup;
  if (!run_until([this] { return apb_phase_ == ApbPhase::kDone; }, 1000)) {
    fail("APB access to " + hex(addr) + " never completed");
    apb_phase_ = ApbPhase::kIdle;
    return {};
  }
  apb_phase_ = ApbPhase::kIdle;
  return apb_result_;
}

uint32_t Env::read_reg(uint32_t addr) {
  const ApbResult result = apb(false, addr);
  check(!result.slverr, "PSLVERR on read of " + hex(addr));
  return result.data;
}

void Env::write_reg(uint32_t addr, uint32_t data) {
  const ApbResult result = apb(true, addr, data);
  check(!result.slverr, "PSLVERR on write of " + hex(addr));
}

void Env::configure(bool enable) {
  const ref::Regions& regions = options_.regions;
  write_reg(THB_REG_CTRL, 0);
  write_reg(THB_REG_DIR_BASE_LO, static_cast<uint32_t>(regions.dir_base));
  write_reg(THB_REG_DIR_BASE_HI, static_cast<uint32_t>(regions.dir_base >> 32));
  write_reg(THB_REG_HEAP_BASE_LO, static_cast<uint32_t>(regions.heap_base));
  write_reg(THB_REG_HEAP_BASE_HI, static_cast<uint32_t>(regions.heap_base >> 32));
  write_reg(THB_REG_HEAP_SIZE_LO, static_cast<uint32_t>(regions.heap_size));
  write_reg(THB_REG_HEAP_SIZE_HI, static_cast<uint32_t>(regions.heap_size >> 32));
  write_reg(THB_REG_BLOCK_BASE_LO, 0x40000000);
  write_reg(THB_REG_BLOCK_BASE_HI, 0);
  write_reg(THB_REG_CKPT_BASE_LO, 0x50000000);
  write_reg(THB_REG_CKPT_BASE_HI, 0);
  write_reg(THB_REG_LB_COUNT, regions.lb_count);
  write_reg(THB_REG_PB_COUNT, 0x100000);
  write_reg(THB_REG_IRQ_ENABLE, THB_IRQ_ALL_MASK);
  if (enable) write_reg(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
}

bool Env::irq() const { return top_->irq_o; }

// ---------------------------------------------------------------------------
// Cache line error injection
// ---------------------------------------------------------------------------

namespace {

vpiHandle handle(const std::string& path) {
  return vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
}

bool get_bits(vpiHandle object, std::vector<uint32_t>& words) {
  s_vpi_value value;
  value.format = vpiVectorVal;
  vpi_get_value(object, &value);
  const int size = vpi_get(vpiSize, object);
  if (size <= 0 || value.value.vector == nullptr) return false;
  words.assign((size + 31) / 32, 0);
  for (size_t i = 0; i < words.size(); ++i) words[i] = value.value.vector[i].aval;
  return true;
}

void put_bits(vpiHandle object, const std::vector<uint32_t>& words) {
  std::vector<s_vpi_vecval> vector(words.size());
  for (size_t i = 0; i < words.size(); ++i) vector[i] = {static_cast<PLI_UINT32>(words[i]), 0};
  s_vpi_value value;
  value.format = vpiVectorVal;
  value.value.vector = vector.data();
  vpi_put_value(object, &value, nullptr, vpiNoDelay);
}

bool element(const std::string& array, unsigned index, std::vector<uint32_t>& words,
             vpiHandle& object) {
  vpiHandle base = handle(array);
  if (base == nullptr) return false;
  object = vpi_handle_by_index(base, static_cast<PLI_INT32>(index));
  return object != nullptr && get_bits(object, words);
}

}  // namespace

// Way of the cache that holds the line of addr, or -1
bool Env::find_cache_way(uint64_t addr, std::string& cache, int& way) {
  // Simulators differ in whether the scope of the top starts with TOP
  cache = "thb_top.u_dcache";
  if (handle(cache + ".u_state.valid_q") == nullptr) cache = "TOP." + cache;
  const uint64_t line = addr >> 6;
  const unsigned set = static_cast<unsigned>(line & 511);
  const uint32_t tag = static_cast<uint32_t>((line >> 9) & ((1u << 25) - 1));
  way = -1;

  // Tag row of the set, four 64-bit columns of one 128-row macro each
  std::vector<uint32_t> row(8, 0);
  for (unsigned column = 0; column < 4; ++column) {
    std::vector<uint32_t> words;
    vpiHandle object = nullptr;
    const std::string path = cache + ".u_tags.g_macros.g_row[" + std::to_string(set / 128) +
                             "].g_col[" + std::to_string(column) + "].g_128x64.u_macro.mem";
    if (!element(path, set % 128, words, object)) {
      fail("cannot reach " + path + " through VPI");
      return false;
    }
    row[2 * column] = words[0];
    row[2 * column + 1] = words[1];
  }
  std::vector<uint32_t> valid;
  vpiHandle valid_object = handle(cache + ".u_state.valid_q");
  if (valid_object == nullptr || !get_bits(valid_object, valid)) {
    fail("cannot reach " + cache + ".u_state.valid_q through VPI");
    return false;
  }

  for (unsigned w = 0; w < 8; ++w) {
    const unsigned valid_bit = set * 8 + w;
    if (!((valid[valid_bit / 32] >> (valid_bit % 32)) & 1)) continue;
    uint32_t stored = 0;
    for (unsigned b = 0; b < 25; ++b) {
      const unsigned position = 25 * w + b;
      stored |= ((row[position / 32] >> (position % 32)) & 1u) << b;
    }
    if (stored == tag) way = static_cast<int>(w);
  }
  return true;
}

// A netlist has no cache arrays to look into by name
bool Env::cache_visible() {
  if (cache_visible_ < 0) {
    cache_visible_ = handle("thb_top.u_dcache.u_state.valid_q") != nullptr ||
                     handle("TOP.thb_top.u_dcache.u_state.valid_q") != nullptr;
  }
  return cache_visible_ != 0;
}

// Dirty lines out to DRAM, once for every run of reads at one cycle
void Env::flush_to_dram() {
  if (flushed_at_ == cycle_) return;
  write_reg(THB_REG_CMD, THB_CMD_FLUSH_MASK);
  const bool flushed = run_until(
      [this] { return (read_reg(THB_REG_STATUS) & THB_STATUS_FLUSH_BUSY_MASK) == 0; }, 400000);
  check(flushed, "the flush for a view of DRAM never ended");
  run_until([this] { return dram_.idle(); }, 20000);
  flushed_at_ = cycle_;
}

// The 16 words of a resident line, read from the data macros. Without the
// arrays the cache is flushed instead, so that DRAM holds every line.
bool Env::cache_line(uint64_t addr, uint32_t* words) {
  if (!cache_visible()) {
    flush_to_dram();
    return false;
  }
  std::string cache;
  int way = -1;
  if (!find_cache_way(addr, cache, way) || way < 0) return false;
  const unsigned set = static_cast<unsigned>((addr >> 6) & 511);
  const unsigned bank = 2 * static_cast<unsigned>(way) + (set >> 8);
  for (unsigned column = 0; column < 2; ++column) {
    const std::string path = cache + ".u_data.g_bank[" + std::to_string(bank) +
                             "].u_line.g_macros.g_row[0].g_col[" + std::to_string(column) +
                             "].g_256x256.u_macro.mem";
    std::vector<uint32_t> half;
    vpiHandle object = nullptr;
    if (!element(path, set & 255, half, object) || half.size() < 8) {
      fail("cannot reach " + path + " through VPI");
      return false;
    }
    for (unsigned i = 0; i < 8; ++i) words[8 * column + i] = half[i];
  }
  return true;
}

bool Env::flip_cache_bit(uint64_t addr, unsigned bit) {
  std::string cache;
  int way = -1;
  if (!find_cache_way(addr, cache, way)) return false;
  const unsigned set = static_cast<unsigned>((addr >> 6) & 511);
  if (way < 0) return false;

  const unsigned bank = 2 * static_cast<unsigned>(way) + (set >> 8);
  std::string path;
  unsigned position = bit;
  if (bit < 512) {
    path = cache + ".u_data.g_bank[" + std::to_string(bank) + "].u_line.g_macros.g_row[0].g_col[" +
           std::to_string(bit / 256) + "].g_256x256.u_macro.mem";
    position = bit % 256;
  } else {
    path = cache + ".u_data.g_bank[" + std::to_string(bank) +
           "].u_check.g_macros.g_row[0].g_col[0].g_256x32.u_macro.mem";
    position = bit - 512;
  }
  std::vector<uint32_t> words;
  vpiHandle object = nullptr;
  if (!element(path, set & 255, words, object)) {
    fail("cannot reach " + path + " through VPI");
    return false;
  }
  words[position / 32] ^= 1u << (position % 32);
  put_bits(object, words);
  top_->eval();
  return true;
}

}  // namespace thb::top
