// Top-level tests of descriptor shapes
#include <map>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "bench.h"

namespace thb::top {

// ---------------------------------------------------------------------------
// Descriptor shapes
// ---------------------------------------------------------------------------

// The worked examples of the descriptor specification, word for word
int test_spec_examples(const Args& args) {
  return run_test("spec_examples", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    const ref::Built block = ref::build_block_form(5, ref::make_pua(0x123, 0), 0x124, 0xabc);
    population.add(5, block.flat, block.state, block.options, "block form");
    const ref::Built straddle = ref::build_block_form(6, ref::make_pua(7, 1000), 9, 0x10);
    population.add(6, straddle.flat, straddle.state, straddle.options, "offset sum");

    ref::FlatLb flat;
    flat.fill(ref::Location{});
    for (unsigned i = 0; i < 4; ++i) flat[100 + i] = {true, ref::make_pua(20, 5), 2 + i};
    ref::LbState state = ref::build_state(3, 0x20, flat, ref::BlockPart{}, ref::Map(false));
    population.add(3, flat, state, ref::EncodeOptions{}, "NULL runs");

    flat.fill(ref::Location{});
    flat[12] = {true, ref::make_pua(20, 5), 6};
    flat[13] = {true, ref::make_pua(20, 5), 7};
    flat[14] = {true, ref::make_pua(20, 6), 0};
    flat[15] = {true, ref::make_pua(20, 6), 1};
    state = ref::build_state(8, 1, flat, ref::BlockPart{}, ref::Map(false));
    population.add(8, flat, state, ref::EncodeOptions{}, "next PU");

    const std::map<uint32_t, std::string> words{
        {5, "0000abc0 00048c00 00000500 00000000"},
        {6, "00000101 00001fe8 00000600 10000000 00002400 00000000"},
        {3,
         "0000020e ffffffff 000003ff 380000c0 171f1717 f7fbfdfe 0000000f ffffffff "
         "0000000f 20058801 7fbfc010 00012cff fffc08c9 0025ffff ffffffff 028028ff "
         "ffd00000 3fffffff 00000000"}};
    for (const auto& [lbn, text] : words) {
      env.check(ref::to_hex(population.find(lbn)->words) == text,
                "LB " + std::to_string(lbn) + " does not encode as in the specification");
    }
    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);

    // The positions the specification names first, then every position
    const std::vector<std::pair<uint32_t, unsigned>> named{{5, 0},    {5, 1023}, {6, 23},  {6, 24},
                                                           {6, 1023}, {3, 50},   {3, 100}, {3, 103},
                                                           {3, 104},  {8, 13},   {8, 14},  {8, 15}};
    for (const auto& [lbn, p] : named) push_lookup(env, lbn, p);
    env.drain();
    push_all(env, 3);
    for (uint32_t lbn : {5u, 6u, 8u}) push_all(env, lbn, 8);
  });
}

int test_block_form(const Args& args) {
  return run_test("block_form", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed);
    for (uint32_t i = 0; i < 24; ++i) {
      const uint64_t pb = 0x100 + 4 * i;
      const unsigned start = i < 8 ? 0 : rng.below(ref::kLusPerLb);
      const ref::Built built =
          ref::build_block_form(10 + i, ref::make_pua(pb, start), pb + 2, rng.below(1u << 28));
      population.add(10 + i, built.flat, built.state, built.options, "block form");
      env.check(built.state.am.all_ones() && built.state.cm0.all_ones(), "block form built");
    }
    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);
    push_all(env, 13);
    push_all(env, 31, 4);
    random_lookups(env, lbns_of(population), 1000);
  });
}

int test_straddle(const Args& args) {
  return run_test("straddle", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 1);
    std::map<uint32_t, std::vector<unsigned>> boundary;
    for (uint32_t i = 0; i < 16; ++i) {
      const uint32_t lbn = 40 + i;
      const uint64_t pb = 0x200 + 8 * i;
      std::vector<unsigned> sizes(ref::kLusPerLb, ref::kPuBytes);
      if (i % 2 == 1) {
        ref::SizeModel model(rng.next(), 0.1);
        for (auto& size : sizes) size = model.next();
      }
      // Count the PUs first, then start so that the block part crosses
      ref::Built probe = ref::build_compressed_block(lbn, ref::make_pua(pb, 0), pb + 1, sizes, 1);
      const unsigned pus = probe.state.block_pus();
      const unsigned start = i == 0 ? ref::kLusPerLb - 1 : ref::kLusPerLb - 1 - rng.below(pus - 1);
      const ref::Built built = ref::build_compressed_block(lbn, ref::make_pua(pb, start),
                                                           pb + 3 + rng.below(5), sizes, i);
      env.check(built.state.needs_bp1(), "straddle LB needs bp1");
      population.add(lbn, built.flat, built.state, built.options, "straddle");

      // Positions whose offset sum is m - 1 or m
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
        const unsigned sum = start + built.state.cm0.rank(p + 1) - 1;
        if (sum == ref::kLusPerLb - 1 || sum == ref::kLusPerLb) boundary[lbn].push_back(p);
      }
    }
    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);
    unsigned at_m = 0;
    for (const auto& [lbn, positions] : boundary) {
      for (unsigned p : positions) push_lookup(env, lbn, p);
      at_m += static_cast<unsigned>(positions.size());
    }
    env.note("lookups at offset sum m - 1 or m: " + std::to_string(at_m));
    env.check(at_m >= 32, "too few lookups at the PB boundary");
    push_all(env, 41);
    random_lookups(env, lbns_of(population), 800);
  });
}

int test_compressed(const Args& args) {
  return run_test("compressed_cm0", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 2);
    for (uint32_t i = 0; i < 16; ++i) {
      const uint32_t lbn = 100 + i;
      ref::SizeModel model(rng.next(), 0.05 * (i % 5));
      std::vector<unsigned> sizes(ref::kLusPerLb);
      for (auto& size : sizes) size = model.next();
      const uint64_t pb = 0x300 + 4 * i;
      const ref::Built built = ref::build_compressed_block(lbn, ref::make_pua(pb, rng.below(600)),
                                                           pb + 1, sizes, rng.below(1u << 28));
      env.check(!built.state.cm0.all_ones(), "compressed LB has a cm0");
      population.add(lbn, built.flat, built.state, built.options, "compressed");
    }
    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);
    push_all(env, 105);
    random_lookups(env, lbns_of(population), 1000);
  });
}

int test_page_runs(const Args& args) {
  return run_test("page_runs", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 3);
    ref::Flash flash(0x1000, rng.next());
    ref::SizeModel sizes(rng.next());
    for (uint32_t i = 0; i < 16; ++i) {
      const uint32_t lbn = 200 + i;
      std::vector<unsigned> positions;
      const unsigned count = rng.range(5, 700);
      for (unsigned j = 0; j < count; ++j) positions.push_back(rng.below(ref::kLusPerLb));
      const ref::Built built = ref::build_overwritten(lbn, flash, sizes, positions, i, i % 4 == 3);
      population.add(lbn, built.flat, built.state, built.options, "page-mapped runs");
    }
    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);
    push_all(env, 203);
    random_lookups(env, lbns_of(population), 1000);
  });
}

int test_nonzero_slot(const Args& args) {
  return run_test("nonzero_slot", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 4);
    ref::Flash flash(0x1800, rng.next());
    std::set<unsigned> start_slots;
    for (uint32_t i = 0; i < 8; ++i) {
      const uint32_t lbn = 300 + i;
      const ref::Built built = ref::build_cut_pu(lbn, flash, rng, i);
      population.add(lbn, built.flat, built.state, built.options, "cut PU");
      for (const ref::PpaEntry& entry : built.state.ppa) {
        if (entry.pua != ref::kPuaNull) start_slots.insert(entry.slot);
      }
    }
    for (unsigned slot = 1; slot <= ref::kMaxSlot; ++slot) {
      env.check(start_slots.count(slot) != 0, "no run starts at slot " + std::to_string(slot));
    }
    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);

    // Every remnant of every cut PU
    for (const auto& [lbn, record] : population.records()) {
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
        if ((*record.flat)[p].mapped) push_lookup(env, lbn, p);
      }
    }
    random_lookups(env, lbns_of(population), 500);
  });
}

int test_null_missing(const Args& args) {
  return run_test("null_missing", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 5);
    ref::Flash flash(0x2000, rng.next());
    ref::SizeModel sizes(rng.next());
    for (uint32_t i = 0; i < 8; ++i) {
      std::vector<unsigned> positions;
      const unsigned count = rng.range(1, 6);
      for (unsigned j = 0; j < count; ++j) positions.push_back(rng.below(ref::kLusPerLb));
      const ref::Built built = ref::build_overwritten(400 + i, flash, sizes, positions, i, true);
      population.add(400 + i, built.flat, built.state, built.options, "NULL runs");
    }
    for (uint32_t i = 0; i < 8; ++i) population.add_missing(420 + i, "missing");
    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);
    push_all(env, 400);
    push_all(env, 420, 8);
    std::vector<uint32_t> all = lbns_of(population, false);
    all.push_back(1000);  // never placed, entry 0
    random_lookups(env, all, 600);
  });
}

int test_span_lines(const Args& args) {
  return run_test("span_lines", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 6);
    ref::Flash flash(0x2800, rng.next());
    ref::SizeModel sizes(rng.next());
    for (uint32_t i = 0; i < 24; ++i) {
      std::vector<unsigned> positions;
      const unsigned count = rng.range(1, 200);
      for (unsigned j = 0; j < count; ++j) positions.push_back(rng.below(ref::kLusPerLb));
      const ref::Built built =
          ref::build_overwritten(500 + i, flash, sizes, positions, i, i % 3 == 0);
      population.add(500 + i, built.flat, built.state, built.options, "packed");
    }

    // Packed back to back from every offset in a line
    ref::HeapBuilder heap(env.regions(), env.image());
    heap.clear_directory();
    unsigned mid_line = 0;
    unsigned spanning = 0;
    for (const auto& [lbn, record] : population.records()) {
      if (rng.chance(0.3)) heap.align_in_line(16 * rng.below(4));
      const uint64_t start = heap.place(lbn, record.words);
      mid_line += start % 64 != 0;
      spanning += (start + 4 * record.words.size() - 1) / 64 != start / 64;
    }
    const std::string mismatch = ref::check_image(env.image(), env.regions(), population);
    env.check(mismatch.empty(), "reference image: " + mismatch);
    env.note("descriptors starting mid-line " + std::to_string(mid_line) + ", spanning lines " +
             std::to_string(spanning));
    env.check(mid_line >= 8 && spanning >= 8, "too few mid-line or spanning descriptors");

    bring_up(env);
    moderate_traffic(env);
    push_all(env, 507);
    random_lookups(env, lbns_of(population), 1000);
  });
}

int test_ppa_straddle(const Args& args) {
  return run_test("ppa_straddle", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 7);
    ref::Flash flash(0x3000, rng.next());
    ref::SizeModel sizes(rng.next());
    for (uint32_t i = 0; i < 12; ++i) {
      std::vector<unsigned> positions;
      const unsigned count = rng.range(100, 400);
      for (unsigned j = 0; j < count; ++j) positions.push_back(rng.below(ref::kLusPerLb));
      const ref::Built built =
          ref::build_overwritten(600 + i, flash, sizes, positions, i, i % 2 == 0);
      population.add(600 + i, built.flat, built.state, built.options, "many runs");
    }
    ref::HeapBuilder heap = place_population(env, population);

    // Runs whose ppa entry crosses a line boundary: first and last position
    unsigned straddling = 0;
    for (const auto& [lbn, record] : population.records()) {
      const ref::Parsed parsed = ref::parse_descriptor(ref::vector_reader(record.words));
      const uint64_t start = env.regions().heap_base + 16 * uint64_t{heap.entry(lbn)};
      for (unsigned run = 0; run < parsed.header.num_ppa; ++run) {
        const uint64_t bit = uint64_t{parsed.ppa_word} * 32 + uint64_t{run} * ref::kPpaEntryBits;
        const uint64_t first = start + bit / 8;
        const uint64_t last = start + (bit + ref::kPpaEntryBits - 1) / 8;
        if (first / 64 == last / 64) continue;
        ++straddling;
        const unsigned from = static_cast<unsigned>(record.state.sm.select(run));
        unsigned to = from;
        while (to + 1 < ref::kLusPerLb && !record.state.sm.get(to + 1) &&
               !record.state.am.get(to + 1)) {
          ++to;
        }
        push_lookup(env, lbn, from);
        if (to != from) push_lookup(env, lbn, to);
      }
    }
    env.note("ppa entries straddling lines: " + std::to_string(straddling));
    env.check(straddling >= 20, "too few ppa entries straddling lines");
    bring_up(env);
    moderate_traffic(env);
    random_lookups(env, lbns_of(population), 500);
  });
}

int test_worst_case(const Args& args) {
  return run_test("worst_case", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 8);
    ref::HeapBuilder heap(env.regions(), env.image());
    heap.clear_directory();
    for (uint32_t i = 0; i < 3; ++i) {
      const uint32_t lbn = 700 + i;
      const ref::Built built = ref::build_worst_case(lbn, rng, i);
      ref::LbRecord& record =
          population.add(lbn, built.flat, built.state, built.options, "worst case");
      env.check(record.words.size() * 4 == 6044, "worst case is 6,044 bytes");
      env.check(ref::read_header(record.words).size_class == 9, "worst case is class 9");
      heap.align_in_line(16 * (i + 1));
      heap.place(lbn, record.words);
    }
    const std::string mismatch = ref::check_image(env.image(), env.regions(), population);
    env.check(mismatch.empty(), "reference image: " + mismatch);
    bring_up(env);
    moderate_traffic(env);
    push_all(env, 700);
    push_all(env, 701, 4);
    push_all(env, 702, 4);
  });
}

int test_rle_maps(const Args& args) {
  return run_test("rle_maps", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 9);
    ref::Flash flash(0x3800, rng.next());
    ref::SizeModel incompressible(rng.next(), 1.0);

    // Stripes that code best at each width
    for (unsigned width = 1; width <= 7; ++width) {
      const ref::Built built = ref::build_overwritten(
          800 + width, flash, incompressible, ref::striped_positions(rng, width), width, false);
      population.add(800 + width, built.flat, built.state, built.options, "striped");
    }

    // am runs of exactly 256, and one run of 600 (three entries)
    std::vector<unsigned> quarters;
    for (unsigned p = 256; p < 512; ++p) quarters.push_back(p);
    for (unsigned p = 768; p < 1024; ++p) quarters.push_back(p);
    ref::Built built = ref::build_overwritten(810, flash, incompressible, quarters, 1, false);
    population.add(810, built.flat, built.state, built.options, "runs of 256");
    std::vector<unsigned> long_run;
    for (unsigned p = 0; p < 600; ++p) long_run.push_back(p);
    built = ref::build_overwritten(811, flash, incompressible, long_run, 2, false);
    population.add(811, built.flat, built.state, built.options, "run of 600");

    // Two LUs per PU: cm0 is stored plain
    built = ref::build_compressed_block(812, ref::make_pua(0x3a00, 100), 0x3a01,
                                        std::vector<unsigned>(ref::kLusPerLb, 2000), 3);
    population.add(812, built.flat, built.state, built.options, "plain cm0");

    std::set<unsigned> widths;
    for (const auto& [lbn, record] : population.records()) {
      const ref::Parsed parsed = ref::parse_descriptor(ref::vector_reader(record.words));
      for (unsigned map = 0; map < ref::kNumMaps; ++map) {
        if (parsed.stored[map]) widths.insert(parsed.width[map]);
      }
      if (lbn == 810) {
        env.check(parsed.stored[ref::kMapAm] && parsed.width[ref::kMapAm] == 7 &&
                      ((parsed.map_header & 0xff) == 0x17),
                  "runs of 256 code am at k = 7 in two words");
      }
      if (lbn == 812) {
        env.check(parsed.stored[ref::kMapCm0] && parsed.width[ref::kMapCm0] == 0,
                  "alternating cm0 is plain");
      }
    }
    for (unsigned width = 0; width <= 7; ++width) {
      env.check(widths.count(width) != 0, "no map coded at width " + std::to_string(width));
    }
    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);
    for (const auto& [lbn, record] : population.records()) {
      push_all(env, lbn, lbn >= 810 ? 4 : 8);
    }
  });
}

// Each of am, cm0, sm and cm1 stored plain and at every run-length width. The
// encoder picks one width per map, so the others are forced here, which a
// lookup must decode all the same.
int test_rle_widths(const Args& args) {
  return run_test("rle_widths", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 20);
    ref::Flash flash(0x3c00, rng.next());
    ref::SizeModel sizes(rng.next(), 0.9);

    for (unsigned width = 0; width <= 7; ++width) {
      const uint32_t lbn = 820 + width;
      bool placed = false;
      for (unsigned attempt = 0; attempt < 20 && !placed; ++attempt) {
        ref::Built built = ref::build_overwritten(lbn, flash, sizes, ref::striped_positions(rng, 4),
                                                  width, false);
        built.options.width.fill(static_cast<int>(width));
        std::vector<uint32_t> words;
        try {
          words = ref::encode(built.state, built.options);
        } catch (const std::runtime_error&) {
          continue;
        }
        const ref::Parsed parsed = ref::parse_descriptor(ref::vector_reader(words));
        placed = true;
        for (unsigned map = 0; map < ref::kNumMaps; ++map) {
          placed = placed && parsed.stored[map] && parsed.width[map] == width;
        }
        if (placed) population.add(lbn, built.flat, built.state, built.options, "forced width");
      }
      env.check(placed, "no LB with every map at width " + std::to_string(width));
    }

    place_population(env, population);
    bring_up(env);
    moderate_traffic(env);
    for (const auto& [lbn, record] : population.records()) push_all(env, lbn, 2);
  });
}

int test_dr2_neighbours(const Args& args) {
  return run_test("dr2_neighbours", options_for(args.seed), args, [&](Env& env) {
    ref::Population population;
    ref::Rng rng(args.seed + 10);
    ref::HeapBuilder heap(env.regions(), env.image());
    heap.clear_directory();
    heap.align_in_line(0);

    // Lines of 16 B and 32 B descriptors packed together
    const std::vector<std::vector<bool>> layouts{{false, false, true},
                                                 {false, true, false},
                                                 {true, false, false},
                                                 {false, false, false, false},
                                                 {true, true}};
    uint32_t lbn = 900;
    unsigned shared_lines = 0;
    for (unsigned line = 0; line < 10; ++line) {
      const auto& layout = layouts[line % layouts.size()];
      for (bool straddles : layout) {
        const uint64_t pb = 0x4000 + 4 * lbn;
        const ref::Built built = ref::build_block_form(
            lbn, ref::make_pua(pb, straddles ? 1 + rng.below(1000) : 0), pb + 2, lbn);
        ref::LbRecord& record = population.add(lbn, built.flat, built.state, built.options, "DR2");
        env.check(record.words.size() == (straddles ? 6u : 4u), "16 B or 24 B descriptor");
        heap.place(lbn, record.words);
        ++lbn;
      }
      env.check(heap.next_granule() % 4 == 0, "layout fills its line");
      shared_lines += layout.size() > 1;
    }
    const std::string mismatch = ref::check_image(env.image(), env.regions(), population);
    env.check(mismatch.empty(), "reference image: " + mismatch);
    env.note("lines shared by 16 B and 32 B descriptors: " + std::to_string(shared_lines));
    bring_up(env);
    moderate_traffic(env);
    for (uint32_t number : lbns_of(population)) {
      push_lookup(env, number, static_cast<unsigned>(env.random() % ref::kLusPerLb));
    }
    random_lookups(env, lbns_of(population), 1500);
  });
}

}  // namespace thb::top
