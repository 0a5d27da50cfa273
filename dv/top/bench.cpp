// Shared steps of the top-level tests
#include "bench.h"

#include <cstdio>

#include "Vthb_top.h"
#include "thb_regs.h"

namespace thb::top {

// ---------------------------------------------------------------------------
// Common steps
// ---------------------------------------------------------------------------

Env::Options options_for(uint64_t seed) {
  Env::Options options;
  options.seed = seed;
  options.dram.seed = seed * 31 + 7;
  options.dram.read_latency_min = 8;
  options.dram.read_latency_max = 60;
  options.dram.ar_ready = 0.8;
  options.dram.aw_ready = 0.8;
  options.dram.w_ready = 0.8;
  options.dram.r_valid = 0.8;
  options.dram.b_valid = 0.8;
  options.dram.reorder = true;
  options.dram.interleave = false;
  return options;
}

void moderate_traffic(Env& env) {
  CommandEngine::Config& config = env.cmd().config();
  config.issue = 0.7;
  config.rsp_ready = 0.7;
  config.rel_valid = 0.8;
  config.release_min = 0;
  config.release_max = 40;
  config.release_same_cycle = 0.15;
}

void full_speed(Env& env) {
  CommandEngine::Config& config = env.cmd().config();
  config.issue = 1.0;
  config.rsp_ready = 1.0;
  config.rel_valid = 1.0;
  config.release_min = 0;
  config.release_max = 0;
  config.release_same_cycle = 1.0;
}

void bring_up(Env& env) {
  env.load_image();
  env.reset(8 + static_cast<unsigned>(env.random() % 8));
  env.configure(true);
}

void push_lookup(Env& env, uint32_t lbn, unsigned p) {
  Request request;
  request.lpn = lpn_of(lbn, p);
  env.cmd().push(request);
}

void push_all(Env& env, uint32_t lbn, unsigned step) {
  for (unsigned p = env.random() % step; p < ref::kLusPerLb; p += step) push_lookup(env, lbn, p);
}

// Random lookups over a set of LBs, count of them in all
void random_lookups(Env& env, const std::vector<uint32_t>& lbns, uint64_t count) {
  env.cmd().set_source(
      [&env, lbns](Request& request) {
        request.op = kLookup;
        const uint32_t lbn = lbns[env.random() % lbns.size()];
        request.lpn = lpn_of(lbn, static_cast<unsigned>(env.random() % ref::kLusPerLb));
        return true;
      },
      count);
}

ref::HeapBuilder place_population(Env& env, const ref::Population& population, Place place) {
  ref::HeapBuilder heap(env.regions(), env.image());
  heap.clear_directory();
  heap.place_population(population, place);
  const std::string mismatch = ref::check_image(env.image(), env.regions(), population);
  env.check(mismatch.empty(), "reference image: " + mismatch);
  return heap;
}

std::vector<uint32_t> lbns_of(const ref::Population& population, bool valid_only) {
  std::vector<uint32_t> lbns;
  for (const auto& [lbn, record] : population.records()) {
    if (!valid_only || record.flat) lbns.push_back(lbn);
  }
  return lbns;
}

// RspErrFull, answered by the front end like a range error
constexpr unsigned kStatusFull = 8;

// Counters against what the command engine saw since the last reset
void check_counters(Env& env) {
  const CommandEngine::Stats& stats = env.cmd().stats();
  const uint64_t fe_errors =
      stats.status[kRspErrTag] + stats.status[kRspErrRange] + stats.status[kRspErrWrite] +
      stats.status[kStatusFull];
  const uint64_t lookup_errors = stats.status[kRspErrDesc] + stats.status[kRspErrMem] +
                                 stats.status[kRspErrHeap] - stats.write_errors;
  const uint32_t err_rsp = env.read_reg(THB_REG_ERR_RSP);
  const uint32_t desc_err = env.read_reg(THB_REG_DESC_ERR);
  const uint32_t lookups = env.read_reg(THB_REG_LOOKUPS);
  env.check(err_rsp == fe_errors + lookup_errors, "ERR_RSP " + std::to_string(err_rsp) + ", want " +
                                                      std::to_string(fe_errors + lookup_errors));
  if (env.write_mode()) return;
  env.check(desc_err == stats.status[kRspErrDesc], "DESC_ERR " + std::to_string(desc_err) +
                                                       ", want " +
                                                       std::to_string(stats.status[kRspErrDesc]));
  env.check(lookups == stats.lookup_responses, "LOOKUPS " + std::to_string(lookups) + ", want " +
                                                   std::to_string(stats.lookup_responses));
}

// Drain, then the checks every test ends with
int wrap_up(Env& env) {
  env.drain(2000000);
  if (!env.write_mode()) {
    const std::string changed = env.check_dram_unchanged();
    env.check(changed.empty(), "lookups changed DRAM: " + changed);
  }
  check_counters(env);
  const CommandEngine::Stats& stats = env.cmd().stats();
  char text[240];
  std::snprintf(text, sizeof(text),
                "%llu responses, %llu ok, %llu unmapped, %llu desc errors, %llu mem errors, "
                "mean latency %.1f cycles, %llu cycles in all",
                static_cast<unsigned long long>(stats.responses),
                static_cast<unsigned long long>(stats.status[kRspOk]),
                static_cast<unsigned long long>(stats.status[kRspUnmapped]),
                static_cast<unsigned long long>(stats.status[kRspErrDesc]),
                static_cast<unsigned long long>(stats.status[kRspErrMem]),
                stats.responses ? static_cast<double>(stats.latency_sum) / stats.responses : 0.0,
                static_cast<unsigned long long>(env.now()));
  env.note(text);
  return env.finish();
}

ref::Population small_population(Env& env, uint64_t seed, uint32_t first_lbn, unsigned count) {
  ref::Population population;
  ref::Rng rng(seed);
  ref::Flash flash(0x6000, rng.next());
  ref::SizeModel sizes(rng.next());
  for (uint32_t i = 0; i < count; ++i) {
    std::vector<unsigned> positions;
    const unsigned overwrites = rng.range(0, 200);
    for (unsigned j = 0; j < overwrites; ++j) positions.push_back(rng.below(ref::kLusPerLb));
    const ref::Built built =
        ref::build_overwritten(first_lbn + i, flash, sizes, positions, i, i % 5 == 4);
    population.add(first_lbn + i, built.flat, built.state, built.options, "mixed");
  }
  place_population(env, population);
  return population;
}

ref::Population mixed_population(Env& env, uint64_t seed, std::vector<uint32_t>& valid) {
  ref::Population population;
  ref::Rng rng(seed);
  uint32_t lbn = 0;
  for (const ref::Built& built : ref::build_mixed_trace(0, 32, 0.25, seed)) {
    population.add(lbn++, built.flat, built.state, built.options, "mixed trace");
  }
  ref::Flash flash(0x7000, rng.next());
  ref::SizeModel sizes(rng.next());
  for (unsigned width = 1; width <= 7; ++width) {
    const ref::Built built =
        ref::build_overwritten(lbn, flash, sizes, ref::striped_positions(rng, width), width, false);
    population.add(lbn++, built.flat, built.state, built.options, "striped");
  }
  for (unsigned i = 0; i < 4; ++i) {
    const ref::Built built = ref::build_cut_pu(lbn, flash, rng, i);
    population.add(lbn++, built.flat, built.state, built.options, "cut PU");
  }
  const ref::Built worst = ref::build_worst_case(lbn, rng, 1);
  population.add(lbn++, worst.flat, worst.state, worst.options, "worst case");
  for (unsigned i = 0; i < 8; ++i) {
    const uint64_t pb = 0x7800 + 4 * i;
    const ref::Built built =
        ref::build_block_form(lbn, ref::make_pua(pb, rng.below(1024)), pb + 1, i);
    population.add(lbn++, built.flat, built.state, built.options, "block form");
  }
  valid = lbns_of(population);
  const std::vector<ref::Corruption> corruptions = ref::all_corruptions();
  for (unsigned i = 0; i < 6; ++i) {
    const ref::Corruption corruption =
        corruptions[rng.below(static_cast<unsigned>(corruptions.size()))];
    population.add_words(lbn, ref::build_corrupt(lbn, corruption, rng),
                         ref::corruption_name(corruption));
    ++lbn;
  }
  for (unsigned i = 0; i < 4; ++i) population.add_missing(lbn++, "missing");

  ref::HeapBuilder heap(env.regions(), env.image());
  heap.clear_directory();
  for (const auto& [number, record] : population.records()) {
    if (record.words.empty()) continue;
    if (rng.chance(0.2)) heap.align_in_line(16 * rng.below(4));
    heap.place(number, record.words, rng.chance(0.2) ? Place::kClass : Place::kPacked);
  }
  const std::string mismatch = ref::check_image(env.image(), env.regions(), population);
  env.check(mismatch.empty(), "reference image: " + mismatch);
  return population;
}

// Lookups over every LB of a population, with some range errors, writes
// beyond LB_COUNT and second requests on tags in use
void mixed_source(Env& env, const ref::Population& population, uint64_t count) {
  std::vector<uint32_t> all = lbns_of(population, false);
  env.cmd().set_source(
      [&env, all](Request& request) {
        const uint64_t roll = env.random() % 100;
        request.op = roll < 5 ? kWrite : kLookup;
        uint64_t lbn = all[env.random() % all.size()];
        if (roll >= 95 || request.op == kWrite) lbn = env.regions().lb_count + env.random() % 5000;
        request.lpn = (lbn << ref::kPosBits) | (env.random() % ref::kLusPerLb);
        if (roll == 50) {
          // A tag in use at random
          for (unsigned i = 0; i < 8; ++i) {
            const unsigned tag = static_cast<unsigned>(env.random() % kTags);
            if (!env.cmd().tag_free(tag)) {
              request.tag = static_cast<int>(tag);
              break;
            }
          }
        }
        return true;
      },
      count);
}

}  // namespace thb::top
