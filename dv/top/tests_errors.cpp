// Top-level tests of errors, tags, ranges, releases and writes
#include <set>
#include <string>
#include <vector>

#include "Vthb_top.h"
#include "bench.h"
#include "thb_regs.h"

namespace thb::top {

// ---------------------------------------------------------------------------
// Errors
// ---------------------------------------------------------------------------

int test_corrupt(const Args& args) {
  return run_test("corrupt", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 11);
    uint32_t lbn = 1100;
    for (ref::Corruption corruption : ref::all_corruptions()) {
      for (unsigned i = 0; i < 2; ++i) {
        population.add_words(lbn, ref::build_corrupt(lbn, corruption, rng),
                             ref::corruption_name(corruption));
        ++lbn;
      }
    }
    ref::HeapBuilder heap = place_population(env, population);

    // Entries at and past the end of the heap
    const uint32_t last = static_cast<uint32_t>(env.regions().heap_size / 16);
    heap.set_entry(lbn, last);
    population.add_missing(lbn++, "starts at the heap end");
    heap.set_entry(lbn, last + 100);
    population.add_missing(lbn++, "starts past the heap");
    heap.set_entry(lbn, last - 1);
    population.add_missing(lbn++, "last granule of the heap");

    // Positions that must fail, and a sample of the rest
    unsigned must = 0;
    for (const auto& [number, record] : population.records()) {
      std::vector<unsigned> failing;
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
        if (env.oracle().expect(lpn_of(number, p)).status == ref::Expect::kErrDesc)
          failing.push_back(p);
      }
      env.check(!failing.empty(), std::string("no failing position in ") + record.label);
      for (unsigned i = 0; i < failing.size();
           i += 1 + static_cast<unsigned>(failing.size() / 25)) {
        push_lookup(env, number, failing[i]);
        ++must;
      }
      for (unsigned i = 0; i < 15; ++i) push_lookup(env, number, rng.below(ref::kLusPerLb));
    }
    env.note("lookups that must answer RspErrDesc: " + std::to_string(must));

    env.load_image();
    env.reset(10);
    env.configure(true);
    env.check(!env.irq(), "interrupt raised before any error");
    moderate_traffic(env);
    env.drain();

    env.check(env.cmd().stats().status[kRspErrDesc] >= must, "too few RspErrDesc responses");
    const uint32_t status = env.read_reg(THB_REG_IRQ_STATUS);
    env.check(status & THB_IRQ_DESC_ERR_MASK, "IRQ_STATUS.DESC_ERR not set");
    env.check(env.irq(), "irq_o low with DESC_ERR pending and enabled");
    env.write_reg(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
    env.tick(2);
    env.check(!(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_DESC_ERR_MASK), "DESC_ERR not cleared");
    env.check(!env.irq(), "irq_o still high after the clear");
  });
}

int test_mem_errors(const Args& args) {
  return run_test("mem_errors", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 12);
    ref::Flash flash(0x4800, rng.next());
    ref::SizeModel sizes(rng.next());
    std::vector<uint32_t> lbns;
    for (uint32_t i = 0; i < 64; ++i) {
      std::vector<unsigned> positions;
      const unsigned count = rng.range(0, 300);
      for (unsigned j = 0; j < count; ++j) positions.push_back(rng.below(ref::kLusPerLb));
      const ref::Built built = ref::build_overwritten(1200 + i, flash, sizes, positions, i, false);
      population.add(1200 + i, built.flat, built.state, built.options, "mixed");
      lbns.push_back(1200 + i);
    }
    ref::HeapBuilder heap = place_population(env, population, Place::kLineStart);
    const ref::Regions& regions = env.regions();

    // Directory line of LBs 1200..1215, header lines of three others, and a
    // line in the middle of three long descriptors
    env.inject_line_error(regions.dir_base + 4 * 1200, AxiDram::kSlvErr);
    for (uint32_t lbn : {1230u, 1240u, 1250u}) {
      env.inject_line_error(regions.heap_base + 16 * uint64_t{heap.entry(lbn)}, AxiDram::kDecErr);
    }
    unsigned middle = 0;
    std::vector<uint32_t> may_lbns;
    for (uint32_t lbn = 1251; lbn < 1264 && middle < 3; ++lbn) {
      const ref::LbRecord* record = population.find(lbn);
      if (record->words.size() < 40) continue;
      env.inject_line_error(
          regions.heap_base + 16 * uint64_t{heap.entry(lbn)} + 64 * (record->words.size() / 32),
          middle % 2 ? AxiDram::kDecErr : AxiDram::kSlvErr);
      may_lbns.push_back(lbn);
      ++middle;
    }
    env.check(middle > 0, "no descriptor long enough for a middle-line error");

    bring_up(env);
    moderate_traffic(env);
    for (uint32_t lbn : may_lbns) push_all(env, lbn, 8);
    for (uint32_t lbn : {1200u, 1207u, 1230u, 1240u, 1250u}) {
      for (unsigned i = 0; i < 20; ++i) push_lookup(env, lbn, rng.below(ref::kLusPerLb));
    }
    random_lookups(env, lbns, 800);
    env.drain();
    env.check(env.cmd().stats().status[kRspErrMem] >= 100, "too few RspErrMem responses");
    env.check(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_MEM_ERR_MASK,
              "IRQ_STATUS.MEM_ERR not set");
    env.check(env.read_reg(THB_REG_AXI_ERR) > 0, "AXI_ERR counter did not move");
    env.check(env.irq(), "irq_o low with MEM_ERR pending");

    // A failed fill leaves nothing behind: the same LBs answer once DRAM does
    env.clear_line_errors();
    for (uint32_t lbn : {1200u, 1207u, 1230u, 1240u, 1250u}) {
      for (unsigned i = 0; i < 20; ++i) push_lookup(env, lbn, rng.below(ref::kLusPerLb));
    }
  });
}

int test_ecc_errors(const Args& args) {
  Env::Options options = options_for(args.seed);
  options.dram.ar_ready = 1.0;
  options.dram.r_valid = 1.0;
  return run_test("ecc_errors", options, args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 13);
    ref::Flash flash(0x5000, rng.next());
    ref::SizeModel sizes(rng.next());
    for (uint32_t i = 0; i < 8; ++i) {
      std::vector<unsigned> positions;
      for (unsigned j = 0; j < 50; ++j) positions.push_back(rng.below(ref::kLusPerLb));
      const ref::Built built =
          ref::build_overwritten(1300 + 16 * i, flash, sizes, positions, i, false);
      population.add(1300 + 16 * i, built.flat, built.state, built.options, "mixed");
    }
    ref::HeapBuilder heap = place_population(env, population, Place::kLineStart);
    bring_up(env);
    full_speed(env);
    const ref::Regions& regions = env.regions();
    const uint32_t corrected_before = env.read_reg(THB_REG_ECC_CORR);
    const uint32_t uncorrected_before = env.read_reg(THB_REG_ECC_UNCORR);

    unsigned corrected = 0;
    unsigned uncorrected = 0;
    for (uint32_t i = 0; i < 8; ++i) {
      const uint32_t lbn = 1300 + 16 * i;
      const unsigned p = rng.below(ref::kLusPerLb);
      push_lookup(env, lbn, p);
      env.drain();

      // The directory line and the header line are now resident
      const uint64_t dir_addr = regions.dir_base + 4 * uint64_t{lbn};
      const uint64_t header_addr = regions.heap_base + 16 * uint64_t{heap.entry(lbn)};
      const bool double_error = i % 2 == 1;
      const uint64_t target = i % 4 < 2 ? dir_addr : header_addr;
      const unsigned first = rng.below(523);
      if (!env.flip_cache_bit(target, first)) {
        env.fail("line " + std::to_string(target >> 6) + " not resident after a lookup");
        continue;
      }
      if (double_error) {
        unsigned second = rng.below(523);
        while (second == first) second = rng.below(523);
        env.flip_cache_bit(target, second);
      }

      Request request;
      request.lpn = lpn_of(lbn, p);
      request.force_status = double_error ? kRspErrMem : kRspOk;
      env.cmd().push(request);
      env.drain();
      corrected += !double_error;
      uncorrected += double_error;

      // The next lookup refetches or uses the corrected line
      push_lookup(env, lbn, p);
      env.drain();
    }
    const uint32_t corrected_now = env.read_reg(THB_REG_ECC_CORR) - corrected_before;
    const uint32_t uncorrected_now = env.read_reg(THB_REG_ECC_UNCORR) - uncorrected_before;
    env.check(corrected_now == corrected, "ECC_CORR moved by " + std::to_string(corrected_now) +
                                              ", want " + std::to_string(corrected));
    env.check(uncorrected_now == uncorrected, "ECC_UNCORR moved by " +
                                                  std::to_string(uncorrected_now) + ", want " +
                                                  std::to_string(uncorrected));
    const uint32_t status = env.read_reg(THB_REG_IRQ_STATUS);
    env.check(status & THB_IRQ_ECC_CORR_MASK, "IRQ_STATUS.ECC_CORR not set");
    env.check(status & THB_IRQ_MEM_ERR_MASK, "IRQ_STATUS.MEM_ERR not set");
  });
}

// ---------------------------------------------------------------------------
// Tags, ranges, releases, writes
// ---------------------------------------------------------------------------

int test_tag_reuse(const Args& args) {
  return run_test("tag_reuse", options_for(args.seed), args, [&](Env& env) {
    const ref::Population population = small_population(env, args.seed + 14, 1400, 16);
    bring_up(env);
    full_speed(env);

    // One tag reused back to back
    for (unsigned i = 0; i < 100; ++i) {
      Request request;
      request.tag = 5;
      request.lpn = lpn_of(1400 + static_cast<uint32_t>(env.random() % 16),
                           static_cast<unsigned>(env.random() % ref::kLusPerLb));
      env.cmd().push(request);
    }
    env.drain();
    env.check(env.cmd().stats().responses == 100, "tag 5 answered 100 times");

    // Every tag cycling
    moderate_traffic(env);
    env.cmd().config().release_max = 4;
    random_lookups(env, lbns_of(population), 1000);
  });
}

int test_tag_in_use(const Args& args) {
  Env::Options options = options_for(args.seed);
  options.dram.read_latency_min = 300;
  options.dram.read_latency_max = 300;
  return run_test("tag_in_use", options, args, [&](Env& env) {
    small_population(env, args.seed + 15, 1500, 8);
    bring_up(env);
    full_speed(env);

    // Second request while the first is outstanding
    Request first;
    first.tag = 7;
    first.lpn = lpn_of(1500, 17);
    env.cmd().push(first);
    env.run_until([&] { return !env.cmd().tag_free(7); }, 1000);
    Request second = first;
    second.dup = true;
    second.lpn = lpn_of(1501, 3);
    env.cmd().push(second);
    env.drain();

    // Second request after the response, before the release
    env.cmd().hold_releases(true);
    first.tag = 9;
    env.cmd().push(first);
    env.run_until([&] { return env.cmd().tag_done(9); }, 5000);
    second.tag = 9;
    env.cmd().push(second);
    env.run_until([&] { return env.cmd().stats().status[kRspErrTag] >= 2; }, 1000);
    env.cmd().hold_releases(false);
    env.drain();

    // Request and release of one tag in one cycle
    unsigned pairs = 0;
    for (unsigned round = 0; round < 4; ++round) {
      env.cmd().hold_releases(true);
      first.tag = 11 + static_cast<int>(round);
      env.cmd().push(first);
      env.run_until([&] { return env.cmd().tag_done(static_cast<unsigned>(first.tag)); }, 5000);
      Request paired = first;
      paired.with_release = true;
      paired.dup = true;
      env.cmd().push(paired);
      env.tick(4);
      env.cmd().hold_releases(false);
      env.drain();
    }
    pairs = static_cast<unsigned>(env.cmd().stats().same_cycle_pairs);
    env.note("request and release in one cycle: " + std::to_string(pairs));
    env.check(pairs >= 1, "no request met its tag's release in one cycle");
    env.check(env.cmd().stats().status[kRspErrTag] == 2 + pairs, "RspErrTag count");
    env.check(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_REQ_ERR_MASK,
              "IRQ_STATUS.REQ_ERR not set");
  });
}

int test_lpn_range(const Args& args) {
  Env::Options options = options_for(args.seed);
  options.regions.lb_count = 100;
  return run_test("lpn_range", options, args, [&](Env& env) {
    small_population(env, args.seed + 16, 90, 10);
    bring_up(env);
    moderate_traffic(env);
    const std::vector<uint64_t> lbns{99, 100, 101, 1000, ref::kLbnMask, 99, 0x20000000};
    for (uint64_t lbn : lbns) {
      for (unsigned op : {kLookup, kWrite}) {
        if (op == kWrite && lbn < 100) continue;
        Request request;
        request.op = op;
        request.lpn = (lbn << ref::kPosBits) | (env.random() % ref::kLusPerLb);
        env.cmd().push(request);
      }
    }
    env.cmd().set_source(
        [&env](Request& request) {
          request.op = env.chance(0.1) ? kWrite : kLookup;
          const uint64_t lbn = env.chance(0.3) || request.op == kWrite
                                   ? 100 + env.random() % 0x1000
                                   : 90 + env.random() % 10;
          request.lpn = (lbn << ref::kPosBits) | (env.random() % ref::kLusPerLb);
          return true;
        },
        800);
    env.drain();
    env.check(env.cmd().stats().status[kRspErrRange] >= 10, "too few RspErrRange responses");
    env.check(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_REQ_ERR_MASK,
              "IRQ_STATUS.REQ_ERR not set");
  });
}

int test_release_errors(const Args& args) {
  Env::Options options = options_for(args.seed);
  options.dram.read_latency_min = 400;
  options.dram.read_latency_max = 400;
  return run_test("release_errors", options, args, [&](Env& env) {
    small_population(env, args.seed + 17, 1600, 8);
    bring_up(env);
    full_speed(env);
    env.cmd().reserve(20);
    env.cmd().reserve(21);
    const uint32_t bad_before = env.read_reg(THB_REG_BAD_RELEASE);

    // Release of a free tag, then normal use of that tag
    env.cmd().push_release(20);
    env.run_until([&] { return env.cmd().stats().raw_releases == 1; }, 100);
    Request request;
    request.tag = 20;
    request.lpn = lpn_of(1600, 5);
    env.cmd().push(request);
    env.drain();

    // Release before the response is dropped, so the tag stays in use
    request.tag = 21;
    request.lpn = lpn_of(1601, 900);
    env.cmd().push(request);
    env.run_until([&] { return !env.cmd().tag_free(21); }, 100);
    env.cmd().push_release(21);
    env.run_until([&] { return env.cmd().stats().raw_releases == 2; }, 100);
    env.check(!env.cmd().tag_done(21), "early release went out after the response");
    env.cmd().hold_releases(true);
    env.run_until([&] { return env.cmd().tag_done(21); }, 5000);
    Request again = request;
    again.dup = true;
    env.cmd().push(again);
    env.run_until([&] { return env.cmd().stats().status[kRspErrTag] == 1; }, 1000);
    env.check(env.cmd().stats().status[kRspErrTag] == 1, "tag 21 was freed by its early release");
    env.cmd().hold_releases(false);
    env.drain();
    env.cmd().push(request);
    env.drain();

    const uint32_t bad = env.read_reg(THB_REG_BAD_RELEASE) - bad_before;
    env.check(bad == 2, "BAD_RELEASE moved by " + std::to_string(bad) + ", want 2");
    env.check(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_REQ_ERR_MASK,
              "IRQ_STATUS.REQ_ERR not set");
  });
}

}  // namespace thb::top
