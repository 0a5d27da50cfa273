// Top-level throughput on run-length-heavy maps, and clock-enable duty at low load
#include <algorithm>
#include <cstdio>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vthb_top.h"
#include "bench.h"
#include "thb_regs.h"

namespace thb::top {

namespace {

// Entries of cm0 in the block-form set, and of each page-mapped map
constexpr unsigned kMinCm0Entries = 120;
constexpr unsigned kMinPageEntries = 80;
constexpr unsigned kSetSize = 32;

// Always-ready DRAM with a fixed latency, as in the other throughput tests
Env::Options perf_options(uint64_t seed) {
  Env::Options options = options_for(seed);
  options.dram.ar_ready = 1.0;
  options.dram.r_valid = 1.0;
  options.dram.read_latency_min = 20;
  options.dram.read_latency_max = 20;
  return options;
}

unsigned entries_of(const ref::LbState& state, const ref::Parsed& parsed, unsigned map) {
  if (!parsed.stored[map] || parsed.width[map] == 0) return 0;
  const ref::Map* maps[ref::kNumMaps] = {&state.am, &state.cm0, &state.sm, &state.cm1};
  return static_cast<unsigned>(ref::rle_entries(*maps[map], parsed.width[map]).size());
}

// Lookups that bring every line a lookup can read into the cache. The last
// block-mapped and the last page-mapped position read the whole prefix of
// each map they use, one position per line of a run-length am reads the rest
// of am, and one run start per ppa line reads the ppa.
void warm(Env& env, const ref::Population& population, const ref::HeapBuilder& heap) {
  for (const auto& [number, record] : population.records()) {
    const ref::LbState& state = record.state;
    const ref::Parsed parsed = ref::parse_descriptor(ref::vector_reader(record.words));
    const uint64_t start = 16 * uint64_t{heap.entry(number)};
    const int last_block = state.am.last(ref::kLusPerLb - 1);
    const int last_page = (~state.am).last(ref::kLusPerLb - 1);
    if (last_block >= 0) push_lookup(env, number, static_cast<unsigned>(last_block));
    if (last_page >= 0) push_lookup(env, number, static_cast<unsigned>(last_page));

    std::set<uint64_t> lines;
    if (parsed.stored[ref::kMapAm]) {
      const unsigned width = parsed.width[ref::kMapAm];
      const uint64_t base = start * 8 + uint64_t{parsed.first_word[ref::kMapAm]} * 32;
      const ref::RleEntries entries =
          width ? ref::rle_entries(state.am, width) : ref::RleEntries(ref::kLusPerLb, {false, 1});
      unsigned p = 0;
      for (size_t i = 0; i < entries.size(); ++i) {
        const uint64_t bit = base + (width ? i * (width + 2) : i);
        if (lines.insert(bit / 512).second) push_lookup(env, number, p);
        p += entries[i].second;
      }
    }
    for (unsigned run = 0; run < parsed.header.num_ppa; ++run) {
      const uint64_t bit =
          start * 8 + uint64_t{parsed.ppa_word} * 32 + uint64_t{run} * ref::kPpaEntryBits;
      for (uint64_t line : {bit / 512, (bit + ref::kPpaEntryBits - 1) / 512}) {
        if (lines.insert(line).second) {
          push_lookup(env, number, static_cast<unsigned>(state.sm.select(run)));
        }
      }
    }
  }
  env.drain();
}

// Steady cached rate of random lookups over a set of LBs, with no miss allowed
double measure_hits(Env& env, const std::string& label, const std::vector<uint32_t>& lbns,
                    uint64_t count) {
  open_window(env);
  random_lookups(env, lbns, count);
  env.drain();
  const CommandEngine::Stats& stats = env.cmd().stats();
  const double per_lookup = steady_rate(stats, 150);
  const uint32_t hits = env.read_reg(THB_REG_CACHE_HIT);
  const uint32_t misses = env.read_reg(THB_REG_CACHE_MISS);
  char text[240];
  std::snprintf(text, sizeof(text),
                "%s: %.2f cycles per lookup in steady state (target 8), %.2f line reads per "
                "lookup, %u cache misses, mean latency %.1f",
                label.c_str(), per_lookup,
                static_cast<double>(hits + misses) / std::max<uint64_t>(1, stats.responses), misses,
                static_cast<double>(stats.latency_sum) / std::max<uint64_t>(1, stats.responses));
  env.note(text);
  env.check(stats.responses == count, label + ": every lookup answered");
  env.check(misses == 0, label + ": descriptors were not all resident");
  env.check(per_lookup <= 8.0, label + ": cached lookups slower than one per 8 cycles");
  return per_lookup;
}

}  // namespace

// DR10: block-form descriptors whose cm0 takes many run-length decode
// cycles, all resident. Stretches of 8 to 10 incompressible LUs between PUs
// of 5 to 8 LUs give cm0 runs of 9 to 11 ones and 4 to 7 zeros, which code
// best at width 3.
int test_perf_rle(const Args& args) {
  return run_test("perf_rle", perf_options(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 40);
    std::vector<uint32_t> lbns;
    unsigned total_entries = 0;
    for (uint32_t lbn = 0; lbn < kSetSize; ++lbn) {
      std::vector<unsigned> sizes;
      while (sizes.size() < ref::kLusPerLb) {
        const unsigned alone = rng.range(8, 10);
        const unsigned packed = rng.range(5, 8);
        sizes.insert(sizes.end(), alone, ref::kPuBytes);
        sizes.insert(sizes.end(), packed, ref::kPuBytes / packed);
      }
      sizes.resize(ref::kLusPerLb);
      const uint64_t pb = 0x5000 + 4 * lbn;
      const ref::Built built = ref::build_compressed_block(
          lbn, ref::make_pua(pb, rng.below(ref::kLusPerLb)), pb + 2, sizes, lbn);
      const ref::LbRecord& record =
          population.add(lbn, built.flat, built.state, built.options, "cm0 at width 3");
      const ref::Parsed parsed = ref::parse_descriptor(ref::vector_reader(record.words));
      const unsigned entries = entries_of(built.state, parsed, ref::kMapCm0);
      env.check(!parsed.header.am && parsed.width[ref::kMapCm0] == 3 && entries >= kMinCm0Entries,
                "LB " + std::to_string(lbn) + ": cm0 is not a block-form map of " +
                    std::to_string(kMinCm0Entries) + " or more entries at width 3");
      total_entries += entries;
      lbns.push_back(lbn);
    }
    env.note(std::to_string(lbns.size()) + " block-form LBs, cm0 at width 3 with " +
             std::to_string(total_entries / lbns.size()) + " entries on average");
    if (env.failed()) throw TestAbort{};

    const ref::HeapBuilder heap = place_population(env, population, Place::kClass);
    bring_up(env);
    full_speed(env);
    warm(env, population, heap);
    measure_hits(env, "block form, cm0 at width 3", lbns, 1500);
  });
}

// Page-mapped stripes over a block part, with am, sm and cm1 all run-length
// coded with many entries, all resident. Compressible LUs give cm1 runs too,
// and a draw whose maps come out plain or short is drawn again.
int test_perf_rle_page(const Args& args) {
  return run_test("perf_rle_page", perf_options(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 42);
    ref::Flash flash(0x6000, rng.next());
    ref::SizeModel sizes(rng.next(), 0.5);
    std::vector<uint32_t> lbns;
    unsigned total_entries[ref::kNumMaps] = {};
    for (uint32_t lbn = 0; lbn < kSetSize; ++lbn) {
      bool found = false;
      for (unsigned attempt = 0; attempt < 20 && !found; ++attempt) {
        const unsigned width = 2 + lbn % 2;
        const ref::Built built = ref::build_overwritten(
            lbn, flash, sizes, ref::striped_positions(rng, width), lbn + 100 * attempt, false);
        const std::vector<uint32_t> words = ref::encode(built.state, built.options);
        const ref::Parsed parsed = ref::parse_descriptor(ref::vector_reader(words));
        unsigned entries[ref::kNumMaps] = {};
        found = true;
        for (unsigned map : {ref::kMapAm, ref::kMapSm, ref::kMapCm1}) {
          entries[map] = entries_of(built.state, parsed, map);
          found = found && entries[map] >= kMinPageEntries;
        }
        if (!found) continue;
        population.add(lbn, built.flat, built.state, built.options, "run-length am, sm, cm1");
        for (unsigned map = 0; map < ref::kNumMaps; ++map) total_entries[map] += entries[map];
        lbns.push_back(lbn);
      }
      env.check(found, "LB " + std::to_string(lbn) + ": no stripe draw gave run-length maps");
    }
    if (env.failed()) throw TestAbort{};
    char text[160];
    std::snprintf(text, sizeof(text),
                  "%zu page-mapped LBs, run-length am, sm and cm1 with %zu, %zu and %zu entries "
                  "on average",
                  lbns.size(), total_entries[ref::kMapAm] / lbns.size(),
                  total_entries[ref::kMapSm] / lbns.size(),
                  total_entries[ref::kMapCm1] / lbns.size());
    env.note(text);

    const ref::HeapBuilder heap = place_population(env, population, Place::kClass);
    bring_up(env);
    full_speed(env);
    warm(env, population, heap);
    measure_hits(env, "page-mapped, run-length am, sm and cm1", lbns, 1500);
  });
}

// Clock-enable duty at 5% of the saturated lookup rate. The specified load
// mixes lookups and writes in equal numbers, but this build has no write
// path, so lookups alone stand in for it.
int test_power_low(const Args& args) {
  return run_test("power_low", perf_options(args.seed), args, [&](Env& env) {
    ref::Population population;
    uint32_t lbn = 0;
    for (const ref::Built& built : ref::build_mixed_trace(0, 64, 0.25, args.seed + 41)) {
      population.add(lbn++, built.flat, built.state, built.options, "mixed trace");
    }
    const ref::HeapBuilder heap = place_population(env, population, Place::kClass);
    const std::vector<uint32_t> lbns = lbns_of(population);
    bring_up(env);
    full_speed(env);
    warm(env, population, heap);

    // Saturated rate, every channel always ready
    const uint64_t saturated_count = 1200;
    open_window(env);
    random_lookups(env, lbns, saturated_count);
    env.drain();
    const double saturated = steady_rate(env.cmd().stats(), 150);
    env.check(env.cmd().stats().responses == saturated_count, "every lookup answered at full rate");

    // Offered at 5% of it, at cycles drawn uniformly over the window
    const uint64_t window = 22000;
    const uint64_t count = static_cast<uint64_t>(0.05 * window / saturated + 0.5);
    open_window(env);
    auto arrivals = std::make_shared<std::vector<uint64_t>>();
    for (uint64_t i = 0; i < count; ++i) arrivals->push_back(env.now() + env.random() % window);
    std::sort(arrivals->begin(), arrivals->end());
    auto next = std::make_shared<size_t>(0);
    env.cmd().set_source(
        [&env, lbns, arrivals, next](Request& request) {
          if (*next >= arrivals->size() || (*arrivals)[*next] > env.now()) return false;
          ++*next;
          request.op = kLookup;
          const uint32_t lbn = lbns[env.random() % lbns.size()];
          request.lpn = lpn_of(lbn, static_cast<unsigned>(env.random() % ref::kLusPerLb));
          return true;
        },
        count);
    env.tick(window);
    env.drain();

    // CYCLES first, so that each duty is, if anything, overstated
    const uint32_t cycles = env.read_reg(THB_REG_CYCLES);
    std::vector<uint32_t> active;
    for (unsigned unit = 0; unit < THB_NUM_ACTIVE; ++unit) {
      active.push_back(env.read_reg(THB_REG_ACTIVE(unit)));
    }
    const CommandEngine::Stats& stats = env.cmd().stats();
    const double load = static_cast<double>(stats.accepted) * saturated / cycles;
    char text[240];
    std::snprintf(text, sizeof(text),
                  "saturated rate %.2f cycles per lookup, %llu lookups at random cycles over "
                  "%u cycles, %.2f%% of the saturated rate",
                  saturated, static_cast<unsigned long long>(stats.accepted), cycles, 100.0 * load);
    env.note(text);
    env.note(
        "lookups only: the specified 5% load mixes lookups and writes in equal numbers, and "
        "this build has no write path");
    env.check(cycles >= window, "window shorter than " + std::to_string(window) + " cycles");
    env.check(stats.responses == count, "every lookup answered at 5% load");
    env.check(load > 0.045 && load < 0.055, "offered load strayed from 5%");

    const char* names[THB_NUM_ACTIVE] = {"front end", "lookup", "cache", "AXI master",
                                         "update", "heap", "packer", "block table",
                                         "GC", "scrub", "checkpoint", "flash"};
    for (unsigned unit = 0; unit < THB_NUM_ACTIVE; ++unit) {
      const double duty = static_cast<double>(active[unit]) / cycles;
      std::snprintf(text, sizeof(text), "clock enable of %s high on %.2f%% of cycles (%u of %u)%s",
                    names[unit], 100.0 * duty, active[unit], cycles,
                    unit > THB_ACTIVE_AXI ? ", not in this build" : "");
      env.note(text);
      env.check(duty <= 0.10, std::string(names[unit]) +
                                  ": clock enable high on more than 10% of cycles at 5% load");
    }
  });
}

}  // namespace thb::top
