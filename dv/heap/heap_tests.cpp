// Heap allocator tests
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "Vtb_heap_top.h"
#include "heap_bench.h"
#include "verilated.h"

using namespace thb;

namespace {

int g_argc;
char** g_argv;
uint64_t g_seed = 0;

uint64_t seed_or(uint64_t own) { return g_seed ? g_seed : own; }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

Bench::Options busy_options(uint64_t seed, uint64_t heap_size) {
  Bench::Options options;
  options.seed = seed;
  options.heap_size = heap_size;
  options.dram.seed = seed;
  options.dram.read_latency_min = 20;
  options.dram.read_latency_max = 120;
  options.dram.write_latency_min = 20;
  options.dram.write_latency_max = 120;
  options.dram.ar_ready = 0.7;
  options.dram.aw_ready = 0.7;
  options.dram.w_ready = 0.8;
  options.dram.r_valid = 0.8;
  options.dram.b_valid = 0.8;
  return options;
}

// Random allocations and frees around a target number of live blocks
void random_traffic(Bench& bench, uint64_t cycles, size_t target, unsigned max_class) {
  const uint64_t end = bench.now() + cycles;
  bench.on_alloc = [&](uint32_t, unsigned, bool) {};
  while (bench.now() < end) {
    const size_t live = bench.model().live_count();
    if (bench.queued() < 4 && bench.chance(0.25)) {
      if (live < target && bench.chance(0.6)) {
        bench.alloc(bench.pick_class(max_class));
      } else if (live > 0) {
        bench.free_random();
      }
    }
    bench.cycle();
  }
}

void free_all(Bench& bench) {
  std::vector<std::pair<uint32_t, unsigned>> blocks(bench.model().blocks().begin(), bench.model().blocks().end());
  for (size_t index = blocks.size(); index > 1; --index) std::swap(blocks[index - 1], blocks[bench.random() % index]);
  for (const auto& block : blocks) bench.free_block(block.first, block.second);
  bench.drain();
}

void checkpoint(Bench& bench) {
  bench.check(bench.spill(), "spill did not finish");
  bench.flush_cache();
  bench.check_dram();
}

void idle_enable(Bench& bench) {
  bench.drain();
  bench.run(16);
  const uint64_t before = bench.heap_enable_cycles;
  bench.run(500);
  bench.check(bench.heap_enable_cycles == before,
              "heap clock enable high on " + std::to_string(bench.heap_enable_cycles - before) + " idle cycles");
}

int test_random() {
  Bench::Options options = busy_options(seed_or(1), 2ull << 20);
  Bench bench("heap_random", options, g_argc, g_argv);
  try {
    bench.set_noise(0.3);
    random_traffic(bench, 30000, 500, kTopClass);
    bench.drain();
    checkpoint(bench);
    random_traffic(bench, 10000, 300, 5);
    bench.drain();
    checkpoint(bench);
    bench.set_noise(0.0);
    idle_enable(bench);
    bench.check(bench.allocs_ok > 3000, "too few allocations: " + std::to_string(bench.allocs_ok));
    bench.check(bench.allocs_failed == 0, "allocation failed on a heap with room");
    std::printf("  allocations %llu, frees %llu, cache requests %llu, at most %u in flight\n",
                static_cast<unsigned long long>(bench.allocs_ok), static_cast<unsigned long long>(bench.frees_accepted),
                static_cast<unsigned long long>(bench.heap_requests), bench.heap_in_flight_max);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Space freed as 8 KiB blocks must serve 64-byte allocations once the bump
// region is used up
int test_split() {
  constexpr unsigned kChunks = 16;
  Bench::Options options = busy_options(seed_or(1), (kChunks + 1) * 8192ull);
  Bench bench("heap_split", options, g_argc, g_argv);
  try {
    for (unsigned index = 0; index < kChunks; ++index) bench.alloc(kTopClass);
    bench.drain();
    bench.check(bench.allocs_ok == kChunks, "8 KiB allocations of the whole heap failed");
    bench.alloc(kTopClass);
    bench.drain();
    bench.check(bench.allocs_failed == 1 && bench.exhausted_events == 1, "allocation past the heap did not fail");
    free_all(bench);
    for (unsigned index = 0; index < 2000; ++index) bench.alloc(2);
    bench.drain();
    bench.check(bench.allocs_failed == 1, "64-byte allocations failed with the heap free in 8 KiB blocks");
    bench.check(bench.exhausted_events == 1, "heap_exhausted raised by the 64-byte allocations");
    checkpoint(bench);
    free_all(bench);
    checkpoint(bench);
    for (unsigned index = 0; index < kChunks; ++index) bench.alloc(kTopClass);
    bench.drain();
    bench.check(bench.allocs_failed == 1, "8 KiB blocks did not merge back");
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A small heap filled until allocations fail, each failure checked against
// the model, then recovery after frees
int test_exhaust() {
  constexpr unsigned kChunks = 8;
  Bench::Options options = busy_options(seed_or(1), kChunks * 8192ull + 5000);
  Bench bench("heap_exhaust", options, g_argc, g_argv);
  try {
    for (unsigned round = 0; round < 4; ++round) {
      const uint64_t failed_before = bench.allocs_failed;
      unsigned tries = 0;
      while (bench.allocs_failed - failed_before < 30 && tries++ < 3000) {
        bench.alloc(bench.pick_class(round == 3 ? kTopClass : 6));
        bench.run(bench.random() % 8);
        if (tries % 16 == 0) bench.drain();
      }
      bench.drain();
      bench.check(bench.allocs_failed > failed_before, "the small heap never ran out");

      // Free about half, then the heap must serve again
      const size_t live = bench.model().live_count();
      bench.free_random(static_cast<unsigned>(live / 2));
      bench.drain();
      const uint64_t ok_before = bench.allocs_ok;
      for (unsigned index = 0; index < 8; ++index) bench.alloc(0);
      bench.drain();
      bench.check(bench.allocs_ok > ok_before, "no allocation after frees");
    }
    bench.check(bench.exhausted_events == bench.allocs_failed, "heap_exhausted pulses differ from failed responses");

    // Everything freed merges back into whole chunks, the tail past the last
    // whole chunk is never used
    free_all(bench);
    const uint64_t failed_before = bench.allocs_failed;
    for (unsigned index = 0; index < kChunks; ++index) bench.alloc(kTopClass);
    bench.drain();
    bench.check(bench.allocs_failed == failed_before + 1,
                "expected " + std::to_string(kChunks - 1) + " chunks and one failure, got " +
                    std::to_string(bench.allocs_failed - failed_before) + " failures");
    free_all(bench);
    checkpoint(bench);
    std::printf("  %llu allocations, %llu failed\n", static_cast<unsigned long long>(bench.allocs_ok),
                static_cast<unsigned long long>(bench.allocs_failed));
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Init in mid-traffic, with allocations waiting and cache requests in flight
int test_init() {
  constexpr unsigned kChunks = 24;
  Bench::Options options = busy_options(seed_or(1), kChunks * 8192ull);
  Bench bench("heap_init", options, g_argc, g_argv);
  try {
    bench.set_noise(0.2);
    for (unsigned round = 0; round < 6; ++round) {
      random_traffic(bench, 2000 + bench.random() % 2000, 150, 7);

      // Frees pause, since an old block cannot be freed after init, while
      // allocations and the sequencer's cache requests go on
      bench.set_free_rate(0.0);
      bench.run_until([&] { return bench.free_idle(); }, 1000);
      for (unsigned index = 0; index < 6; ++index) bench.alloc(bench.pick_class(6));
      bench.run(bench.random() % 6);
      bench.init();
      for (unsigned index = 0; index < 6; ++index) bench.alloc(bench.pick_class(6));
      bench.run(2);
      bench.set_free_rate(1.0);
      bench.drain();
    }

    // Right after init the whole heap is free
    bench.init();
    bench.drain();
    const uint64_t failed_before = bench.allocs_failed;
    for (unsigned index = 0; index < kChunks; ++index) bench.alloc(kTopClass);
    bench.drain();
    bench.check(bench.allocs_failed == failed_before + 1, "the heap was not empty after init");

    // Init right behind allocations still in flight
    for (unsigned round = 0; round < 20; ++round) {
      for (unsigned index = 0; index < 4; ++index) bench.alloc(bench.pick_class(5));
      bench.run(bench.random() % 12);
      bench.init();
      bench.drain();
    }
    checkpoint(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Reset in mid-traffic, then init and an allocation in the first cycle after it
int test_reset() {
  Bench::Options options = busy_options(seed_or(1), 512ull << 10);
  Bench bench("heap_reset", options, g_argc, g_argv);
  try {
    bench.init();
    bench.set_noise(0.2);
    for (unsigned round = 0; round < 10; ++round) {
      random_traffic(bench, 500 + bench.random() % 2500, 120, 8);
      bench.reset(1 + static_cast<unsigned>(bench.random() % 6), false);
      bench.init();
      bench.alloc(bench.pick_class(9));
      bench.alloc(bench.pick_class(9));
    }
    bench.drain();
    checkpoint(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Checkpoint spill, DRAM compared with the model, then a reset and the state
// loaded back by the first request
int test_spill() {
  Bench::Options options = busy_options(seed_or(1), 1ull << 20);
  Bench bench("heap_spill", options, g_argc, g_argv);
  try {
    bench.set_noise(0.2);
    for (unsigned round = 0; round < 2; ++round) {
      random_traffic(bench, 6000, 300, kTopClass);
      bench.drain();
      checkpoint(bench);
    }

    // Reload: reset, then a request in the first cycle, with no init
    for (unsigned round = 0; round < 2; ++round) {
      random_traffic(bench, 4000, 300, kTopClass);
      bench.drain();
      checkpoint(bench);
      bench.reset(3, true);
      bench.alloc(bench.pick_class(6));
      bench.free_random(4);
      random_traffic(bench, 6000, 300, kTopClass);
      bench.drain();
      checkpoint(bench);
    }
    bench.check(bench.allocs_failed == 0, "allocation failed on a heap with room");
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Recovery without a reset: after a checkpoint the traffic goes on and warms
// the head caches, then the allocator goes quiet, DRAM is put back as the
// checkpoint left it, the cache drops its lines and a reload pulses with the
// next traffic. The allocator must take its state from the state line again,
// so nothing live at the checkpoint is handed out and the lists match the
// restored live set at the next checkpoint.
int test_reload() {
  Bench::Options options = busy_options(seed_or(1), 1ull << 20);
  Bench bench("heap_reload", options, g_argc, g_argv);
  try {
    bench.set_noise(0.2);
    for (unsigned round = 0; round < 3; ++round) {
      random_traffic(bench, 4000, 300, kTopClass);
      bench.drain();
      checkpoint(bench);
      std::map<uint64_t, std::vector<uint32_t>> image;
      for (uint64_t line : bench.dram().lines_present()) {
        std::vector<uint32_t>& words = image[line];
        for (unsigned word = 0; word < 16; ++word) words.push_back(bench.dram().read_word(line * 64 + 4 * word));
      }
      const std::map<uint32_t, unsigned> live = bench.model().blocks();

      // Recovery starts only on a quiet block, the allocator's clock included,
      // so no write of the old lists can land on the image
      random_traffic(bench, 3000, 400, kTopClass);
      bench.settle();

      // DRAM as the image load leaves it, with no other client between
      bench.set_noise(0.0);
      for (uint64_t line : bench.dram().lines_present()) {
        const auto saved = image.find(line);
        for (unsigned word = 0; word < 16; ++word) {
          bench.dram().write_word(line * 64 + 4 * word, saved == image.end() ? 0 : saved->second[word]);
        }
      }
      bench.drop_cache();
      bench.model().clear();
      for (const auto& [offset, cls] : live) bench.model().add(offset, cls);
      bench.reload();
      if (round == 1) {
        // A lone allocation taken with the pulse must start the state read
        bench.alloc(bench.pick_class(kTopClass));
        bench.drain();
      }
      bench.set_noise(0.2);

      random_traffic(bench, 6000, 300, kTopClass);
      bench.drain();
      checkpoint(bench);
    }
    bench.check(bench.allocs_failed == 0, "allocation failed on a heap with room");
    std::printf("  frees taken with the reload pulse and dropped: %llu\n",
                static_cast<unsigned long long>(bench.frees_dropped));
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A reload takes the bump pointer back from the state line. The chunks past
// it are handed out after the reload, and once it has reached the end of the
// heap the next chunk is refused.
int test_reload_bump() {
  constexpr unsigned kChunks = 24;
  Bench::Options options = busy_options(seed_or(1), (kChunks + 1) * 8192ull);
  Bench bench("heap_reload_bump", options, g_argc, g_argv);
  try {
    for (const unsigned taken : {2u, kChunks}) {
      bench.init();
      for (unsigned index = 0; index < taken; ++index) bench.alloc(kTopClass);
      bench.drain();
      bench.check(bench.model().live_count() == taken, "chunks before the checkpoint were not all granted");
      checkpoint(bench);
      bench.reset(3, true);

      const uint64_t ok_before = bench.allocs_ok;
      const uint64_t failed_before = bench.allocs_failed;
      for (unsigned index = taken; index <= kChunks; ++index) bench.alloc(kTopClass);
      bench.drain();
      bench.check(bench.allocs_ok - ok_before == kChunks - taken && bench.allocs_failed == failed_before + 1,
                  "after a reload with " + std::to_string(taken) + " chunks taken, " +
                      std::to_string(bench.allocs_ok - ok_before) + " more were granted and " +
                      std::to_string(bench.allocs_failed - failed_before) + " refused");
      checkpoint(bench);
      free_all(bench);
    }
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Failed reads of buddy lines: each raises mem_err and drops its operation,
// which may leak a block but never hands one out twice
int test_mem_err() {
  Bench::Options options = busy_options(seed_or(1), 2ull << 20);
  Bench bench("heap_mem_err", options, g_argc, g_argv);
  try {
    bench.check_exhaustion = false;
    random_traffic(bench, 4000, 300, kTopClass);
    unsigned injected = 0;
    for (unsigned round = 0; round < 40; ++round) {
      const uint64_t chunk = 1 + bench.random() % 8;
      bench.dram().inject_error(options.meta_base + chunk * 64, AxiDram::kSlvErr, AxiDram::kRead, 1);
      ++injected;
      random_traffic(bench, 300, 300, kTopClass);
      if (round % 8 == 7) {
        // Evict the buddy lines, so the next reads of them miss
        bench.evict_cache();
      }
    }
    bench.drain();
    bench.dram().clear_injected_errors();
    bench.check(bench.mem_err_events > 0, "no mem_err after " + std::to_string(injected) + " failed reads");
    random_traffic(bench, 4000, 300, kTopClass);
    bench.drain();

    // Init brings back a heap that trusts its lists
    free_all(bench);
    bench.init();
    bench.check_exhaustion = true;
    const uint64_t failed_before = bench.allocs_failed;
    random_traffic(bench, 4000, 300, kTopClass);
    bench.drain();
    checkpoint(bench);
    bench.check(bench.allocs_failed == failed_before, "allocation failed after init");
    std::printf("  %llu mem_err pulses, %llu allocations failed before init\n",
                static_cast<unsigned long long>(bench.mem_err_events), static_cast<unsigned long long>(failed_before));
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A block freed twice is reported by the allocator's own properties
int test_double_free() {
  Bench::Options options = busy_options(seed_or(1), 1ull << 20);
  Bench bench("heap_double_free", options, g_argc, g_argv);
  try {
    bench.alloc(4);
    bench.alloc(4);
    bench.drain();
    const uint32_t block = bench.model().live_at(0);
    bench.check(block < 3 * kChunkGranules, "first block outside the checked window");
    bench.free_block(block, 4);
    bench.drain();
    bench.check(bench.assertions_seen == 0, "assertion before the double free");
    bench.expect_assertion = true;
    bench.free_block(block, 4);
    bench.drain();
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

int test_perf() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.heap_size = 4ull << 20;
  options.dram.read_latency_min = options.dram.read_latency_max = 80;
  options.dram.write_latency_min = options.dram.write_latency_max = 80;
  Bench bench("heap_perf", options, g_argc, g_argv);
  try {
    // Warm class latency
    for (unsigned index = 0; index < 4; ++index) bench.alloc(2);
    bench.drain();
    bench.record = true;
    uint64_t worst = 0;
    for (unsigned index = 0; index < 20; ++index) {
      bench.latencies.clear();
      bench.alloc(2);
      bench.drain();
      if (!bench.latencies.empty()) worst = std::max(worst, bench.latencies[0]);
    }
    bench.check(worst <= 2, "warm allocation took " + std::to_string(worst) + " cycles");

    // One allocation and one free every cycle, as groups commit
    bench.latencies.clear();
    bench.accept_cycles.clear();
    bench.response_cycles.clear();
    constexpr unsigned kPairs = 4000;
    for (unsigned index = 0; index < kPairs; ++index) {
      bench.alloc(2);
      bench.free_random();
    }
    bench.drain();
    double pair_rate = 0.0;
    if (bench.response_cycles.size() == kPairs) {
      pair_rate = static_cast<double>(kPairs) / static_cast<double>(bench.response_cycles.back() - bench.accept_cycles.front() - 1);
    }

    // Allocations only, one class, held by refills from DRAM
    bench.accept_cycles.clear();
    bench.response_cycles.clear();
    constexpr unsigned kBurst = 2000;
    for (unsigned index = 0; index < kBurst; ++index) bench.alloc(2);
    bench.drain();
    double burst_rate = 0.0;
    if (bench.response_cycles.size() == kBurst) {
      burst_rate = static_cast<double>(kBurst) / static_cast<double>(bench.response_cycles.back() - bench.accept_cycles.front() - 1);
    }
    bench.record = false;

    // Low load: one allocation and one free every 100 cycles
    free_all(bench);
    for (unsigned index = 0; index < 64; ++index) bench.alloc(bench.pick_class(5));
    bench.drain();
    const uint64_t start = bench.now();
    const uint64_t enabled_before = bench.heap_enable_cycles;
    for (unsigned index = 0; index < 500; ++index) {
      bench.alloc(bench.pick_class(5));
      bench.free_random();
      bench.run(100);
    }
    const double enabled = static_cast<double>(bench.heap_enable_cycles - enabled_before) / static_cast<double>(bench.now() - start);
    idle_enable(bench);

    std::printf("  warm allocation latency: %llu cycles\n", static_cast<unsigned long long>(worst));
    std::printf("  allocation and free each cycle: %.3f allocations per cycle\n", pair_rate);
    std::printf("  allocations only, one class: %.3f allocations per cycle\n", burst_rate);
    std::printf("  one allocation and free per 100 cycles: clock enable high %.1f%% of cycles\n", 100.0 * enabled);
    bench.check(pair_rate > 0.9, "allocation rate with frees below 0.9 per cycle");
    bench.check(enabled < 0.10, "clock enable above 10% at low load");
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// The update engine's pattern on LBs that each keep one block: allocate the
// LB's new copy, then free its old one, one group at a time, with classes
// drawn at random and checkpoints between. With one chunk in use beyond one
// per LB the heap must never answer exhausted.
int test_per_lb() {
  constexpr unsigned kLbs = 12;
  Bench::Options options = busy_options(seed_or(1), (kLbs + 2) * 8192ull);
  Bench bench("heap_per_lb", options, g_argc, g_argv);
  try {
    bench.set_noise(0.2);
    std::vector<std::pair<uint32_t, unsigned>> copy(kLbs, {0, 0});
    bool answered = false;
    bool granted = false;
    uint32_t offset = 0;
    bench.on_alloc = [&](uint32_t block, unsigned, bool ok) {
      answered = true;
      granted = ok;
      offset = block;
    };
    for (unsigned group = 0; group < 6000; ++group) {
      const unsigned lb = static_cast<unsigned>(bench.random() % kLbs);
      // Mostly whole chunks, so that every LB holding one is reached, and
      // smaller blocks between them to split chunks
      unsigned cls = kTopClass;
      if (bench.chance(0.4)) {
        cls = bench.chance(0.5) ? kTopClass - 1 - static_cast<unsigned>(bench.random() % 2)
                                : static_cast<unsigned>(bench.random() % kTopClass);
      }
      answered = false;
      bench.alloc(cls);
      if (!bench.run_until([&answered] { return answered; }, 20000)) {
        bench.fail("allocation of group " + std::to_string(group) + " not answered");
        throw BenchAbort{};
      }
      if (!granted) {
        bench.fail("group " + std::to_string(group) + " of class " + std::to_string(cls) +
                   " found the heap exhausted with " + std::to_string(bench.model().live_count()) +
                   " live blocks");
        throw BenchAbort{};
      }
      if (copy[lb].first != 0) bench.free_block(copy[lb].first, copy[lb].second);
      copy[lb] = {offset, cls};
      bench.run_until([&bench] { return bench.free_idle() && bench.queued() == 0; }, 20000);
      if (group % 700 == 699) {
        bench.drain();
        checkpoint(bench);
      }
    }
    bench.drain();
    bench.check(bench.allocs_failed == 0 && bench.exhausted_events == 0, "the heap ran out");
    std::printf("  %llu allocations on %u LBs in %llu chunks\n", static_cast<unsigned long long>(bench.allocs_ok),
                kLbs, static_cast<unsigned long long>(bench.model().chunks()));
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// One block leaked by a failed buddy-line read in a spill leaves a heap of
// LB_COUNT + 1 chunks in use short: with every LB in a whole chunk of its own,
// the next 8 KiB group finds the heap exhausted. Without the leak it is served.
int test_per_lb_leak() {
  constexpr unsigned kLbs = 4;
  Bench::Options options = busy_options(seed_or(1), (kLbs + 2) * 8192ull);
  Bench bench("heap_per_lb_leak", options, g_argc, g_argv);
  try {
    std::vector<uint32_t> copy(kLbs, 0);
    uint32_t offset = 0;
    bool granted = false;
    bench.on_alloc = [&](uint32_t block, unsigned, bool ok) {
      granted = ok;
      offset = block;
    };
    auto group = [&](unsigned lb) {
      bench.alloc(kTopClass);
      bench.drain();
      if (!granted) return false;
      if (copy[lb] != 0) bench.free_block(copy[lb], kTopClass);
      copy[lb] = offset;
      bench.drain();
      return true;
    };

    // Every LB in a chunk of its own, then a group on one chunk more
    for (unsigned lb = 0; lb < kLbs; ++lb) bench.check(group(lb), "an LB's first chunk was refused");
    bench.check(group(0), "a group with LB_COUNT + 1 chunks in use was refused");
    for (unsigned lb = 0; lb < kLbs; ++lb) {
      bench.free_block(copy[lb], kTopClass);
      copy[lb] = 0;
    }
    bench.drain();
    checkpoint(bench);

    // A 16-byte block, freed and spilled with its chunk's buddy line failing
    bench.check_exhaustion = false;
    bench.alloc(0);
    bench.drain();
    const uint64_t chunk = offset / 512;
    bench.free_block(offset, 0);
    bench.drain();
    bench.evict_cache();
    bench.dram().inject_error(options.meta_base + chunk * 64, AxiDram::kSlvErr, AxiDram::kRead, 1);
    const uint64_t errors_before = bench.mem_err_events;
    bench.check(bench.spill(), "spill did not finish");
    bench.dram().clear_injected_errors();
    bench.check(bench.mem_err_events > errors_before, "the spill's buddy-line read did not fail");

    for (unsigned lb = 0; lb < kLbs; ++lb) bench.check(group(lb), "an LB's first chunk was refused");
    const uint64_t failed_before = bench.allocs_failed;
    bench.check(!group(0), "a group found a whole chunk beside a leaked block");
    bench.check(bench.allocs_failed == failed_before + 1 && bench.exhausted_events == 1,
                "the leak did not end in one exhausted answer");
    std::printf("  chunk %llu leaked a block, %llu exhausted answer\n", static_cast<unsigned long long>(chunk),
                static_cast<unsigned long long>(bench.exhausted_events));
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A refill whose buddy-line read keeps failing. The heap of two chunks is
// allocated as four 4 KiB halves and one of them, A, is freed onto its list,
// so a 4 KiB request can only be served by a refill of A. Three
// failed reads in a row are retried and A is handed out with the lists kept.
// A read that always fails gives the lists up after four refills, and the
// request is answered exhausted instead of waiting.
int test_refill_err() {
  constexpr unsigned kLimit = 4;  // RefillErrLimit
  constexpr unsigned kClass = kTopClass - 1;
  Bench::Options options = busy_options(seed_or(1), 3 * 8192ull);
  Bench bench("heap_refill_err", options, g_argc, g_argv);
  try {
    bool answered = false;
    bool granted = false;
    uint32_t offset = 0;
    bench.on_alloc = [&](uint32_t block, unsigned, bool ok) {
      answered = true;
      granted = ok;
      offset = block;
    };
    auto allocate = [&](unsigned cls) {
      answered = false;
      bench.alloc(cls);
      if (!bench.run_until([&answered] { return answered; }, 20000)) {
        bench.fail("an allocation of class " + std::to_string(cls) + " was not answered");
        throw BenchAbort{};
      }
      bench.drain();
      return granted ? offset : 0;
    };

    for (const int failures : {static_cast<int>(kLimit) - 1, -1}) {
      const bool lasting = failures < 0;
      bench.init();
      std::vector<uint32_t> halves;
      for (unsigned index = 0; index < 4; ++index) halves.push_back(allocate(kClass));
      bench.check(std::count(halves.begin(), halves.end(), 0u) == 0, "the four halves of the heap were not all granted");
      const uint32_t a = halves[bench.random() % halves.size()];
      const uint64_t chunk = a / kChunkGranules;
      bench.free_block(a, kClass);
      bench.drain();
      checkpoint(bench);

      // A reload leaves the sequencer without a buddy line and the cache
      // empty, so the refill must read chunk 1's line from DRAM
      bench.reset(3, true);
      bench.dram().inject_error(options.meta_base + chunk * 64, AxiDram::kSlvErr, AxiDram::kRead, failures);
      bench.check_exhaustion = !lasting;
      const uint64_t errors_before = bench.mem_err_events;
      const uint64_t exhausted_before = bench.exhausted_events;
      const uint32_t got = allocate(kClass);
      const uint64_t errors = bench.mem_err_events - errors_before;
      bench.dram().clear_injected_errors();
      if (!lasting) {
        bench.check(got == a, "the refill after " + std::to_string(failures) + " failed reads gave " + hex(got) +
                                  ", not the listed block " + hex(a));
        bench.check(errors == kLimit - 1, std::to_string(errors) + " mem_err pulses for " +
                                              std::to_string(failures) + " failed reads");
        checkpoint(bench);
      } else {
        bench.check(got == 0 && bench.exhausted_events == exhausted_before + 1,
                    "a refill that always fails was not answered exhausted");
        bench.check(errors == kLimit, std::to_string(errors) + " failed refills before the lists were given up, want " +
                                          std::to_string(kLimit));
        bench.check(bench.spill(), "spill did not finish");
        bench.flush_cache();
        const uint32_t magic = bench.dram().read_word(options.meta_base + 4 * kStateWordMagic);
        bench.check(magic == kStateMagicBump, "state line marker " + hex(magic) + " after the lists were given up");
      }
      std::printf("  %s: %llu failed refills, answer %s\n", lasting ? "lasting error" : "three errors",
                  static_cast<unsigned long long>(errors), got != 0 ? "granted" : "exhausted");
      free_all(bench);
      bench.check_exhaustion = true;
    }

    // Init brings the lists back
    bench.init();
    bench.check(allocate(kTopClass) != 0 && allocate(kTopClass) != 0, "the heap did not serve after init");
    checkpoint(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A list write whose fill keeps failing. A, one 4 KiB half of a chunk, is
// spilled onto its list and the heap reloaded, so the cache is empty. The
// spill of a second half B then writes A's previous link, a masked write
// into A's line, whose fill fails as often as the test says. Four failures
// are taken by the replays and the lists in DRAM come out exact, while a
// lasting error gives the lists up after the fourth replay.
int test_write_err() {
  constexpr unsigned kRetries = 4;  // WriteRetryLimit
  constexpr unsigned kClass = kTopClass - 1;
  Bench::Options options = busy_options(seed_or(1), 3 * 8192ull);
  Bench bench("heap_write_err", options, g_argc, g_argv);
  try {
    bool granted = false;
    uint32_t offset = 0;
    bench.on_alloc = [&](uint32_t block, unsigned, bool ok) {
      granted = ok;
      offset = block;
    };
    auto allocate = [&](unsigned cls) {
      granted = false;
      bench.alloc(cls);
      bench.drain();
      return granted ? offset : 0;
    };

    for (const int failures : {static_cast<int>(kRetries), -1}) {
      const bool lasting = failures < 0;
      bench.init();
      std::vector<uint32_t> halves;
      for (unsigned index = 0; index < 4; ++index) halves.push_back(allocate(kClass));
      bench.check(std::count(halves.begin(), halves.end(), 0u) == 0, "the four halves of the heap were not all granted");

      // A and B from different chunks, so neither merges with its buddy
      const uint32_t a = halves[0];
      uint32_t b = 0;
      for (uint32_t half : halves) {
        if (half / kChunkGranules != a / kChunkGranules) b = half;
      }
      bench.free_block(a, kClass);
      bench.drain();
      checkpoint(bench);
      bench.reset(3, true);

      bench.dram().inject_error(options.heap_base + 16ull * a, AxiDram::kSlvErr, AxiDram::kRead, failures);
      const uint64_t errors_before = bench.mem_err_events;
      bench.free_block(b, kClass);
      bench.drain();
      bench.check(bench.spill(), "spill did not finish");
      bench.dram().clear_injected_errors();
      const uint64_t errors = bench.mem_err_events - errors_before;
      bench.flush_cache();
      const uint32_t magic = bench.dram().read_word(options.meta_base + 4 * kStateWordMagic);
      if (!lasting) {
        bench.check(errors == kRetries, std::to_string(errors) + " mem_err pulses for " + std::to_string(failures) +
                                            " failed fills");
        bench.check(magic == kStateMagic, "state line marker " + hex(magic) + " after " + std::to_string(failures) +
                                              " failed fills");
        bench.check_dram();
        const uint32_t first = allocate(kClass);
        const uint32_t second = allocate(kClass);
        bench.check((first == a && second == b) || (first == b && second == a),
                    "the list gave " + hex(first) + " and " + hex(second) + ", not A and B");
      } else {
        bench.check(errors == kRetries + 1, std::to_string(errors) + " failed writes before the lists were given up, want " +
                                                std::to_string(kRetries + 1));
        bench.check(magic == kStateMagicBump, "state line marker " + hex(magic) + " after a lasting write error");
      }
      std::printf("  %s: %llu failed writes, state line %s\n", lasting ? "lasting error" : "four errors",
                  static_cast<unsigned long long>(errors), hex(magic).c_str());
      free_all(bench);
    }

    // Init brings the lists back
    bench.init();
    bench.check(allocate(kTopClass) != 0 && allocate(kTopClass) != 0, "the heap did not serve after init");
    checkpoint(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

struct TestEntry {
  const char* name;
  int (*run)();
};

const TestEntry kTests[] = {
    {"random", test_random}, {"split", test_split},     {"exhaust", test_exhaust},
    {"init", test_init},     {"reset", test_reset},     {"spill", test_spill},
    {"mem_err", test_mem_err}, {"double_free", test_double_free}, {"perf", test_perf},
    {"per_lb", test_per_lb}, {"per_lb_leak", test_per_lb_leak}, {"refill_err", test_refill_err},
    {"reload_bump", test_reload_bump}, {"write_err", test_write_err}, {"reload", test_reload},
};

}  // namespace

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
  std::string name = argc > 1 ? argv[1] : "";
  if (argc > 2 && argv[2][0] != '+') g_seed = std::strtoull(argv[2], nullptr, 0);
  for (const TestEntry& test : kTests) {
    if (name == test.name) return test.run();
  }
  std::printf("usage: %s <test> [seed]; tests:", argv[0]);
  for (const TestEntry& test : kTests) std::printf(" %s", test.name);
  std::printf("\nFAIL heap_%s (no such test)\n", name.c_str());
  return 2;
}
