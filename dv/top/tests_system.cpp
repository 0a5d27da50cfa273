// Top-level tests of backpressure, reset, enable, random mixes and throughput
#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "Vthb_top.h"
#include "verilated_vpi.h"
#include "bench.h"
#include "thb_regs.h"

namespace thb::top {

// ---------------------------------------------------------------------------
// Backpressure, reset, enable, random mixes
// ---------------------------------------------------------------------------

int test_backpressure(const Args& args) {
  Env::Options options = options_for(args.seed);
  options.dram.read_latency_min = 1;
  options.dram.read_latency_max = 250;
  options.dram.ar_ready = 0.25;
  options.dram.r_valid = 0.3;
  options.dram.aw_ready = 0.3;
  options.dram.w_ready = 0.3;
  options.dram.b_valid = 0.3;
  options.flash_ready = 0.1;
  return run_test("backpressure", options, args, [&](Env& env) {
    std::vector<uint32_t> valid;
    const ref::Population population = mixed_population(env, args.seed + 19, valid);
    bring_up(env);
    CommandEngine::Config& config = env.cmd().config();
    config.issue = 0.5;
    config.rsp_ready = 0.15;
    config.rel_valid = 0.3;
    config.release_min = 0;
    config.release_max = 200;
    mixed_source(env, population, 1200);
  });
}

int test_reset(const Args& args) {
  return run_test("reset", options_for(args.seed), args, [&](Env& env) {
    std::vector<uint32_t> valid;
    const ref::Population population = mixed_population(env, args.seed + 20, valid);
    bring_up(env);
    moderate_traffic(env);

    for (unsigned round = 0; round < 3; ++round) {
      mixed_source(env, population, 0);
      env.tick(300 + env.random() % 2000);
      env.check(env.cmd().outstanding() > 0, "traffic in flight at reset");

      // Reset in mid-traffic; nothing is accepted while it is low
      env.cmd().set_source(nullptr);
      const unsigned length = 1 + static_cast<unsigned>(env.random() % 20);
      env.note("reset at cycle " + std::to_string(env.now()) + " for " + std::to_string(length) +
               " cycles with " + std::to_string(env.cmd().outstanding()) + " lookups in flight");
      env.reset(length);

      // A lookup and an APB read offered in the first cycle after reset
      Request request;
      request.lpn =
          lpn_of(valid[env.random() % valid.size()], static_cast<unsigned>(env.random() % 1024));
      env.cmd().push(request);
      const uint64_t start = env.now();
      const ApbResult id = env.apb(false, THB_REG_ID);
      env.check(env.now() - start <= 2 + kResetSyncCycles, "first APB access after reset took " +
                                            std::to_string(env.now() - start) + " cycles");
      env.check(!id.slverr && id.data == THB_ID_VALUE, "ID register after reset");
      env.tick(50);
      env.check(env.cmd().stats().accepted == 0, "request accepted before CTRL.ENABLE");
      env.check(!env.top().rel_ready_o && !env.top().csz_ready_o,
                "release or size ready while offline");
      env.configure(true);
      env.drain();
      env.check(env.cmd().stats().accepted == 1, "request accepted after CTRL.ENABLE");
    }
    mixed_source(env, population, 500);
  });
}

int test_enable(const Args& args) {
  return run_test("enable", options_for(args.seed), args, [&](Env& env) {
    std::vector<uint32_t> valid;
    const ref::Population population = mixed_population(env, args.seed + 21, valid);
    bring_up(env);
    moderate_traffic(env);
    for (unsigned round = 0; round < 3; ++round) {
      mixed_source(env, population, 0);
      env.tick(500 + env.random() % 1000);

      // Disabled: accepted work completes, nothing new is taken
      env.write_reg(THB_REG_CTRL, 0);
      env.tick(2);
      const uint64_t accepted = env.cmd().stats().accepted;
      env.cmd().set_source(nullptr);
      Request request;
      request.lpn = lpn_of(valid[0], 1);
      env.cmd().push(request);
      env.run_until([&] { return env.cmd().outstanding() == 0; }, 50000);
      env.tick(100);
      env.check(env.cmd().stats().accepted == accepted, "request accepted with CTRL.ENABLE clear");
      env.check(env.cmd().outstanding() == 0, "accepted lookups did not complete while disabled");
      env.write_reg(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
      env.drain();
    }
  });
}

// Every clock gate instance of the block, below TOP.thb_top
const char* const kClockGates[] = {
    "u_fe.u_clock_gate",           "u_lookup.u_clock_gate",       "u_update.u_clock_gate",
    "u_heap.u_clock_gate",         "u_scrub.u_clock_gate",        "u_gc.u_clock_gate",
    "u_blocks.u_clock_gate",       "u_format.u_clock_gate",       "u_ckpt.u_clock_gate",
    "u_recover.u_clock_gate",      "u_flash.u_clock_gate",        "u_dcache.u_clock_gate",
    "u_axi_master.u_clock_gate",   "u_packer.u_clock_gate",       "u_packer.u_cmd_gate",
    "u_packer.u_cmd_skid_gate",    "u_packer.u_snap.u_ram_gate",  "u_packer.u_snap.u_start_gate",
    "u_packer.u_host.u_issue.u_cmd_gate", "u_packer.u_gc.u_issue.u_cmd_gate",
    "u_packer.u_scrub.u_issue.u_cmd_gate"};

std::vector<vpiHandle> gate_clocks(Env& env) {
  std::vector<vpiHandle> clocks;
  for (const char* gate : kClockGates) {
    const std::string path = std::string("TOP.thb_top.") + gate + ".clk_o";
    vpiHandle clock = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
    if (clock == nullptr) {
      env.fail("no clock gate at " + path);
    } else {
      clocks.push_back(clock);
    }
  }
  return clocks;
}

unsigned gates_passing(const std::vector<vpiHandle>& clocks) {
  unsigned passing = 0;
  for (vpiHandle clock : clocks) {
    s_vpi_value value;
    value.format = vpiIntVal;
    vpi_get_value(clock, &value);
    if (value.value.integer == 1) ++passing;
  }
  return passing;
}

int test_test_enable(const Args& args) {
  return run_test("test_enable", options_for(args.seed), args, [&](Env& env) {
    bring_up(env);
    env.tick(500);
    const std::vector<vpiHandle> clocks = gate_clocks(env);

    // Idle with the test enable low: some gates hold their clock
    unsigned held = 0;
    for (unsigned cycle = 0; cycle < 50; ++cycle) {
      env.tick(1);
      held = std::max(held, static_cast<unsigned>(clocks.size()) - gates_passing(clocks));
    }
    env.check(held > 0, "no clock gate held its clock while idle");

    // Test enable high: every gate passes every clock high phase
    env.top().test_en_i = 1;
    env.tick(1);
    for (unsigned cycle = 0; cycle < 50; ++cycle) {
      env.tick(1);
      const unsigned passing = gates_passing(clocks);
      if (passing != clocks.size()) {
        env.fail(std::to_string(clocks.size() - passing) +
                 " clock gates held the clock with the test enable high");
        break;
      }
    }
    env.top().test_en_i = 0;
    env.tick(50);
  });
}

int test_random_mix(const Args& args) {
  Env::Options options = options_for(args.seed);
  options.dram.read_latency_min = 1 + args.seed % 10;
  options.dram.read_latency_max = 40 + 30 * (args.seed % 5);
  return run_test("random_mix_" + std::to_string(args.seed), options, args, [&](Env& env) {
    std::vector<uint32_t> valid;
    const ref::Population population = mixed_population(env, args.seed + 22, valid);

    // Errors on a directory line and on a descriptor line
    env.inject_line_error(env.regions().dir_base + 4 * uint64_t{valid[env.random() % valid.size()]},
                          AxiDram::kSlvErr);
    const uint32_t victim = valid[env.random() % valid.size()];
    env.inject_line_error(env.regions().heap_base + 16 * uint64_t{env.image().read_word(
                                                             env.regions().dir_base + 4 * victim)},
                          AxiDram::kDecErr);
    bring_up(env);
    moderate_traffic(env);
    mixed_source(env, population, 1500);
    env.tick(2000 + env.random() % 4000);
    env.reset(1 + static_cast<unsigned>(env.random() % 10));
    env.configure(true);
    mixed_source(env, population, 1000);
  });
}

// ---------------------------------------------------------------------------
// Throughput
// ---------------------------------------------------------------------------

// Every counter restarts together, and the command engine's figures with them
void open_window(Env& env) {
  env.write_reg(THB_REG_CTRL, THB_CTRL_ENABLE_MASK | THB_CTRL_CNT_CLEAR_MASK);
  env.cmd().stats() = CommandEngine::Stats{};
}

// Steady rate in cycles per lookup, leaving out the first and last responses
// so that neither the ramp into the pipeline nor its drain counts
double steady_rate(const CommandEngine::Stats& stats, unsigned edge) {
  const std::vector<uint64_t>& cycles = stats.response_cycles;
  if (cycles.size() <= 2 * edge + 1) return 1e9;
  const size_t first = edge;
  const size_t last = cycles.size() - 1 - edge;
  return static_cast<double>(cycles[last] - cycles[first]) / static_cast<double>(last - first);
}

// Share of cycles each built unit had its clock enable high
void report_duty(Env& env) {
  const char* names[] = {"front end", "lookup", "cache", "AXI master"};
  const unsigned units[] = {THB_ACTIVE_FE, THB_ACTIVE_LOOKUP, THB_ACTIVE_CACHE, THB_ACTIVE_AXI};
  std::vector<uint32_t> active;
  for (unsigned unit : units) active.push_back(env.read_reg(THB_REG_ACTIVE(unit)));
  const uint32_t cycles = env.read_reg(THB_REG_CYCLES);
  std::string text = "clock-enable duty over " + std::to_string(cycles) + " cycles:";
  for (unsigned i = 0; i < 4; ++i) {
    char item[64];
    std::snprintf(item, sizeof(item), " %s %.1f%%", names[i],
                  100.0 * active[i] / std::max(1u, cycles));
    text += item;
  }
  env.note(text);
}

int test_perf_hit(const Args& args) {
  Env::Options options = options_for(args.seed);
  options.dram.ar_ready = 1.0;
  options.dram.r_valid = 1.0;
  options.dram.read_latency_min = 20;
  options.dram.read_latency_max = 20;
  return run_test("perf_hit", options, args, [&](Env& env) {
    // Mixed-trace population, resident
    ref::Population population;
    uint32_t lbn = 0;
    for (const ref::Built& built : ref::build_mixed_trace(0, 64, 0.25, args.seed + 23)) {
      population.add(lbn++, built.flat, built.state, built.options, "mixed trace");
    }
    ref::HeapBuilder heap = place_population(env, population, Place::kClass);
    bring_up(env);
    full_speed(env);

    // Warm every line: the last block-mapped and the last page-mapped
    // position read the whole prefix of every map, one position per line of
    // the am coding reads the rest of am, and one run start per ppa line
    // reads the ppa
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
        unsigned p = 0;
        const ref::RleEntries entries =
            width ? ref::rle_entries(state.am, width) : ref::RleEntries(ref::kLusPerLb, {false, 1});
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

    // One lookup alone, for its latency on hits
    env.cmd().stats() = CommandEngine::Stats{};
    push_lookup(env, 7, 500);
    env.drain();
    env.note("latency of one cached lookup alone: " +
             std::to_string(env.cmd().stats().latency_max) + " cycles");

    open_window(env);
    const uint64_t count = 2000;
    random_lookups(env, lbns_of(population), count);
    env.drain();
    const CommandEngine::Stats& stats = env.cmd().stats();
    const double span = static_cast<double>(stats.last_response - stats.first_accept);
    const double per_lookup = steady_rate(stats, 200);
    const uint32_t misses = env.read_reg(THB_REG_CACHE_MISS);
    char text[240];
    std::snprintf(text, sizeof(text),
                  "hit throughput: %.2f cycles per lookup in steady state (target 8), %llu lookups "
                  "in %.0f cycles, %u cache misses, mean latency %.1f",
                  per_lookup, static_cast<unsigned long long>(stats.responses), span, misses,
                  static_cast<double>(stats.latency_sum) / stats.responses);
    env.note(text);
    report_duty(env);
    env.check(stats.responses == count, "every lookup answered");
    env.check(per_lookup <= 8.0, "cached lookups slower than one per 8 cycles");
  });
}

int test_perf_miss(const Args& args) {
  Env::Options options = options_for(args.seed);
  options.dram.ar_ready = 1.0;
  options.dram.r_valid = 1.0;
  options.dram.read_latency_min = 80;
  options.dram.read_latency_max = 80;
  options.regions.lb_count = 1u << 16;
  return run_test("perf_miss", options, args, [&](Env& env) {
    // Mixed-trace shapes copied to LBs 16 apart, each on lines of its own
    const std::vector<ref::Built> shapes = ref::build_mixed_trace(0, 64, 0.25, args.seed + 24);
    ref::HeapBuilder heap(env.regions(), env.image());
    heap.clear_directory();
    std::vector<uint32_t> lbns;
    ref::Population check_set;
    const unsigned count = 1200;
    uint64_t heap_bytes = 0;
    for (unsigned i = 0; i < count; ++i) {
      const uint32_t lbn = 16 * i + static_cast<uint32_t>(env.random() % 16);
      const ref::Built& shape = shapes[i % shapes.size()];
      ref::LbState state = shape.state;
      state.lbn = lbn;
      const std::vector<uint32_t> words = ref::encode(state, shape.options);
      heap.place(lbn, words, Place::kLineStart);
      heap_bytes += 64 * ((words.size() * 4 + 63) / 64);
      lbns.push_back(lbn);
      if (i < 64) check_set.add(lbn, shape.flat, state, shape.options, "copy");
    }
    const std::string mismatch = ref::check_image(env.image(), env.regions(), check_set);
    env.check(mismatch.empty(), "reference image: " + mismatch);
    env.note("miss working set: " + std::to_string(heap_bytes / 1024) + " KiB of descriptors, " +
             std::to_string(count) + " directory lines");
    bring_up(env);
    full_speed(env);

    // Each LB looked up once, in random order, the first one alone for its
    // latency on misses
    for (size_t i = lbns.size() - 1; i > 0; --i) std::swap(lbns[i], lbns[env.random() % (i + 1)]);
    push_lookup(env, lbns.back(), static_cast<unsigned>(env.random() % ref::kLusPerLb));
    lbns.pop_back();
    env.drain();
    env.note("latency of one lookup alone with every access a miss: " +
             std::to_string(env.cmd().stats().latency_max) + " cycles");
    open_window(env);
    for (uint32_t lbn : lbns)
      push_lookup(env, lbn, static_cast<unsigned>(env.random() % ref::kLusPerLb));
    env.drain(2000000);
    const CommandEngine::Stats& stats = env.cmd().stats();
    const double span = static_cast<double>(stats.last_response - stats.first_accept);
    const double per_lookup = steady_rate(stats, 100);
    const uint32_t hits = env.read_reg(THB_REG_CACHE_HIT);
    const uint32_t misses = env.read_reg(THB_REG_CACHE_MISS);
    char text[280];
    std::snprintf(
        text, sizeof(text),
        "miss throughput: %.2f cycles per lookup in steady state (target 32), %llu lookups "
        "in %.0f cycles, %u misses, %u hits, max %u reads outstanding, mean latency %.1f",
        per_lookup, static_cast<unsigned long long>(stats.responses), span, misses, hits,
        env.dram().stats().max_outstanding_reads,
        static_cast<double>(stats.latency_sum) / stats.responses);
    env.note(text);
    report_duty(env);
    env.check(stats.responses == count - 1, "every lookup answered");
    env.check(per_lookup <= 32.0, "lookups with every access a miss slower than one per 32 cycles");
  });
}

}  // namespace thb::top
