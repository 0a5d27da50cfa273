// Update engine testbench core
#include "update_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <stdexcept>

#include "Vtb_update_top.h"
#include "Vtb_update_top__Dpi.h"
#include "svdpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace thb {

using namespace ref;

namespace {

constexpr unsigned kMaxPrinted = 30;
constexpr unsigned kSets = 512;
constexpr unsigned kWays = 8;
constexpr unsigned kTagBits = 25;
constexpr unsigned kBlkCommitted = 1;
constexpr unsigned kBlkInvalidate = 2;
constexpr unsigned kQuietSettle = 8;
constexpr unsigned kFetchState = 5;  // StFetch and StEmit of the sequencer
constexpr unsigned kEmitState = 11;

// Last line written into each block allocated for a new copy. It is kept here
// rather than in the bench, which is one per process.
std::map<uint32_t, uint64_t> last_written;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string pua_text(uint64_t pua) { return hex(pb_of(pua)) + ":" + std::to_string(unit_of(pua)); }

bool overlaps(uint32_t a, unsigned a_class, uint32_t b, unsigned b_class) {
  const uint64_t a_end = uint64_t{a} + (uint64_t{1} << a_class);
  const uint64_t b_end = uint64_t{b} + (uint64_t{1} << b_class);
  return a < b_end && b < a_end;
}

}  // namespace

UpdateBench::UpdateBench(const std::string& name, const Options& options, int argc, char** argv)
    : name_(name),
      options_(options),
      context_(new VerilatedContext),
      dram_(options.dram),
      random_state_(options.seed * 0x2545f4914f6cdd1dull + 7) {
  context_->commandArgs(argc, argv);
  trace_ = std::getenv("THB_TRACE") != nullptr;
  context_->fatalOnError(false);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed));
  top_.reset(new Vtb_update_top(context_.get()));
  const svScope scope = svGetScopeFromName("TOP.tb_update_top");
  if (scope == nullptr) {
    fail("no DPI scope TOP.tb_update_top");
    throw BenchAbort();
  }
  svSetScope(scope);

  // Reset falls after time 0, so the asynchronous reset sees an edge
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  context_->timeInc(1);
  reset(8);
}

UpdateBench::~UpdateBench() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

uint64_t UpdateBench::random() {
  random_state_ ^= random_state_ << 13;
  random_state_ ^= random_state_ >> 7;
  random_state_ ^= random_state_ << 17;
  return random_state_;
}

bool UpdateBench::chance(double probability) {
  if (probability >= 1.0) return true;
  return static_cast<double>(random() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

void UpdateBench::fail(const std::string& text) {
  if (failures_ < static_cast<int>(kMaxPrinted)) {
    std::printf("  [%s] cycle %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(cycle_),
                text.c_str());
    std::fflush(stdout);
  }
  if (failures_ == 0) first_failure_ = text.substr(0, text.find('\n'));
  ++failures_;
  if (failures_ >= 200) throw BenchAbort();
}

// ---------------------------------------------------------------------------
// Setup
// ---------------------------------------------------------------------------

void UpdateBench::init_heap() {
  heap_init_ = true;
  cycle();
  heap_init_ = false;
  run(4);
  run_until([&] { return !top_->heap_clk_en_o && top_->alloc_req_ready_o; }, 200000);
  run(4);
}

void UpdateBench::preload(uint32_t lbn, uint32_t granule, const std::vector<uint32_t>& words) {
  // DRAM is written behind the cache, so the cache must hold no copy of the
  // lines: write back what is dirty first, and drop every line after
  if (!quiet()) wait_quiet();
  settle_heap();
  flush();
  for (size_t i = 0; i < words.size(); ++i) dram_.write_word(desc_addr(granule) + 4 * i, words[i]);
  dram_.write_word(dir_addr(lbn), granule);
  invalidate();
  entries_[lbn] = granule;
  const unsigned size_class = std::min<unsigned>(read_header(words).size_class, 9);
  for (const auto& [offset, other] : live_) {
    if (overlaps(offset, other, granule, size_class)) fail("preloads overlap at " + hex(granule));
  }
  live_[granule] = size_class;
}

void UpdateBench::preload_state(uint32_t lbn, uint32_t granule, const LbState& state) {
  LbModel& model = model_[lbn];
  model.state = state;
  model.words = encode(state);
  model.raw = false;
  model.history.push_back(model.words);
  preload(lbn, granule, model.words);
}

void UpdateBench::preload_raw(uint32_t lbn, uint32_t granule, const std::vector<uint32_t>& words) {
  LbModel& model = model_[lbn];
  model.state.reset();
  model.words = words;
  model.raw = true;
  model.history.push_back(words);
  preload(lbn, granule, words);
}

void UpdateBench::submit(std::vector<UpdLu> group) {
  if (group.empty()) return;
  Group entry;
  entry.lus = std::move(group);
  entry.lbn = static_cast<uint32_t>(entry.lus.front().lpn >> kPosBits) & kLbnMask;
  groups_.push_back(std::move(entry));
  timings.emplace_back();
  const size_t index = groups_.size() - 1;
  for (size_t lu = 0; lu < groups_[index].lus.size(); ++lu) lu_queue_.emplace_back(index, lu);
}

bool UpdateBench::quiet() const {
  if (!lu_queue_.empty() || lu_presenting_ || !locks_.empty()) return false;
  for (const auto& item : tag_groups_) {
    if (!item.second.empty()) return false;
  }
  for (const auto& item : open_groups_) {
    if (!item.second.empty()) return false;
  }
  return top_->update_idle_o && alloc_classes_.empty() && bench_queue_.empty() &&
         !bench_presenting_ && bench_open_.empty() && update_requests_.empty();
}

void UpdateBench::trace_cycle() {
  Vtb_update_top& top = *top_;
  const unsigned long long now = cycle_;
  if (lu_presenting_ && top.upd_lu_ready_o) {
    const auto [index, position] = lu_queue_.front();
    const UpdLu& lu = groups_[index].lus[position];
    std::printf("%llu lu group %zu #%zu stream %u tag %u lpn %s pua %s slot %u\n", now, index, position, lu.stream,
                lu.tag, hex(lu.lpn).c_str(), pua_text(lu.pua).c_str(), lu.slot);
  }
  if (top.commit_valid_o && commit_ready_) {
    std::printf("%llu commit tag %u status %u pua %s slot %u\n", now, top.commit_tag_o, top.commit_status_o,
                pua_text(top.commit_pua_o).c_str(), top.commit_slot_o);
  }
  if (top.blk_op_valid_o && blk_ready_) {
    std::printf("%llu blk op %u pb %s count %u\n", now, top.blk_op_o, hex(top.blk_pbn_o).c_str(), top.blk_count_o);
  }
  const unsigned states = (top.update_state_o << 8) | (top.update_dec_state_o << 4) | top.update_emit_state_o;
  if (states != traced_states_) {
    std::printf("%llu state %u decoder %u writer %u%s\n", now, top.update_state_o, top.update_dec_state_o,
                top.update_emit_state_o, top.update_clk_en_now_o ? "" : " (clock off)");
    traced_states_ = states;
  }
  if (top.excl_req_valid_o && excl_ready_) std::printf("%llu excl req LB %u\n", now, top.excl_req_lbn_o);
  if (excl_gnt_) std::printf("%llu excl grant\n", now);
  if (top.excl_rel_valid_o) std::printf("%llu excl release LB %u\n", now, top.excl_rel_lbn_o);
  if (top.alloc_req_valid_o && top.alloc_req_ready_o) std::printf("%llu alloc class %u\n", now, top.alloc_class_o);
  if (top.alloc_rsp_valid_o) {
    std::printf("%llu alloc rsp ok %u offset %s\n", now, top.alloc_rsp_ok_o, hex(top.alloc_rsp_offset_o).c_str());
  }
  if (top.free_valid_o && top.free_ready_o) {
    std::printf("%llu free offset %s class %u\n", now, hex(top.free_offset_o).c_str(), top.free_class_o);
  }
  if (top.upd_cache_valid_o && top.upd_cache_ready_o) {
    std::printf("%llu cache req id %u op %u line %s byte_en %s cas word %u expect %s new %s\n", now,
                top.upd_cache_id_o, top.upd_cache_op_o, hex(top.upd_cache_line_o).c_str(),
                hex(top.upd_cache_byte_en_o).c_str(), top.upd_cache_cas_word_o,
                hex(top.upd_cache_cas_expect_o).c_str(), hex(top.upd_cache_cas_new_o).c_str());
    if (top.upd_cache_op_o == kWriteMask || top.upd_cache_op_o == kWriteFull) {
      std::printf("    data");
      for (unsigned word = 0; word < 16; ++word) std::printf(" %08x", top.upd_cache_data_o[word]);
      std::printf("\n");
    }
  }
  if (top.heap_cache_valid_o && top.heap_cache_ready_o) {
    std::printf("%llu heap cache req op %u line %s\n", now, top.heap_cache_op_o, hex(top.heap_cache_line_o).c_str());
  }
  if (top.heap_cache_rsp_valid_o) std::printf("%llu heap cache rsp status %u\n", now, top.bench_rsp_status_o);
  if (top.upd_cache_rsp_valid_o) {
    std::printf("%llu cache rsp id %u status %u cas_ok %u\n", now, top.bench_rsp_id_o, top.upd_cache_rsp_status_o,
                top.upd_cache_rsp_cas_ok_o);
  }
}

void UpdateBench::print_forms() const {
  std::printf("  checked descriptors by class:");
  for (unsigned size_class = 0; size_class < classes_checked.size(); ++size_class) {
    std::printf(" c%u=%u", size_class, classes_checked[size_class]);
  }
  std::printf("\n  stored maps by width:");
  for (unsigned width = 0; width < widths_checked.size(); ++width) std::printf(" k%u=%u", width, widths_checked[width]);
  std::printf("\n");
}

bool UpdateBench::heap_idle() const { return !top_->heap_clk_en_o; }

void UpdateBench::clear_phases() {
  phase_cycles.fill(0);
  phase_enabled.fill(0);
  phase_cache_enabled.fill(0);
}

void UpdateBench::wait_quiet(uint64_t limit) {
  if (!run_until([&] { return quiet(); }, limit)) {
    std::string open;
    for (const auto& item : open_groups_) {
      if (!item.second.empty()) open += " LB " + std::to_string(item.first);
    }
    fail("not quiet: " + std::to_string(lu_queue_.size()) + " LUs queued, " +
         std::to_string(locks_.size()) + " locks, groups open on" + open +
         (top_->update_idle_o ? "" : ", engine busy"));
    throw BenchAbort();
  }
  run(kQuietSettle);
}

// ---------------------------------------------------------------------------
// Bench cache client
// ---------------------------------------------------------------------------

BenchRsp UpdateBench::cache_op(unsigned op, uint64_t line, uint64_t byte_en, const Line& data) {
  BenchReq request{op, line, byte_en, data, bench_next_id_++ & 0xff};
  bench_queue_.push_back(request);
  const unsigned id = request.id;
  if (!run_until([&] { return bench_done_.count(id) != 0; }, 400000)) throw BenchAbort();
  const BenchRsp response = bench_done_[id];
  bench_done_.erase(id);
  return response;
}

void UpdateBench::flush() {
  const BenchRsp response = cache_op(kFlushAll, 0);
  check(response.status == kCacheOk, "flush-all answered status " + std::to_string(response.status));
}

void UpdateBench::invalidate() {
  const BenchRsp response = cache_op(kInvalAll, 0);
  check(response.status == kCacheOk, "invalidate-all answered status " + std::to_string(response.status));
}

void UpdateBench::settle_heap() {
  run_until([&] { return heap_outstanding_ == 0 && !top_->heap_clk_en_o && cycle_ - heap_quiet_since_ >= 32; },
            200000);
}

void UpdateBench::drop_cache() {
  wait_quiet();
  settle_heap();
  flush();
  invalidate();
}

uint32_t UpdateBench::read_entry(uint32_t lbn) {
  const uint64_t addr = dir_addr(lbn);
  const BenchRsp response = cache_op(kRead, addr / 64);
  check(response.status == kCacheOk, "directory read failed");
  return response.data.words[(addr % 64) / 4];
}

// ---------------------------------------------------------------------------
// Checks
// ---------------------------------------------------------------------------

void UpdateBench::check_blocks() {
  // Every group that changed its LB swapped the directory, and a scrub group
  // whose entry had changed stopped before its allocation
  for (; groups_checked_ < groups_.size(); ++groups_checked_) {
    const Group& group = groups_[groups_checked_];
    if (!group.started || group.dropped) continue;
    const std::string label = "group " + std::to_string(groups_checked_) + " on LB " + std::to_string(group.lbn);
    if (group.result.outcome == GroupOutcome::kWritten && !group.failed && !group.swapped) {
      fail(label + " finished without a directory CAS");
    }
    if (group.result.outcome == GroupOutcome::kCasFailed && group.allocated) {
      fail(label + ": scrub group with a stale entry allocated a block");
    }
  }

  check(excl_requests_ == excl_releases_, std::to_string(excl_requests_) + " exclusive requests but " +
                                              std::to_string(excl_releases_) + " releases");

  // One event per failed group of its kind; mem_err may pulse once per bad line
  check(desc_err_events == desc_err_groups, "desc_err pulsed " + std::to_string(desc_err_events) + " times for " +
                                                std::to_string(desc_err_groups) + " corrupt groups");
  check(heap_exhausted_events == heap_err_groups,
        "heap_exhausted pulsed " + std::to_string(heap_exhausted_events) + " times for " +
            std::to_string(heap_err_groups) + " groups refused by the heap");
  check(mem_err_events >= mem_err_groups && (mem_err_groups != 0 || mem_err_events == 0),
        "mem_err pulsed " + std::to_string(mem_err_events) + " times for " + std::to_string(mem_err_groups) +
            " groups with memory errors");

  const std::string diff = compare_counts(expected_blocks_, seen_blocks_);
  check(diff.empty(), "block-table operations: " + diff);
}

void UpdateBench::check_heap() {
  for (const auto& [offset, size_class] : allocated_) {
    fail("heap block " + hex(offset) + " class " + std::to_string(size_class) +
         " allocated but neither in the directory nor freed");
  }
  std::map<uint32_t, unsigned> want;
  for (const auto& [lbn, entry] : entries_) {
    if (entry != 0) want[entry] = 0;
  }
  for (const auto& [offset, size_class] : live_) {
    if (!want.count(offset)) {
      fail("heap block " + hex(offset) + " replaced in the directory but never freed");
    }
  }
}

void UpdateBench::check_dram() {
  flush();

  // Every directory entry the model does not know is 0
  for (uint32_t lbn = 0; lbn < options_.lb_count; ++lbn) {
    const uint32_t entry = dram_.read_word(dir_addr(lbn));
    if (entry != 0 && !model_.count(lbn)) {
      fail("LB " + std::to_string(lbn) + " has directory entry " + hex(entry) + " but was never written");
    }
  }

  for (const auto& [lbn, model] : model_) {
    const uint32_t entry = dram_.read_word(dir_addr(lbn));
    const std::string label = "LB " + std::to_string(lbn);
    auto known = entries_.find(lbn);
    if (known != entries_.end() && known->second != entry) {
      fail(label + ": directory holds " + hex(entry) + ", the engine's last CAS wrote " + hex(known->second));
    }
    // Byte-exact image; an empty image stands for directory entry 0
    const uint64_t addr = desc_addr(entry);
    auto matches = [&](const std::vector<uint32_t>& image) {
      if (image.empty() || entry == 0) return image.empty() && entry == 0;
      for (size_t i = 0; i < image.size(); ++i) {
        if (dram_.read_word(addr + 4 * i) != image[i]) return false;
      }
      return true;
    };
    const bool match = matches(model.words);
    if (!match && (model.words.empty() || entry == 0)) {
      fail(label + ": directory holds " + hex(entry) + (entry == 0 ? ", expected a descriptor" : ", expected none"));
      continue;
    }
    if (entry == 0) continue;
    std::vector<uint32_t> words(model.words.size());
    for (size_t i = 0; i < words.size(); ++i) words[i] = dram_.read_word(addr + 4 * i);
    if (!match) {
      size_t first = 0;
      unsigned differ = 0;
      for (size_t i = 0; i < words.size(); ++i) {
        if (words[i] == model.words[i]) continue;
        if (differ++ == 0) first = i;
      }
      const size_t from = first > 2 ? first - 2 : 0;
      const size_t to = std::min(words.size(), first + 6);
      const std::vector<uint32_t> got(words.begin() + from, words.begin() + to);
      const std::vector<uint32_t> want(model.words.begin() + from, model.words.begin() + to);
      fail(label + ": descriptor at " + hex(entry) + " differs from the model in " + std::to_string(differ) +
           " of " + std::to_string(words.size()) + " words, first word " + std::to_string(first) +
           "\n      got  [" + std::to_string(from) + "] " + to_hex(got) + "\n      want [" + std::to_string(from) +
           "] " + to_hex(want));
      continue;
    }
    if (model.raw) continue;

    // The rest of the block is zero
    const uint64_t block_bytes = uint64_t{16} << std::min<unsigned>(words_class(model.words), 9);
    const uint64_t line_end = ((addr + 4 * model.words.size() + 63) / 64) * 64 - addr;
    const uint64_t tail_end = std::min(block_bytes, line_end);
    for (uint64_t offset = 4 * model.words.size(); offset < tail_end; offset += 4) {
      const uint32_t word = dram_.read_word(addr + offset);
      if (word != 0) {
        fail(label + ": byte " + std::to_string(offset) + " of its class " +
             std::to_string(words_class(model.words)) + " block holds " + hex(word) + ", past the " +
             std::to_string(4 * model.words.size()) + "-byte descriptor");
        break;
      }
    }

    // Forms covered
    const Parsed parsed = parse_descriptor(vector_reader(model.words));
    ++classes_checked[std::min<unsigned>(parsed.header.size_class, 9)];
    for (unsigned map = 0; map < kNumMaps; ++map) {
      if (parsed.stored[map]) ++widths_checked[parsed.width[map]];
    }

    // Translation of every position
    const uint64_t base = addr;
    const WordReader reader = [this, base](uint64_t index) { return dram_.read_word(base + 4 * index); };
    const FlatLb flat = flatten(model.state);
    for (unsigned p = 0; p < kLusPerLb; ++p) {
      const Lookup lookup = lookup_descriptor(reader, lbn, p);
      const bool same = flat[p].mapped ? lookup.status == Status::kOk && lookup.pua == flat[p].pua &&
                                             lookup.slot == flat[p].slot
                                       : lookup.status == Status::kUnmapped;
      if (!same) {
        fail(label + " p " + std::to_string(p) + ": DRAM translates to " + status_name(lookup.status) + " " +
             pua_text(lookup.pua) + " slot " + std::to_string(lookup.slot) + ", model " +
             (flat[p].mapped ? pua_text(flat[p].pua) + " slot " + std::to_string(flat[p].slot) : "unmapped"));
        break;
      }
    }
  }

  // Descriptors in the directory never overlap
  std::vector<std::pair<uint32_t, unsigned>> blocks;
  for (const auto& [lbn, model] : model_) {
    const uint32_t entry = dram_.read_word(dir_addr(lbn));
    if (entry == 0) continue;
    const unsigned size_class = std::min<unsigned>(read_header({dram_.read_word(desc_addr(entry)),
                                                                dram_.read_word(desc_addr(entry) + 4),
                                                                dram_.read_word(desc_addr(entry) + 8),
                                                                dram_.read_word(desc_addr(entry) + 12)})
                                                       .size_class,
                                                   9);
    for (const auto& block : blocks) {
      if (overlaps(block.first, block.second, entry, size_class)) {
        fail("descriptors at " + hex(block.first) + " and " + hex(entry) + " overlap");
      }
    }
    blocks.emplace_back(entry, size_class);
  }
}

void UpdateBench::reset_and_check(unsigned cycles) {
  // A flush cut by the reset would leave a partial snapshot in DRAM
  run_until([&] { return bench_queue_.empty() && !bench_presenting_ && bench_open_.empty(); }, 400000);
  reset(cycles);

  for (const auto& [lbn, model] : model_) {
    const uint32_t entry = dram_.read_word(dir_addr(lbn));
    bool match = false;
    for (const auto& image : model.history) {
      if (image.empty()) {
        match = match || entry == 0;
        continue;
      }
      if (entry == 0) continue;
      bool same = true;
      for (size_t i = 0; i < image.size() && same; ++i) {
        same = dram_.read_word(desc_addr(entry) + 4 * i) == image[i];
      }
      match = match || same;
    }
    if (!match) {
      std::vector<uint32_t> words(std::min<size_t>(model.words.size() + 4, 64));
      for (size_t i = 0; i < words.size() && entry != 0; ++i) words[i] = dram_.read_word(desc_addr(entry) + 4 * i);
      fail("after reset LB " + std::to_string(lbn) + " holds none of its images (entry " + hex(entry) +
           "): " + to_hex(words));
    }
  }

  // Fresh memory and model
  dram_.clear_memory();
  model_.clear();
  clear_traffic();
  expected_blocks_ = BlockCounts();
  seen_blocks_ = BlockCounts();
  entries_.clear();
  live_.clear();
  allocated_.clear();
  last_written.clear();
  excl_requests_ = excl_releases_ = 0;
  desc_err_events = mem_err_events = heap_exhausted_events = 0;
  desc_err_groups = mem_err_groups = heap_err_groups = 0;
  init_heap();
}

// ---------------------------------------------------------------------------
// Model side of the traffic
// ---------------------------------------------------------------------------

void UpdateBench::start_group(size_t index) {
  Group& group = groups_[index];
  LbModel& model = model_[group.lbn];
  if (model.history.empty()) model.history.push_back(model.words);
  for (const auto& item : open_groups_) {
    if (!item.second.empty()) {
      fail("group on LB " + std::to_string(group.lbn) + " taken while the group on LB " +
           std::to_string(item.first) + " still holds its lock");
    }
  }
  group.started = true;
  group.before = model.state;
  group.before_words = model.words;
  group.before_raw = model.raw;

  uint32_t entry = entries_.count(group.lbn) ? entries_[group.lbn] : 0;
  if (model.raw) {
    group.result = fail_group(model.state, group.lus, kRspErrDesc);
    ++desc_err_groups;
  } else {
    group.result = apply_group(model.state, group.lus, timestamp_, entry);
  }
  if (group.result.outcome == GroupOutcome::kWritten) {
    model.state = group.result.state;
    model.words = group.result.words;
      model.history.push_back(model.words);
  }
  expected_blocks_.add(group.result.blocks);
  ++groups_by_stream[group.lus.front().stream % 3];
  if (group.result.outcome == GroupOutcome::kCasFailed) ++cas_failures_expected;
  if (group.lus.front().stream != kStreamHost && group.result.outcome == GroupOutcome::kWritten) {
    for (bool applied : group.result.applied) (applied ? relocations_applied : relocations_stale) += 1;
  }
  for (const CommitRecord& commit : group.result.commits) tag_groups_[commit.tag].push_back(index);
  group.commits_left = static_cast<unsigned>(group.result.commits.size());
  open_groups_[group.lbn].push_back(index);
  timings[index].first_lu = cycle_;
}

void UpdateBench::remodel_failed(size_t index, unsigned status) {
  Group& group = groups_[index];
  for (size_t later = index + 1; later < groups_.size(); ++later) {
    if (groups_[later].started && groups_[later].lbn == group.lbn) {
      fail("group " + std::to_string(index) + " failed after a later group of LB " + std::to_string(group.lbn) +
           " started; the bench cannot re-model it");
      return;
    }
  }

  // Take the predicted outcome back
  for (const auto& [pb, count] : group.result.blocks.committed) expected_blocks_.committed[pb] -= count;
  for (const auto& [pb, count] : group.result.blocks.invalidated) expected_blocks_.invalidated[pb] -= count;
  LbModel& model = model_[group.lbn];
  if (group.result.outcome == GroupOutcome::kWritten) {
    model.state = group.before;
    model.words = group.before_words;
    model.raw = group.before_raw;
      if (!model.history.empty()) model.history.pop_back();
  }
  group.result = fail_group(group.before, group.lus, status);
  group.failed = true;
  expected_blocks_.add(group.result.blocks);
  mem_err_groups += status == kRspErrMem;
  heap_err_groups += status == kRspErrHeap;
}

void UpdateBench::on_commit(unsigned tag, unsigned status, uint64_t pua, unsigned slot) {
  ++commits_seen;
  if (status != kRspOk) ++error_commits;
  auto& queue = tag_groups_[tag];
  if (queue.empty()) {
    fail("commit for tag " + std::to_string(tag) + " with no LU of that tag open");
    return;
  }
  const size_t index = queue.front();
  queue.pop_front();
  Group& group = groups_[index];
  if (!group.started) fail("commit for tag " + std::to_string(tag) + " before its group's first LU was taken");

  const CommitRecord* want = nullptr;
  for (const CommitRecord& commit : group.result.commits) {
    if (commit.tag == tag) want = &commit;
  }
  if (want == nullptr) {
    fail("commit for tag " + std::to_string(tag) + " not in its group");
    return;
  }
  if (group.next_commit < group.result.commits.size() && group.result.commits[group.next_commit].tag != tag) {
    fail("commit of tag " + std::to_string(tag) + " out of group order, expected tag " +
         std::to_string(group.result.commits[group.next_commit].tag));
  }
  ++group.next_commit;
  if (status != want->status && want->status == kRspOk && allowed_errors.count(status) && !group.failed &&
      (error_lbns.empty() || error_lbns.count(group.lbn))) {
    remodel_failed(index, status);
    for (const CommitRecord& commit : group.result.commits) {
      if (commit.tag == tag) want = &commit;
    }
  }
  const std::string label = "commit of tag " + std::to_string(tag) + " (LB " + std::to_string(group.lbn) + ")";
  if (status == kRspOk && !group.swapped) fail(label + ": RspOk before the directory CAS");
  if (status != want->status) {
    fail(label + ": status " + commit_status_name(status) + ", expected " + commit_status_name(want->status));
  } else if (status == kRspOk && (pua != want->pua || slot != want->slot)) {
    fail(label + ": location " + pua_text(pua) + " slot " + std::to_string(slot) + ", expected " +
         pua_text(want->pua) + " slot " + std::to_string(want->slot));
  }
  if (group.commits_left > 0) --group.commits_left;
  free_tags_.insert(tag);
  if (index < timings.size()) timings[index].last_commit = cycle_;
}

bool UpdateBench::assign_tags(size_t index) {
  Group& group = groups_[index];
  if (group.tagged) return true;
  size_t needed = 0;
  for (const UpdLu& lu : group.lus) needed += lu.stream == kStreamHost;
  if (free_tags_.size() < needed) return false;
  for (UpdLu& lu : group.lus) {
    if (lu.stream != kStreamHost) continue;
    auto tag = free_tags_.begin();
    std::advance(tag, below(static_cast<unsigned>(free_tags_.size())));
    lu.tag = *tag;
    free_tags_.erase(tag);
  }
  group.tagged = true;
  return true;
}

void UpdateBench::clear_traffic() {
  lu_queue_.clear();
  lu_presenting_ = false;
  free_tags_.clear();
  for (unsigned tag = 0; tag < 64; ++tag) free_tags_.insert(tag);
  tag_groups_.clear();
  open_groups_.clear();
  locks_.clear();
  alloc_classes_.clear();
  update_requests_.clear();
  bench_queue_.clear();
  bench_presenting_ = false;
  bench_open_.clear();
  bench_done_.clear();
  for (Group& group : groups_) {
    if (!group.swapped) group.dropped = true;  // cut by the reset
    group.started = true;
  }
}

// ---------------------------------------------------------------------------
// Cycle
// ---------------------------------------------------------------------------

namespace {

template <std::size_t N>
void put_wide(VlWide<N>& target, const Line& line) {
  for (unsigned word = 0; word < 16; ++word) target[word] = line.words[word];
}

}  // namespace

void UpdateBench::drive_inputs() {
  Vtb_update_top& top = *top_;
  top.rst_ni = in_reset_ ? 0 : 1;
  top.cfg_enable_i = 1;
  top.cfg_lb_count_i = options_.lb_count;
  top.cfg_dir_base_i = options_.dir_base;
  top.cfg_heap_base_i = options_.heap_base;
  top.cfg_heap_size_i = options_.heap_size;
  top.cfg_heap_meta_base_i = options_.heap_meta_base;
  if (!in_reset_ && options_.timestamp_period != 0 && cycle_ % options_.timestamp_period == 0) {
    timestamp_ = (timestamp_ + 1) & ((1u << kTimestampBits) - 1);
  }
  top.timestamp_i = timestamp_;
  axi_drive(top, slave_);

  // Packer
  if (!lu_presenting_ && !in_reset_ && !lu_queue_.empty() && assign_tags(lu_queue_.front().first) &&
      chance(options_.lu_valid)) {
    lu_presenting_ = true;
  }
  top.upd_lu_valid_i = lu_presenting_;
  if (!lu_queue_.empty()) {
    const auto [index, position] = lu_queue_.front();
    const Group& group = groups_[index];
    const UpdLu& lu = group.lus[position];
    top.upd_lu_stream_i = lu.stream;
    top.upd_lu_last_i = position + 1 == group.lus.size();
    top.upd_lu_tag_i = lu.tag;
    top.upd_lu_lpn_i = lu.lpn;
    top.upd_lu_pua_i = lu.pua;
    top.upd_lu_slot_i = lu.slot;
    top.upd_lu_src_pua_i = lu.src_pua;
    top.upd_lu_src_slot_i = lu.src_slot;
    top.upd_lu_scrub_dir_i = lu.scrub_dir;
  } else {
    top.upd_lu_stream_i = static_cast<uint32_t>(random() & 3);
    top.upd_lu_lpn_i = random() & kPuaMask;
  }

  // Front end and block table
  commit_ready_ = !in_reset_ && chance(options_.commit_ready);
  blk_ready_ = !in_reset_ && chance(options_.blk_ready);
  top.commit_ready_i = commit_ready_;
  top.blk_op_ready_i = blk_ready_;
  unsigned waiting = 0;
  for (const Lock& lock : locks_) waiting += !lock.granted;
  excl_ready_ = !in_reset_ && locks_.size() < 2 && waiting == 0 && chance(options_.excl_ready);
  top.excl_req_ready_i = excl_ready_;
  excl_gnt_ = false;
  for (const Lock& lock : locks_) {
    if (lock.granted) continue;
    bool held = false;
    for (const Lock& other : locks_) held = held || (other.granted && other.lbn == lock.lbn);
    excl_gnt_ = !held && cycle_ >= lock.grant_at;
    break;
  }
  top.excl_gnt_i = excl_gnt_;

  // Heap controls
  top.heap_init_i = heap_init_;
  top.heap_spill_req_i = 0;

  // Bench client
  if (!bench_presenting_ && !in_reset_ && !bench_queue_.empty()) {
    bench_current_ = bench_queue_.front();
    bench_queue_.pop_front();
    bench_presenting_ = true;
  }
  top.bench_req_valid_i = bench_presenting_;
  top.bench_req_op_i = bench_current_.op;
  top.bench_req_id_i = bench_current_.id;
  top.bench_req_line_i = bench_current_.line;
  top.bench_req_byte_en_i = bench_current_.byte_en;
  put_wide(top.bench_req_data_i, bench_current_.data);
}

void UpdateBench::sample_outputs() {
  Vtb_update_top& top = *top_;
  bool progress = false;
  if (trace_) trace_cycle();

  if (in_reset_) {
    const std::vector<std::pair<const char*, bool>> ports{
        {"upd_lu_ready_o", top.upd_lu_ready_o},     {"excl_req_valid_o", top.excl_req_valid_o},
        {"excl_rel_valid_o", top.excl_rel_valid_o}, {"commit_valid_o", top.commit_valid_o},
        {"blk_op_valid_o", top.blk_op_valid_o},     {"alloc_req_valid_o", top.alloc_req_valid_o},
        {"free_valid_o", top.free_valid_o},         {"cache_req_valid_o", top.upd_cache_valid_o}};
    for (const auto& [port, value] : ports) {
      if (value && reset_reported_.insert(port).second) {
        fail(std::string("update engine's ") + port + " high during reset");
      }
    }
  }

  // idle_o is low while a group taken in an earlier cycle is not finished
  if (top.update_idle_o) {
    for (const auto& item : open_groups_) {
      if (!item.second.empty() && timings[item.second.front()].first_lu < cycle_) {
        fail("idle_o high while the group on LB " + std::to_string(item.first) + " is inside the engine");
        break;
      }
    }
  }

  // Commits
  if (top.commit_valid_o && commit_ready_) {
    on_commit(top.commit_tag_o, top.commit_status_o, top.commit_pua_o, top.commit_slot_o);
    progress = true;
  }

  // Block table
  if (top.blk_op_valid_o && blk_ready_) {
    const unsigned op = top.blk_op_o;
    const uint64_t pbn = top.blk_pbn_o;
    const unsigned count = top.blk_count_o;
    if (count == 0) fail("block-table operation with count 0");
    if (op == kBlkCommitted) {
      seen_blocks_.committed[pbn] += count;
    } else if (op == kBlkInvalidate) {
      seen_blocks_.invalidated[pbn] += count;
    } else {
      fail("block-table operation " + std::to_string(op) + " from the update engine");
    }
    progress = true;
  }

  // Release first: the next group may be taken in the cycle of the release
  if (top.excl_rel_valid_o) {
    const uint32_t lbn = top.excl_rel_lbn_o;
    auto held = std::find_if(locks_.begin(), locks_.end(),
                             [&](const Lock& lock) { return lock.granted && lock.lbn == lbn; });
    if (held == locks_.end()) {
      fail("exclusive release of LB " + std::to_string(lbn) + ", which is not held");
    } else {
      locks_.erase(held);
      ++excl_releases_;
      auto& open = open_groups_[lbn];
      if (open.empty()) {
        fail("release of LB " + std::to_string(lbn) + " with no group open");
      } else {
        const size_t index = open.front();
        open.pop_front();
        if (groups_[index].commits_left != 0) {
          fail("LB " + std::to_string(lbn) + " released before the last commit of its group");
        }
        const std::string counts = compare_counts(expected_blocks_, seen_blocks_);
        if (!counts.empty()) fail("LB " + std::to_string(lbn) + " released before its block-table counts: " + counts);

        if (index < timings.size()) timings[index].released = cycle_;
      }
    }
    progress = true;
  }

  // Packer port
  if (lu_presenting_ && top.upd_lu_ready_o) {
    const auto [index, position] = lu_queue_.front();
    lu_queue_.pop_front();
    lu_presenting_ = false;
    if (position == 0) start_group(index);
    if (index < timings.size() && position + 1 == groups_[index].lus.size()) timings[index].last_lu = cycle_;
    progress = true;
  }

  // Exclusive port
  if (top.excl_req_valid_o && excl_ready_) {
    const uint32_t lbn = top.excl_req_lbn_o;
    bool known = false;
    for (const auto& item : open_groups_) known = known || (item.first == lbn && !item.second.empty());
    if (!known) fail("exclusive request for LB " + std::to_string(lbn) + " with no group taken");
    const unsigned span = options_.grant_delay_max - options_.grant_delay_min + 1;
    locks_.push_back(Lock{lbn, cycle_ + options_.grant_delay_min + below(span), false});
    ++excl_requests_;
    progress = true;
  }
  if (excl_gnt_) {
    for (Lock& lock : locks_) {
      if (!lock.granted) {
        lock.granted = true;
        break;
      }
    }
  }
  // Heap port, observed
  if (top.alloc_req_valid_o && top.alloc_req_ready_o) {
    alloc_classes_.push_back(top.alloc_class_o);
    ++alloc_count;
    for (const auto& item : open_groups_) {
      if (!item.second.empty()) groups_[item.second.front()].allocated = true;
    }
    progress = true;
  }
  if (top.alloc_rsp_valid_o) {
    if (alloc_classes_.empty()) {
      fail("heap response with no allocation open");
    } else {
      const unsigned size_class = alloc_classes_.front();
      alloc_classes_.pop_front();
      const uint32_t offset = top.alloc_rsp_offset_o;
      if (!top.alloc_rsp_ok_o) {
        ++alloc_failures;
        if (!allowed_errors.count(kRspErrHeap)) fail("heap exhausted in a test with room to spare");
      } else {
        if (offset == 0) fail("heap handed out offset 0");
        if (offset % (1u << size_class) != 0) fail("heap block " + hex(offset) + " not aligned to its class");
        if ((uint64_t{offset} + (uint64_t{1} << size_class)) * 16 > options_.heap_size) {
          fail("heap block " + hex(offset) + " class " + std::to_string(size_class) + " past HEAP_SIZE");
        }
        for (const auto* blocks : {&live_, &allocated_}) {
          for (const auto& [other, other_class] : *blocks) {
            if (overlaps(other, other_class, offset, size_class)) {
              fail("heap block " + hex(offset) + " class " + std::to_string(size_class) +
                   " overlaps a block in use at " + hex(other) + " class " + std::to_string(other_class));
            }
          }
        }
        allocated_[offset] = size_class;
        last_written.erase(offset);
      }
    }
    progress = true;
  }
  if (top.free_valid_o && top.free_ready_o) {
    const uint32_t offset = top.free_offset_o;
    const unsigned size_class = top.free_class_o;
    ++free_count;
    bool in_directory = false;
    for (const auto& item : entries_) in_directory = in_directory || item.second == offset;
    auto allocated = allocated_.find(offset);
    auto live = live_.find(offset);
    if (in_directory) {
      fail("free of heap block " + hex(offset) + ", which the directory still holds");
    } else if (allocated != allocated_.end()) {
      if (allocated->second != size_class) fail("free of " + hex(offset) + " with the wrong class");
      allocated_.erase(allocated);
    } else if (live != live_.end()) {
      if (live->second != size_class) {
        fail("free of " + hex(offset) + " with class " + std::to_string(size_class) + ", block has class " +
             std::to_string(live->second));
      }
      live_.erase(live);
    } else {
      fail("free of heap block " + hex(offset) + " that is not in use");
    }
    progress = true;
  }

  // Update engine's cache port, observed
  if (top.upd_cache_valid_o && top.upd_cache_ready_o) {
    CacheSnoop snoop{top.upd_cache_op_o, top.upd_cache_line_o, top.upd_cache_cas_word_o,
                     top.upd_cache_cas_expect_o, top.upd_cache_cas_new_o};
    if (snoop.op == kFlushAll || snoop.op == kInvalAll) fail("update engine issued a barrier");
    const uint64_t addr = snoop.line * 64 + 4 * snoop.word;
    if (snoop.op == kCas) {
      ++cas_seen;
      if (addr < options_.dir_base || addr >= options_.dir_base + 4 * uint64_t{options_.lb_count}) {
        fail("CAS outside the directory at " + hex(addr));
      } else {
        const uint32_t lbn = static_cast<uint32_t>((addr - options_.dir_base) / 4);
        bool held = false;
        for (const Lock& lock : locks_) held = held || (lock.granted && lock.lbn == lbn);
        if (!held) fail("directory CAS on LB " + std::to_string(lbn) + " without its exclusive lock");
      }
    } else if (snoop.op != kRead) {
      const uint64_t start = snoop.line * 64;
      if (start + 64 > options_.dir_base && start < options_.dir_base + 4 * uint64_t{options_.lb_count}) {
        fail("update engine writes the directory other than by CAS");
      }

      // Descriptors are never edited in place: every byte written lies in a
      // block allocated for a new copy
      const uint64_t byte_en = snoop.op == kWriteFull ? ~uint64_t{0} : top.upd_cache_byte_en_o;

      // Blocks of 64 bytes and more take full-line writes; the 16 and 32 byte
      // classes take masked writes of exactly their own bytes
      if (start >= options_.heap_base && start < options_.heap_base + options_.heap_size) {
        const uint64_t granule = (start - options_.heap_base) / 16;
        auto block = allocated_.upper_bound(static_cast<uint32_t>(granule + 3));
        if (block != allocated_.begin()) {
          --block;
          const uint64_t first = block->first;
          const uint64_t end = first + (uint64_t{1} << block->second);
          if (first < granule + 4 && end > granule) {
            uint64_t& last = last_written[block->first];
            last = std::max(last, snoop.line);
            if (block->second >= 2 && snoop.op != kWriteFull) {
              fail("class " + std::to_string(block->second) + " copy written by a masked write (line " +
                   hex(snoop.line) + ")");
            } else if (block->second < 2) {
              const unsigned offset = static_cast<unsigned>((first % 4) * 16);
              const uint64_t own = ((uint64_t{1} << (16u << block->second)) - 1) << offset;
              if (snoop.op != kWriteMask || byte_en != own) {
                fail("class " + std::to_string(block->second) + " copy at " + hex(first) + " written with op " +
                     std::to_string(snoop.op) + " byte_en " + hex(byte_en) + ", expected a masked write of " +
                     hex(own));
              }
            }
          }
        }
      }
      for (unsigned byte = 0; byte < 64; ++byte) {
        if (!((byte_en >> byte) & 1)) continue;
        const uint64_t addr = start + byte;
        bool inside = false;
        if (addr >= options_.heap_base && addr < options_.heap_base + options_.heap_size) {
          const uint64_t granule = (addr - options_.heap_base) / 16;
          auto block = allocated_.upper_bound(static_cast<uint32_t>(granule));
          if (block != allocated_.begin()) {
            --block;
            inside = granule < uint64_t{block->first} + (uint64_t{1} << block->second);
          }
        }
        if (!inside) {
          fail("update engine writes byte " + hex(addr) + " (line " + hex(snoop.line) +
               "), outside every block allocated for a new copy");
          break;
        }
      }
    }
    update_requests_[top.upd_cache_id_o].push_back(snoop);
    progress = true;
  }
  if (top.upd_cache_rsp_valid_o) {
    const unsigned id = top.bench_rsp_id_o;
    auto found = update_requests_.find(id);
    if (found == update_requests_.end() || found->second.empty()) {
      fail("cache response to the update engine for id " + std::to_string(id) + " not open");
    } else {
      // The engine may reuse an id; a successful CAS is told by cas_ok
      auto& open = found->second;
      auto pick = open.begin();
      if (top.upd_cache_rsp_cas_ok_o) {
        pick = std::find_if(open.begin(), open.end(), [](const CacheSnoop& item) { return item.op == kCas; });
        if (pick == open.end()) {
          fail("cas_ok on a response to no CAS");
          pick = open.begin();
        }
      }
      const CacheSnoop snoop = *pick;
      open.erase(pick);
      if (open.empty()) update_requests_.erase(found);
      if (snoop.op == kCas && top.upd_cache_rsp_cas_ok_o) {
        const uint32_t lbn = static_cast<uint32_t>((snoop.line * 64 + 4 * snoop.word - options_.dir_base) / 4);
        const uint32_t old = entries_.count(lbn) ? entries_[lbn] : 0;
        if (snoop.expect != old) {
          fail("CAS on LB " + std::to_string(lbn) + " expected " + hex(snoop.expect) + " but the entry was " +
               hex(old));
        }
        entries_[lbn] = snoop.value;
        auto allocated = allocated_.find(snoop.value);
        auto open = open_groups_.find(lbn);
        if (open == open_groups_.end() || open->second.empty()) {
          fail("directory CAS on LB " + std::to_string(lbn) + " with no group open");
        } else {
          groups_[open->second.front()].swapped = true;
        }
        if (allocated != allocated_.end() && open != open_groups_.end() && !open->second.empty()) {
          const Group& group = groups_[open->second.front()];
          if (group.result.outcome == GroupOutcome::kWritten &&
              allocated->second != words_class(group.result.words)) {
            fail("LB " + std::to_string(lbn) + " new copy in a class " + std::to_string(allocated->second) +
                 " block, the model's descriptor needs class " + std::to_string(words_class(group.result.words)));
          }

          // Lines of the block past the descriptor's last line are not written
          if (options_.whole_block_tail && group.result.outcome == GroupOutcome::kWritten) {
            const uint64_t addr = options_.heap_base + 16 * uint64_t{snoop.value};
            const uint64_t last_line = (addr + 4 * group.result.words.size() - 1) / 64;
            auto written = last_written.find(snoop.value);
            if (written != last_written.end() && written->second > last_line) {
              fail("LB " + std::to_string(lbn) + " new copy at " + hex(snoop.value) + " written up to line " +
                   hex(written->second) + ", past its last line " + hex(last_line));
            }
          }
        }
        if (allocated == allocated_.end()) {
          fail("directory of LB " + std::to_string(lbn) + " set to " + hex(snoop.value) +
               ", which the heap did not hand out");
        } else {
          live_[snoop.value] = allocated->second;
          allocated_.erase(allocated);
          last_written.erase(snoop.value);
        }
      }
    }
    progress = true;
  }

  // Heap's cache traffic, for settling before an invalidate
  if (top.heap_cache_valid_o && top.heap_cache_ready_o) ++heap_outstanding_;
  if (top.heap_cache_rsp_valid_o) --heap_outstanding_;
  if (top.heap_cache_valid_o || heap_outstanding_ != 0 || top.heap_clk_en_o) heap_quiet_since_ = cycle_;

  // Bench client
  if (bench_presenting_ && top.bench_req_ready_o) {
    bench_open_.insert(bench_current_.id);
    bench_presenting_ = false;
    progress = true;
  }
  if (top.bench_rsp_valid_o) {
    const unsigned id = top.bench_rsp_id_o;
    if (!bench_open_.count(id)) {
      fail("bench cache response for id " + std::to_string(id) + " not open");
    } else {
      bench_open_.erase(id);
      BenchRsp response;
      response.status = top.bench_rsp_status_o;
      for (unsigned word = 0; word < 16; ++word) response.data.words[word] = top.bench_rsp_data_o[word];
      bench_done_[id] = response;
    }
    progress = true;
  }

  // Events: write_done, desc_err and mem_err only. The heap raises
  // heap_exhausted, once per refused allocation.
  constexpr uint32_t kWriteDone = 1u << 18;
  constexpr uint32_t kHeapExhausted = 1u << 17;
  constexpr uint32_t kDescErr = 1u << 7;
  constexpr uint32_t kMemErr = 1u << 6;
  const uint32_t events = top.update_events_o;
  if (events & ~(kWriteDone | kDescErr | kMemErr)) {
    fail("update engine raised event bits " + hex(events & ~(kWriteDone | kDescErr | kMemErr)));
  }
  heap_exhausted_events += (top.heap_events_o & kHeapExhausted) != 0;
  desc_err_events += (events & kDescErr) != 0;
  mem_err_events += (events & kMemErr) != 0;
  if (top.upd_cache_rsp_valid_o && top.upd_cache_rsp_status_o != kCacheOk) ++rsp_err_states[top.update_state_o % 32];

  // Enables
  if (!in_reset_) {
    ++measured_cycles;
    update_enable_cycles += top.update_clk_en_o;
    heap_enable_cycles += top.heap_clk_en_o;
  }
  if (phase_count && !in_reset_) {
    const unsigned sequencer = top.update_state_o;
    const unsigned inner = sequencer == kFetchState  ? top.update_dec_state_o
                           : sequencer == kEmitState ? top.update_emit_state_o
                                                     : 0;
    const unsigned state = (16 * sequencer + inner) % kStates;
    ++phase_cycles[state];
    phase_enabled[state] += top.update_clk_en_now_o;
    phase_cache_enabled[state] += top.cache_clk_en_o;
  }

  // DRAM
  axi_sample(top, master_);
  if ((master_.arvalid && slave_.arready) || (master_.awvalid && slave_.awready) ||
      (master_.wvalid && slave_.wready) || (slave_.rvalid && master_.rready) ||
      (slave_.bvalid && master_.bready)) {
    progress = true;
  }
  const size_t errors_before = dram_.errors().size();
  dram_.step(master_, slave_, in_reset_);
  for (size_t index = errors_before; index < dram_.errors().size(); ++index) {
    fail("DRAM: " + dram_.errors()[index]);
  }
  if (progress) last_progress_ = cycle_;
}

void UpdateBench::cycle() {
  drive_inputs();
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
  sample_outputs();
  if (per_cycle) per_cycle();
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (context_->gotError()) {
    fail("assertion failed in the design or the bench top");
    context_->gotError(false);
  }
  const bool open = !in_reset_ && !quiet();
  if (!open) last_progress_ = cycle_;
  if (open && cycle_ - last_progress_ > options_.watchdog) {
    fail("watchdog: no transfer on any port for " + std::to_string(options_.watchdog) + " cycles, " +
         std::to_string(lu_queue_.size()) + " LUs queued, " + std::to_string(locks_.size()) + " locks open");
    throw BenchAbort();
  }
  if (cycle_ > options_.max_cycles) {
    fail("cycle limit reached");
    throw BenchAbort();
  }
}

void UpdateBench::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; ++count) cycle();
}

bool UpdateBench::run_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t count = 0; count < limit; ++count) {
    if (done()) return true;
    cycle();
  }
  if (done()) return true;
  fail("condition not reached within " + std::to_string(limit) + " cycles");
  return false;
}

void UpdateBench::reset(unsigned cycles) {
  if (trace_) std::printf("%llu reset for %u cycles\n", static_cast<unsigned long long>(cycle_), cycles);
  in_reset_ = true;
  clear_traffic();
  run(cycles);
  heap_outstanding_ = 0;
  in_reset_ = false;
  reset_reported_.clear();
  last_progress_ = cycle_;
}

bool UpdateBench::flip(uint64_t line, unsigned bit) {
  const int set = static_cast<int>(line % kSets);
  const uint64_t tag = line / kSets;
  uint64_t row[4];
  for (int word = 0; word < 4; ++word) row[word] = tb_tag_word(set, word);
  for (unsigned way = 0; way < kWays; ++way) {
    uint64_t value = 0;
    for (unsigned index = 0; index < kTagBits; ++index) {
      const unsigned position = way * kTagBits + index;
      value |= ((row[position / 64] >> (position % 64)) & 1) << index;
    }
    if (tb_line_valid(set, static_cast<int>(way)) && value == tag) {
      tb_flip_bit(static_cast<int>(2 * way + set / 256), set % 256, static_cast<int>(bit));
      return true;
    }
  }
  return false;
}

int UpdateBench::finish() {
  unsigned checked = 0;
  for (unsigned count : classes_checked) checked += count;
  if (checked != 0) print_forms();
  if (failures_ == 0) {
    std::printf("PASS %s\n", name_.c_str());
  } else {
    std::printf("FAIL %s: %s (%d failures)\n", name_.c_str(), first_failure_.c_str(), failures_);
  }
  std::fflush(stdout);
  return failures_ == 0 ? 0 : 1;
}

}  // namespace thb
