// Heap allocator testbench core
#include "heap_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vtb_heap_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace thb {

namespace {

constexpr unsigned kMaxPrinted = 25;
constexpr unsigned kSettleCycles = 8;
constexpr uint64_t kOtherBase = 0x0080000000ull / 64;  // lines of the other client
constexpr uint64_t kOtherLines = 1u << 16;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

// Reference model

void HeapModel::configure(uint64_t heap_size) {
  chunks_ = std::min<uint64_t>(heap_size >> 13, kMaxChunks);
  limit_ = chunks_ * kChunkGranules;
  clear();
}

void HeapModel::clear() {
  live_.clear();
  order_.clear();
  index_.clear();
  live_granules_ = 0;
}

bool HeapModel::occupied(uint64_t begin, uint64_t end) const {
  auto next = live_.lower_bound(static_cast<uint32_t>(std::min<uint64_t>(begin, UINT32_MAX)));
  if (next != live_.end() && next->first < end) return true;
  if (next != live_.begin()) {
    auto before = std::prev(next);
    if (before->first + uint64_t{granules(before->second)} > begin) return true;
  }
  return false;
}

std::string HeapModel::check_alloc(uint32_t offset, unsigned cls) const {
  const uint64_t size = granules(cls);
  if (offset == 0) return "offset 0 handed out";
  if (offset % size != 0) return "offset " + hex(offset) + " not aligned to class " + std::to_string(cls);
  if (offset < kChunkGranules) return "offset " + hex(offset) + " inside chunk 0";
  if (offset + size > limit_) return "block " + hex(offset) + " of class " + std::to_string(cls) + " past the heap";
  if (occupied(offset, offset + size)) {
    return "block " + hex(offset) + " of class " + std::to_string(cls) + " overlaps a live block";
  }
  return "";
}

void HeapModel::add(uint32_t offset, unsigned cls) {
  live_[offset] = cls;
  index_[offset] = order_.size();
  order_.push_back(offset);
  live_granules_ += granules(cls);
}

void HeapModel::remove(uint32_t offset) {
  auto found = live_.find(offset);
  if (found == live_.end()) return;
  live_granules_ -= granules(found->second);
  live_.erase(found);
  const size_t index = index_[offset];
  const uint32_t last = order_.back();
  order_[index] = last;
  index_[last] = index;
  order_.pop_back();
  index_.erase(offset);
}

bool HeapModel::slot_free(unsigned cls) const {
  const uint64_t size = granules(cls);
  std::vector<std::pair<uint64_t, uint64_t>> used;
  for (const auto& block : live_) used.emplace_back(block.first, block.first + granules(block.second));
  std::sort(used.begin(), used.end());
  uint64_t start = kChunkGranules;
  auto gap = [&](uint64_t begin, uint64_t end) {
    const uint64_t aligned = (begin + size - 1) / size * size;
    return aligned + size <= end;
  };
  for (const auto& range : used) {
    if (range.first > start && gap(start, range.first)) return true;
    start = std::max(start, range.second);
  }
  return gap(start, limit_);
}

// Bench

Bench::Bench(const std::string& name, const Options& options, int argc, char** argv)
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
  top_.reset(new Vtb_heap_top(context_.get()));
  model_.configure(options.heap_size);
  top_->heap_base_i = options.heap_base;
  top_->heap_size_i = options.heap_size;
  top_->heap_meta_base_i = options.meta_base;

  // Reset falls after time 0, so the asynchronous reset sees an edge
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  context_->timeInc(1);
  reset(8, false);

  // As format does
  if (options.init) init_pending_ = true;
}

Bench::~Bench() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

uint64_t Bench::random() {
  random_state_ ^= random_state_ << 13;
  random_state_ ^= random_state_ >> 7;
  random_state_ ^= random_state_ << 17;
  return random_state_;
}

bool Bench::chance(double probability) {
  if (probability >= 1.0) return true;
  return static_cast<double>(random() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

// Mostly small classes, as descriptors are
unsigned Bench::pick_class(unsigned max_class) {
  static const unsigned weights[kClasses] = {30, 20, 16, 10, 7, 5, 4, 3, 3, 2};
  unsigned total = 0;
  for (unsigned cls = 0; cls <= max_class; ++cls) total += weights[cls];
  unsigned pick = static_cast<unsigned>(random() % total);
  for (unsigned cls = 0; cls <= max_class; ++cls) {
    if (pick < weights[cls]) return cls;
    pick -= weights[cls];
  }
  return 0;
}

void Bench::fail(const std::string& text) {
  if (failures_ < static_cast<int>(kMaxPrinted)) {
    std::printf("  [%s] cycle %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(cycle_), text.c_str());
  }
  ++failures_;
}

void Bench::free_random(unsigned count) { random_frees_ += count; }

bool Bench::traffic_idle() const {
  return alloc_queue_.empty() && free_queue_.empty() && random_frees_ == 0 && !alloc_presenting_ &&
         !free_presenting_ && pending_.empty() && !init_pending_ && !reload_pending_ &&
         other_queue_.empty() && !other_presenting_ && other_open_ == 0;
}

void Bench::drive_inputs() {
  Vtb_heap_top& top = *top_;
  top.rst_ni = in_reset_ ? 0 : 1;
  axi_drive(top, slave_);

  // Allocation requests
  if (!alloc_presenting_ && !alloc_queue_.empty() && chance(alloc_rate_)) {
    alloc_presenting_ = true;
    alloc_presented_ = alloc_queue_.front();
    alloc_queue_.pop_front();
  }
  top.alloc_req_valid_i = alloc_presenting_;
  top.alloc_class_i = alloc_presenting_ ? alloc_presented_ : static_cast<unsigned>(random() & 15);

  // Frees, of a live block not already on its way
  if (!free_presenting_ && chance(free_rate_)) {
    if (!free_queue_.empty()) {
      free_presenting_ = true;
      free_presented_ = free_queue_.front();
      free_queue_.pop_front();
    } else if (random_frees_ != 0 && model_.live_count() <= freeing_.size()) {
      // Nothing left to free
      random_frees_ = 0;
    } else if (random_frees_ != 0) {
      for (unsigned tries = 0; tries < 64; ++tries) {
        const uint32_t offset = model_.live_at(random() % model_.live_count());
        if (freeing_.count(offset)) continue;
        free_presenting_ = true;
        free_presented_ = Block{offset, model_.live_class(offset)};
        --random_frees_;
        break;
      }
    }
    if (free_presenting_) freeing_.insert(free_presented_.offset);
  }
  top.free_valid_i = free_presenting_;
  top.free_offset_i = free_presenting_ ? free_presented_.offset : static_cast<uint32_t>(random());
  top.free_class_i = free_presenting_ ? free_presented_.cls : static_cast<unsigned>(random() & 15);

  // Pulses
  init_now_ = init_pending_ && !in_reset_;
  if (init_now_) init_pending_ = false;
  top.init_i = init_now_;
  top.reload_i = reload_pending_ && !in_reset_;
  if (top.reload_i) reload_pending_ = false;
  top.spill_req_i = spill_now_;

  // Other cache client: noise reads and flushes
  if (!other_presenting_ && !in_reset_) {
    if (!other_queue_.empty()) {
      other_presenting_ = true;
      other_op_ = other_queue_.front();
      other_queue_.pop_front();
      other_line_ = kOtherBase + random() % kOtherLines;
    } else if (chance(noise_rate_)) {
      other_presenting_ = true;
      other_op_ = 0;
      other_line_ = kOtherBase + random() % kOtherLines;
    }
  }
  top.other_req_valid_i = other_presenting_;
  top.other_req_op_i = other_op_;
  top.other_req_id_i = other_id_ & 0xff;
  top.other_req_line_i = other_line_;
}

void Bench::respond(bool ok, uint32_t offset) {
  if (pending_.empty()) {
    fail("allocation response with no request open");
    return;
  }
  const Pending request = pending_.front();
  pending_.pop_front();
  if (trace_) {
    std::printf("%llu alloc class %u -> ok %d offset %s\n", static_cast<unsigned long long>(cycle_), request.cls, ok,
                hex(offset).c_str());
  }
  if (record) {
    latencies.push_back(cycle_ - request.accept_cycle);
    response_cycles.push_back(cycle_);
  }
  if (ok) {
    ++allocs_ok;
    const std::string error = model_.check_alloc(offset, request.cls);
    if (!error.empty()) {
      fail(error);
    } else {
      model_.add(offset, request.cls);
    }
  } else {
    ++allocs_failed;
    if (offset != 0) fail("failed allocation with offset " + hex(offset));
    if (!check_exhaustion) {
      ++unchecked_failures;
    } else if (model_.slot_free(request.cls)) {
      fail("heap exhausted for class " + std::to_string(request.cls) + " with a free aligned block left (" +
           std::to_string(model_.live_granules()) + " of " + std::to_string(model_.limit() - kChunkGranules) +
           " granules live)");
    }
  }
  if (on_alloc) on_alloc(offset, request.cls, ok);
}

void Bench::watch_axi(const AxiDram::MasterOut& master) {
  if (master.arvalid && slave_.arready) {
    if (reads_.count(master.arid)) fail("ARID reused while in flight");
    reads_[master.arid] = master.araddr / 64;
  }
  if (master.awvalid && slave_.awready) writes_[master.awid] = master.awaddr / 64;
  if (slave_.rvalid && master.rready && slave_.rlast) reads_.erase(slave_.rid);
  if (slave_.bvalid && master.bready) writes_.erase(slave_.bid);
}

void Bench::sample_outputs() {
  Vtb_heap_top& top = *top_;

  if (in_reset_) {
    if (top.alloc_req_ready_o || top.free_ready_o) fail("heap ready during reset");
    if (top.alloc_rsp_valid_o || top.spill_done_o || top.heap_cache_req_valid_o) fail("heap output valid in reset");
  } else if (cycle_ == reset_end_ && (top.alloc_req_ready_o || top.free_ready_o)) {
    fail("heap ready in the first cycle after reset");
  }

  // Responses before this cycle's pulses: a response out now was served
  // before an init given now
  if (top.alloc_rsp_valid_o) {
    respond(top.alloc_rsp_ok_o, top.alloc_rsp_offset_o);
    last_progress_ = cycle_;
  }
  if (top.heap_exhausted_o) ++exhausted_events;
  if (top.heap_mem_err_o) {
    ++mem_err_events;
    if (trace_) std::printf("%llu mem_err\n", static_cast<unsigned long long>(cycle_));
  }
  if (top.heap_other_event_o) fail("heap raised an event other than heap_exhausted or mem_err");
  if (top.spill_done_o) {
    if (!spill_open_) fail("spill_done without a spill request");
    spill_open_ = false;
    ++spill_done_seen_;
  }

  // Handshakes
  if (alloc_presenting_ && top.alloc_req_ready_o) {
    pending_.push_back(Pending{alloc_presented_, cycle_});
    if (record) accept_cycles.push_back(cycle_);
    alloc_presenting_ = false;
    last_progress_ = cycle_;
  }
  if (free_presenting_ && top.free_ready_o) {
    const Block block = free_presented_;
    if (trace_) std::printf("%llu free %s class %u\n", static_cast<unsigned long long>(cycle_), hex(block.offset).c_str(), block.cls);
    freeing_.erase(block.offset);
    free_presenting_ = false;
    ++frees_accepted;
    last_progress_ = cycle_;
    if (!model_.live(block.offset) || model_.live_class(block.offset) != block.cls) {
      if (!expect_assertion) fail("testbench freed a block that is not live: " + hex(block.offset));
    } else if (top.reload_i) {
      // The allocator drops a free taken with the reload pulse, so the block
      // stays live in the state that is read back
      ++frees_dropped;
      if (trace_) std::printf("%llu free dropped by the reload\n", static_cast<unsigned long long>(cycle_));
    } else {
      model_.remove(block.offset);
    }
  }

  if (top.reload_i && trace_) std::printf("%llu reload\n", static_cast<unsigned long long>(cycle_));
  if (init_now_) {
    if (trace_) std::printf("%llu init\n", static_cast<unsigned long long>(cycle_));
    model_.clear();
  }
  if (top.spill_req_i) spill_now_ = false;

  // The heap's cache port
  if (top.heap_cache_req_valid_o && top.heap_cache_req_ready_o) {
    ++heap_requests;
    ++heap_in_flight;
    heap_in_flight_max = std::max(heap_in_flight_max, heap_in_flight);
    last_progress_ = cycle_;
  }
  if (top.heap_cache_rsp_valid_o) {
    if (heap_in_flight == 0) fail("cache response to the heap with nothing in flight");
    if (heap_in_flight) --heap_in_flight;
    last_progress_ = cycle_;
  }

  // Other client
  if (other_presenting_ && top.other_req_ready_o) {
    other_presenting_ = false;
    ++other_open_;
    ++other_id_;
  }
  if (top.other_rsp_valid_o) {
    if (other_open_ == 0) fail("response to the other client with nothing open");
    if (other_open_) --other_open_;
    if (top.other_rsp_status_o != 0) ++other_errors_;
    ++flush_answers_;
  }

  heap_enable_cycles += top.heap_clk_en_o;

  axi_sample(top, master_);
  watch_axi(master_);
  if ((master_.arvalid && slave_.arready) || (master_.awvalid && slave_.awready) || (slave_.rvalid && master_.rready) ||
      (slave_.bvalid && master_.bready)) {
    last_progress_ = cycle_;
  }
  const size_t errors_before = dram_.errors().size();
  dram_.step(master_, slave_, in_reset_);
  for (size_t index = errors_before; index < dram_.errors().size(); ++index) fail("DRAM: " + dram_.errors()[index]);
}

void Bench::cycle() {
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
    ++assertions_seen;
    if (!expect_assertion) fail("assertion failed in the design or the wrapper");
    context_->gotError(false);
  }
  const bool open = !pending_.empty() || alloc_presenting_ || free_presenting_ || spill_open_;
  if (!open) last_progress_ = cycle_;
  if (open && cycle_ - last_progress_ > options_.watchdog) {
    fail("watchdog: nothing accepted or answered and no cache traffic for " + std::to_string(options_.watchdog) +
         " cycles, " + std::to_string(pending_.size()) + " allocations open");
    throw BenchAbort();
  }
  if (cycle_ > options_.max_cycles) {
    fail("cycle limit reached");
    throw BenchAbort();
  }
  if (failures_ >= 100) throw BenchAbort();
}

void Bench::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; ++count) cycle();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t count = 0; count < limit; ++count) {
    if (done()) return true;
    cycle();
  }
  if (done()) return true;
  fail("condition not reached within " + std::to_string(limit) + " cycles");
  return false;
}

// Other traffic pauses meanwhile
void Bench::drain(uint64_t limit) {
  const double noise = noise_rate_;
  noise_rate_ = 0.0;
  if (!run_until([&] { return traffic_idle() && heap_in_flight == 0 && !spill_open_ && dram_.idle(); }, limit)) {
    fail("still open: " + std::to_string(alloc_queue_.size()) + " allocations queued, " +
         std::to_string(pending_.size()) + " unanswered, " + std::to_string(free_queue_.size() + random_frees_) +
         " frees queued, " + std::to_string(heap_in_flight) + " heap cache requests, other client " +
         std::to_string(other_queue_.size() + other_presenting_ + other_open_) + ", DRAM " +
         (dram_.idle() ? "idle" : "busy"));
  }
  run(kSettleCycles);
  noise_rate_ = noise;
}

void Bench::reset(unsigned cycles, bool keep_state) {
  if (trace_) std::printf("%llu reset for %u cycles\n", static_cast<unsigned long long>(cycle_), cycles);
  in_reset_ = true;
  run(cycles);

  // Everything in flight is lost; the live set survives only a reload
  alloc_presenting_ = false;
  free_presenting_ = false;
  freeing_.clear();
  pending_.clear();
  alloc_queue_.clear();
  free_queue_.clear();
  random_frees_ = 0;
  init_pending_ = false;
  reload_pending_ = false;
  spill_now_ = spill_open_ = false;
  other_queue_.clear();
  other_presenting_ = false;
  other_open_ = 0;
  heap_in_flight = 0;
  reads_.clear();
  writes_.clear();
  if (!keep_state) model_.clear();
  in_reset_ = false;
  reset_end_ = cycle_;
  last_progress_ = cycle_;
}

bool Bench::spill() {
  drain();
  spill_now_ = true;
  spill_open_ = true;
  const uint64_t before = spill_done_seen_;
  return run_until([&] { return spill_done_seen_ != before; }, 400000);
}

void Bench::flush_cache() {
  const double noise = noise_rate_;
  noise_rate_ = 0.0;
  const uint64_t before = flush_answers_;
  other_queue_.push_back(4);
  run_until([&] { return flush_answers_ != before && other_open_ == 0 && other_queue_.empty(); }, 400000);
  drain();
  noise_rate_ = noise;
}

// The sequencer may still be waiting on a read with its clock off, or start
// its next refill after a drain, so the allocator counts as idle only with
// nothing in flight and the clock stopped for a few cycles
void Bench::settle() {
  unsigned quiet = 0;
  drain();
  run_until([&] {
    quiet = (heap_in_flight == 0 && top_->heap_clk_en_o == 0) ? quiet + 1 : 0;
    return quiet > 4;
  }, 20000);
}

// Flush, then drop every line, so the allocator's next reads miss. The
// allocator must be idle in between, since a write taken after the flush
// would be lost.
void Bench::evict_cache() {
  settle();
  flush_cache();
  const double noise = noise_rate_;
  noise_rate_ = 0.0;
  const uint64_t before = flush_answers_;
  other_queue_.push_back(5);
  run_until([&] { return flush_answers_ != before && other_open_ == 0 && other_queue_.empty(); }, 10000);
  noise_rate_ = noise;
}

void Bench::drop_cache() {
  const double noise = noise_rate_;
  noise_rate_ = 0.0;
  const uint64_t before = flush_answers_;
  other_queue_.push_back(5);
  run_until([&] { return flush_answers_ != before && other_open_ == 0 && other_queue_.empty(); }, 10000);
  noise_rate_ = noise;
}

// After a spill and a flush, DRAM holds the whole allocator: the state line,
// every free block on the list of its class, linked both ways, and the buddy
// bits. With every head cache spilled the free space must be split exactly
// as the buddy rule gives, so it is computed here from the live set alone.
void Bench::check_dram() {
  const uint64_t meta = options_.meta_base;
  const uint64_t heap = options_.heap_base;
  auto word = [&](uint64_t addr) { return dram_.read_word(addr); };
  if (word(meta + 4 * kStateWordMagic) != kStateMagic) {
    fail("state line has no magic word");
    return;
  }
  const uint64_t bump = word(meta + 4 * kStateWordBump);
  if (bump < 1 || bump > model_.chunks()) fail("bump chunk " + std::to_string(bump) + " outside the heap");
  for (const auto& block : model_.blocks()) {
    if (block.first >= bump * kChunkGranules) fail("live block " + hex(block.first) + " above the bump chunk");
  }

  for (unsigned index = kStateWordBump + 1; index < kStateWordMagic; ++index) {
    if (word(meta + 4 * index) != 0) fail("state line word " + std::to_string(index) + " is not 0");
  }

  // Expected free blocks
  std::array<std::set<uint32_t>, kClasses> expected;
  std::function<void(uint32_t, unsigned)> split = [&](uint32_t offset, unsigned cls) {
    const uint64_t end = offset + uint64_t{granules(cls)};
    if (!model_.occupied(offset, end)) {
      expected[cls].insert(offset);
      return;
    }
    if (model_.live(offset) && model_.live_class(offset) == cls) return;
    if (cls == 0) return;
    split(offset, cls - 1);
    split(offset + granules(cls - 1), cls - 1);
  };
  for (uint64_t chunk = 1; chunk < bump; ++chunk) split(static_cast<uint32_t>(chunk * kChunkGranules), kTopClass);

  // Lists in DRAM
  std::array<std::set<uint32_t>, kClasses> listed;
  const uint64_t bound = bump * kChunkGranules;
  for (unsigned cls = 0; cls < kClasses; ++cls) {
    uint32_t block = word(meta + 4 * cls);
    uint32_t previous = 0;
    unsigned steps = 0;
    while (block != 0) {
      if (block % granules(cls) != 0 || block < kChunkGranules || block >= bound) {
        fail("list " + std::to_string(cls) + " holds a bad offset " + hex(block));
        break;
      }
      if (!listed[cls].insert(block).second || ++steps > bound) {
        fail("list " + std::to_string(cls) + " loops at " + hex(block));
        break;
      }
      const uint64_t addr = heap + uint64_t{block} * 16;
      if (previous != 0 && word(addr + 4) != previous) {
        fail("block " + hex(block) + " on list " + std::to_string(cls) + " links back to " + hex(word(addr + 4)) +
             ", not " + hex(previous));
      }
      previous = block;
      block = word(addr);
    }
    if (listed[cls] != expected[cls]) {
      unsigned shown = 0;
      for (uint32_t offset : expected[cls]) {
        if (!listed[cls].count(offset) && shown++ < 4) fail("free block " + hex(offset) + " of class " + std::to_string(cls) + " missing from its list");
      }
      for (uint32_t offset : listed[cls]) {
        if (!expected[cls].count(offset) && shown++ < 8) fail("list " + std::to_string(cls) + " holds " + hex(offset) + ", which is not a free buddy block");
      }
    }
  }

  // Buddy bits: one per pair, set when exactly one of the two is listed
  unsigned wrong = 0;
  for (uint64_t chunk = 1; chunk < bump; ++chunk) {
    uint8_t line[64];
    dram_.read_bytes(meta + chunk * 64, line, 64);
    for (unsigned cls = 0; cls < kTopClass; ++cls) {
      for (uint32_t pair = 0; pair < (256u >> cls); ++pair) {
        const uint32_t first = static_cast<uint32_t>(chunk * kChunkGranules + pair * 2 * granules(cls));
        const bool expect = listed[cls].count(first) != listed[cls].count(first + granules(cls));
        const unsigned bit = meta_base_bit(cls) + pair;
        const bool stored = (line[bit / 8] >> (bit % 8)) & 1;
        if (stored != expect && wrong++ < 4) {
          fail("buddy bit of class " + std::to_string(cls) + " pair " + hex(first) + " is " + std::to_string(stored));
        }
      }
    }
  }
  if (trace_) std::printf("DRAM check: bump %llu, %zu live\n", static_cast<unsigned long long>(bump), model_.live_count());
}

int Bench::finish() {
  if (expect_assertion) check(assertions_seen != 0, "no assertion reported the fault");
  std::printf("%s %s\n", failures_ == 0 ? "PASS" : "FAIL", name_.c_str());
  std::fflush(stdout);
  return failures_ == 0 ? 0 : 1;
}

}  // namespace thb
