// Shared steps of the top-level tests
#ifndef THB_TOP_BENCH_H
#define THB_TOP_BENCH_H

#include <cstdint>
#include <exception>
#include <string>
#include <vector>

#include "env.h"
#include "heap_image.h"
#include "population.h"

namespace thb::top {

struct Args {
  int argc;
  char** argv;
  uint64_t seed;
};

using Place = ref::HeapBuilder::Place;

inline uint64_t lpn_of(uint32_t lbn, unsigned p) { return (uint64_t{lbn} << ref::kPosBits) | p; }

// Settings
Env::Options options_for(uint64_t seed);
void moderate_traffic(Env& env);
void full_speed(Env& env);

// Populations in DRAM
ref::HeapBuilder place_population(Env& env, const ref::Population& population,
                                  Place place = Place::kPacked);
std::vector<uint32_t> lbns_of(const ref::Population& population, bool valid_only = true);
ref::Population small_population(Env& env, uint64_t seed, uint32_t first_lbn, unsigned count);
ref::Population mixed_population(Env& env, uint64_t seed, std::vector<uint32_t>& valid);

// Traffic
void bring_up(Env& env);
void push_lookup(Env& env, uint32_t lbn, unsigned p);
void push_all(Env& env, uint32_t lbn, unsigned step = 1);
void random_lookups(Env& env, const std::vector<uint32_t>& lbns, uint64_t count);
void mixed_source(Env& env, const ref::Population& population, uint64_t count);

// Throughput windows
void open_window(Env& env);
double steady_rate(const CommandEngine::Stats& stats, unsigned edge);

// End of a test
void check_counters(Env& env);
int wrap_up(Env& env);

// Runs a body, turning an abort into a failed test
template <typename Body>
int run_test(const std::string& name, const Env::Options& options, const Args& args, Body body) {
  Env env(name, options, args.argc, args.argv);
  try {
    body(env);
    return wrap_up(env);
  } catch (const TestAbort&) {
    return env.finish();
  } catch (const std::exception& error) {
    env.fail(std::string("exception: ") + error.what());
    return env.finish();
  }
}

// Tests
int test_spec_examples(const Args& args);
int test_block_form(const Args& args);
int test_straddle(const Args& args);
int test_compressed(const Args& args);
int test_page_runs(const Args& args);
int test_nonzero_slot(const Args& args);
int test_null_missing(const Args& args);
int test_span_lines(const Args& args);
int test_ppa_straddle(const Args& args);
int test_worst_case(const Args& args);
int test_rle_maps(const Args& args);
int test_rle_widths(const Args& args);
int test_dr2_neighbours(const Args& args);
int test_corrupt(const Args& args);
int test_mem_errors(const Args& args);
int test_ecc_errors(const Args& args);
int test_tag_reuse(const Args& args);
int test_tag_in_use(const Args& args);
int test_lpn_range(const Args& args);
int test_release_errors(const Args& args);
int test_backpressure(const Args& args);
int test_reset(const Args& args);
int test_enable(const Args& args);
int test_test_enable(const Args& args);
int test_random_mix(const Args& args);
int test_perf_hit(const Args& args);
int test_perf_miss(const Args& args);
int test_perf_rle(const Args& args);
int test_perf_rle_page(const Args& args);
int test_power_low(const Args& args);
int test_write_basic(const Args& args);
int test_seq_fill(const Args& args);
int test_write_raw(const Args& args);
int test_write_straddle(const Args& args);
int test_write_runs256(const Args& args);
int test_write_plain_cm0(const Args& args);
int test_write_outgrow(const Args& args);
int test_write_heap_full(const Args& args);
int test_write_mem_errors(const Args& args);
int test_write_flash_fail(const Args& args);
int test_write_reserve(const Args& args);
int test_write_reset(const Args& args);
int test_power_mix(const Args& args);
int test_power_steady(const Args& args);
int test_gc_race(const Args& args);
int test_gc_dr1(const Args& args);
int test_gc_dr4(const Args& args);
int test_gc_dr8(const Args& args);
int test_gc_dr9(const Args& args);
int test_gc_r2(const Args& args);
int test_gc_soak(const Args& args);

}  // namespace thb::top

#endif  // THB_TOP_BENCH_H
