// Update engine tests: directed cases, random groups, errors, reset and figures
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "population.h"
#include "update_bench.h"

using namespace thb;
using namespace thb::ref;

namespace {

// Preloaded descriptors sit in the top 8 KiB chunks of the heap, one chunk
// each. The allocator's bump region starts at chunk 1 and never gets there in
// these tests, so it neither hands out that space nor reads its buddy bits
// before a preloaded block is freed into it.
class Preloads {
 public:
  explicit Preloads(UpdateBench& bench)
      : next_(static_cast<uint32_t>(bench.options().heap_size / 16) - 512) {}
  uint32_t take() {
    const uint32_t granule = next_;
    next_ -= 512;
    return granule;
  }

 private:
  uint32_t next_;
};

UpdLu host(uint32_t lbn, unsigned p, uint64_t pua, unsigned slot) {
  UpdLu lu;
  lu.stream = kStreamHost;
  lu.lpn = (uint64_t{lbn} << kPosBits) | p;
  lu.pua = pua;
  lu.slot = slot;
  return lu;
}

UpdLu relocation(unsigned stream, uint32_t lbn, unsigned p, uint64_t pua, unsigned slot,
                 const Location& source, uint32_t scrub_dir = 0) {
  UpdLu lu;
  lu.stream = stream;
  lu.lpn = (uint64_t{lbn} << kPosBits) | p;
  lu.pua = pua;
  lu.slot = slot;
  lu.src_pua = source.mapped ? source.pua : kPuaNull;
  lu.src_slot = source.slot;
  lu.scrub_dir = scrub_dir;
  return lu;
}

// Flash placement for new LUs: packs a group into PUs whenever the LUs fit
class Writer {
 public:
  Writer(uint64_t first_pb, uint64_t seed, double incompressible = 0.3)
      : flash_(first_pb, seed, 2), sizes_(seed ^ 0x77, incompressible) {}
  std::vector<Location> place(size_t count) {
    std::vector<unsigned> sizes;
    for (size_t i = 0; i < count; ++i) sizes.push_back(sizes_.next());
    return flash_.program_batch(sizes);
  }

 private:
  Flash flash_;
  SizeModel sizes_;
};

std::vector<UpdLu> host_group(uint32_t lbn, const std::vector<unsigned>& positions,
                              const std::vector<Location>& placed) {
  std::vector<UpdLu> group;
  for (size_t i = 0; i < positions.size(); ++i) {
    group.push_back(host(lbn, positions[i], placed[i].pua, placed[i].slot));
  }
  return group;
}

std::vector<unsigned> random_positions(UpdateBench& bench, unsigned most) {
  const unsigned count = 1 + bench.below(most);

  // A contiguous range now and then, which continues runs and merges them
  if (bench.chance(0.3)) {
    const unsigned base = bench.below(kLusPerLb - count + 1);
    std::vector<unsigned> positions(count);
    for (unsigned i = 0; i < count; ++i) positions[i] = base + i;
    return positions;
  }
  const unsigned spread = bench.chance(0.5) ? kLusPerLb : std::max(count, 16 + bench.below(200));
  const unsigned base = bench.below(kLusPerLb - spread + 1);
  std::vector<unsigned> positions;
  for (unsigned i = 0; i < count; ++i) positions.push_back(base + bench.below(spread));
  std::sort(positions.begin(), positions.end());
  positions.erase(std::unique(positions.begin(), positions.end()), positions.end());
  return positions;
}

// Where the model says a position is now
Location where(UpdateBench& bench, uint32_t lbn, unsigned p) {
  const auto& model = bench.lb(lbn);
  return model.state ? translate(*model.state, p) : Location{};
}

// Fills an LB in order through the engine, 16 groups of 64, optionally
// checking DRAM after each group
void fill_in_order(UpdateBench& bench, uint32_t lbn, uint64_t start, uint64_t next_pb, bool each = false) {
  uint64_t pb = pb_of(start);
  unsigned unit = unit_of(start);
  for (unsigned first = 0; first < kLusPerLb; first += 64) {
    std::vector<UpdLu> group;
    for (unsigned p = first; p < first + 64; ++p) {
      group.push_back(host(lbn, p, make_pua(pb, unit), 0));
      if (++unit == kLusPerLb) {
        unit = 0;
        pb = next_pb;
      }
    }
    bench.submit(group);
    if (each) {
      bench.wait_quiet();
      bench.check_dram();
    }
  }
}

// A varied set of preloaded descriptors, each LB recorded in the model
std::vector<uint32_t> preload_population(UpdateBench& bench, Preloads& preloads, uint32_t first_lbn,
                                         uint64_t seed) {
  Rng rng(seed);
  std::vector<uint32_t> lbns;
  uint32_t lbn = first_lbn;
  auto add = [&](const Built& built) {
    LbState state = built.state;
    state.lbn = lbn;
    bench.preload_state(lbn, preloads.take(), state);
    lbns.push_back(lbn++);
  };

  add(build_block_form(0, make_pua(0x123, 0), 0x124, 0xabc));
  add(build_block_form(0, make_pua(7, 1000), 9, 0x10));
  std::vector<unsigned> sizes(kLusPerLb);
  SizeModel model(rng.next(), 0.2);
  for (auto& size : sizes) size = model.next();
  add(build_compressed_block(0, make_pua(0x300, 700), 0x305, sizes, 5));
  for (unsigned i = 0; i < 3; ++i) {
    Flash flash(0x2000 + 0x40 * i, rng.next());
    SizeModel lu_sizes(rng.next(), 0.3);
    std::vector<unsigned> positions;
    const unsigned count = rng.range(20, 300);
    for (unsigned j = 0; j < count; ++j) positions.push_back(rng.below(kLusPerLb));
    Built built = build_overwritten(lbn, flash, lu_sizes, positions, 9, i == 0);
    add(built);
  }
  for (unsigned width = 2; width <= 6; width += 2) {
    Flash flash(0x2400 + 0x10 * width, rng.next());
    SizeModel lu_sizes(rng.next(), 1.0);
    add(build_overwritten(lbn, flash, lu_sizes, striped_positions(rng, width), 1, false));
  }
  {
    Flash flash(0x2800, rng.next());
    add(build_cut_pu(lbn, flash, rng, 3));
  }
  return lbns;
}

// Random host, GC and scrub groups over a set of LBs
void random_traffic(UpdateBench& bench, const std::vector<uint32_t>& lbns, unsigned groups, Writer& writer,
                    double relocations, bool scrub_too) {
  for (unsigned g = 0; g < groups; ++g) {
    const uint32_t lbn = lbns[bench.below(static_cast<unsigned>(lbns.size()))];
    const std::vector<unsigned> positions = random_positions(bench, 64);
    const std::vector<Location> placed = writer.place(positions.size());
    if (!bench.chance(relocations)) {
      bench.submit(host_group(lbn, positions, placed));
      continue;
    }

    // Relocations, with a stale source now and then; the model decides later
    // against the state the group meets
    const unsigned stream = scrub_too && bench.chance(0.2) ? kStreamScrub : kStreamGc;
    std::vector<UpdLu> group;
    for (size_t i = 0; i < positions.size(); ++i) {
      Location source = where(bench, lbn, positions[i]);
      if (bench.chance(0.2) || !source.mapped) {
        source = Location{true, make_pua(0x7000 + bench.below(16), bench.below(kLusPerLb)), bench.below(8)};
      }
      group.push_back(relocation(stream, lbn, positions[i], placed[i].pua, placed[i].slot, source));
    }
    if (stream == kStreamScrub) {
      // A scrub CAS against the entry in the directory; quiet first so it is known
      bench.wait_quiet();
      const uint32_t entry = bench.read_entry(lbn);
      const uint32_t recorded = bench.chance(0.7) ? entry : entry + 1;
      for (UpdLu& lu : group) lu.scrub_dir = recorded;
    }
    bench.submit(group);
  }
}

UpdateBench::Options base_options(uint64_t seed) {
  UpdateBench::Options options;
  options.seed = seed;
  options.dram.seed = seed;
  options.dram.read_latency_min = 20;
  options.dram.read_latency_max = 20;
  options.dram.write_latency_min = 20;
  options.dram.write_latency_max = 20;
  return options;
}

void pressure(UpdateBench::Options& options) {
  options.lu_valid = 0.6;
  options.commit_ready = 0.5;
  options.blk_ready = 0.4;
  options.excl_ready = 0.5;
  options.grant_delay_min = 1;
  options.grant_delay_max = 30;
  options.dram.read_latency_min = 10;
  options.dram.read_latency_max = 120;
  options.dram.write_latency_min = 10;
  options.dram.write_latency_max = 120;
  options.dram.ar_ready = 0.6;
  options.dram.aw_ready = 0.6;
  options.dram.w_ready = 0.7;
  options.dram.r_valid = 0.7;
  options.dram.b_valid = 0.7;
  options.timestamp_period = 3;
}

void mild(UpdateBench::Options& options) {
  options.commit_ready = 0.85;
  options.blk_ready = 0.85;
  options.excl_ready = 0.9;
  options.grant_delay_min = 1;
  options.grant_delay_max = 6;
  options.dram.read_latency_min = 20;
  options.dram.read_latency_max = 60;
}

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

using Test = std::function<void(UpdateBench&, const std::string&)>;

// Fully sequential fill: 16 groups of 64 from unit 0 end as the header alone
void test_seq_fill(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  fill_in_order(bench, 5, make_pua(0x123, 0), 0x124, true);
  fill_in_order(bench, 6, make_pua(7, 1000), 9, true);
  bench.wait_quiet();
  bench.check(bench.lb(5).words.size() == 4, "model: sequential fill is not 128 bits");
  bench.check(bench.lb(6).words.size() == 6, "model: straddling fill is not 24 bytes");
  bench.check_all();
}

// Preloaded forms of every kind, then host groups on each
void test_preload_forms(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  const std::vector<uint32_t> lbns = preload_population(bench, preloads, 40, 3);
  Writer writer(0x9000, 3);
  for (uint32_t lbn : lbns) {
    const std::vector<unsigned> positions = random_positions(bench, 64);
    bench.submit(host_group(lbn, positions, writer.place(positions.size())));
  }
  bench.wait_quiet();
  bench.check_all();
  random_traffic(bench, lbns, 60, writer, 0.0, false);
  bench.wait_quiet();
  bench.check_all();
}

// Preloaded descriptors read back intact through the cache and a flush
void test_preload_intact(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  preload_population(bench, preloads, 40, 5);
  bench.run(200);
  bench.check_all();
}

// Random groups against the model
void test_random(UpdateBench& bench, const std::string& name) {
  const bool heavy = name == "random_bp";
  bench.init_heap();
  Preloads preloads(bench);
  std::vector<uint32_t> lbns = preload_population(bench, preloads, 100, bench.options().seed);
  for (uint32_t lbn = 200; lbn < 208; ++lbn) lbns.push_back(lbn);  // no descriptor yet
  Writer writer(0xa000, bench.options().seed);
  const unsigned rounds = heavy ? 4 : 6;
  for (unsigned round = 0; round < rounds; ++round) {
    random_traffic(bench, lbns, 40, writer, 0.25, true);
    bench.wait_quiet();
    bench.check_blocks();
    bench.check_heap();
  }
  bench.check_dram();
  std::printf("  groups: %llu host, %llu GC, %llu scrub; relocations %llu applied, %llu stale; %llu scrub CAS failures\n",
              static_cast<unsigned long long>(bench.groups_by_stream[0]),
              static_cast<unsigned long long>(bench.groups_by_stream[1]),
              static_cast<unsigned long long>(bench.groups_by_stream[2]),
              static_cast<unsigned long long>(bench.relocations_applied),
              static_cast<unsigned long long>(bench.relocations_stale),
              static_cast<unsigned long long>(bench.cas_failures_expected));
  bench.check(bench.groups_by_stream[1] > 0 && bench.relocations_applied > 0 && bench.relocations_stale > 0,
              "random traffic missed GC relocations that apply or are stale");
}

// Offset sum exactly m: overwrites around the straddle keep bp1 in use
void test_straddle(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  LbState state = build_block_form(6, make_pua(7, 1000), 9, 0x10).state;
  bench.preload_state(6, preloads.take(), state);
  Writer writer(0xb000, 5);
  const std::vector<std::vector<unsigned>> cuts{{23}, {24}, {22, 25}, {1023}, {0}};
  for (const auto& positions : cuts) {
    bench.submit(host_group(6, positions, writer.place(positions.size())));
    bench.wait_quiet();
  }
  const Location mid = where(bench, 6, 30);
  bench.check(mid.pua == make_pua(9, 6), "model: p 30 should stay in PB 9 unit 6");
  bench.check_all();
}

// am with four runs of exactly 256 positions codes at k = 7 (tie with k = 6)
void test_runs_256(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  bench.preload_state(11, preloads.take(), build_block_form(11, make_pua(0x400, 0), 0x401, 1).state);
  uint64_t pb = 0x500;
  for (unsigned first : {256u, 768u}) {
    for (unsigned p = first; p < first + 256; p += 64) {
      std::vector<unsigned> positions;
      std::vector<Location> placed;
      for (unsigned i = 0; i < 64; ++i) {
        positions.push_back(p + i);
        placed.push_back(Location{true, make_pua(pb + (p + i) / 8, 0), 0});  // each LU its own PB run
      }
      bench.submit(host_group(11, positions, placed));
    }
  }
  bench.wait_quiet();
  const Parsed parsed = parse_descriptor(vector_reader(bench.lb(11).words));
  bench.check(parsed.stored[kMapAm] && ((parsed.map_header & 0xff) == 0x17),
              "model: am should code as 0x17, map header " + std::to_string(parsed.map_header));
  bench.check_all();
}

// cm0 of 1, 0, 1, 0, ... is smaller plain (fill with two LUs per PU), then an
// overwrite stores am beside it
void test_plain_smaller(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  for (unsigned first = 0; first < kLusPerLb; first += 64) {
    std::vector<UpdLu> group;
    for (unsigned p = first; p < first + 64; ++p) group.push_back(host(12, p, make_pua(0x600, p / 2), p % 2));
    bench.submit(group);
  }
  bench.wait_quiet();
  const Parsed parsed = parse_descriptor(vector_reader(bench.lb(12).words));
  bench.check(parsed.stored[kMapCm0] && parsed.width[kMapCm0] == 0, "model: cm0 should be plain");
  bench.check_all();
  bench.submit(host_group(12, {100, 101, 102}, {{true, make_pua(0x700, 0), 0}, {true, make_pua(0x700, 0), 1},
                                                {true, make_pua(0x700, 1), 0}}));
  bench.wait_quiet();
  bench.check_all();
}

// Block form changing between groups. A block-form group is followed by a
// fresh LB with two LUs per PU at positions 0 to 63, whose copy stores cm0 as
// all ones beside a cm1 full of zeros (block form takes cm0 from cm1).
void test_form_change(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  fill_in_order(bench, 5, make_pua(0x123, 0), 0x124);
  bench.wait_quiet();
  bench.check(bench.lb(5).words.size() == 4, "model: LB 5 is not in block form");

  std::vector<UpdLu> group;
  for (unsigned p = 0; p < 64; ++p) group.push_back(host(6, p, make_pua(0x610, p / 2), p % 2));
  bench.submit(group);
  bench.wait_quiet();
  const Parsed parsed = parse_descriptor(vector_reader(bench.lb(6).words));
  bench.check(parsed.stored[kMapCm0] && parsed.stored[kMapCm1], "model: LB 6 should store cm0 and cm1");
  bench.check_all();

  // Back to block form, with cm0 of 1, 0, 1, 0, ... over positions 0 to 127
  // only. The group before the last one leaves a copy that is not block form.
  unsigned unit = 0;
  for (unsigned first = 0; first < kLusPerLb; first += 64) {
    std::vector<UpdLu> fill;
    for (unsigned p = first; p < first + 64; ++p) {
      fill.push_back(host(7, p, make_pua(0x620, unit), p < 128 ? p % 2 : 0));
      if (p >= 128 || p % 2) ++unit;
    }
    bench.submit(fill);
  }
  bench.wait_quiet();
  const Parsed block = parse_descriptor(vector_reader(bench.lb(7).words));
  bench.check(block.stored[kMapCm0] && !block.stored[kMapAm] && block.width[kMapCm0] != 0,
              "model: LB 7 should be block form with a run-length cm0");
  bench.check_all();
}

// Ties between run-length widths: larger width wins; the model finds striped
// overwrites whose am ties between two widths
void test_tie_rule(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  Rng rng(bench.options().seed + 40);
  unsigned found = 0;
  for (unsigned attempt = 0; attempt < 5000 && found < 3; ++attempt) {
    // Alternating runs of random length around one scale
    const unsigned scale = 1u << (1 + rng.below(8));
    std::vector<unsigned> positions;
    Map am(true);
    bool block = rng.chance(0.5);
    for (unsigned p = 0; p < kLusPerLb;) {
      const unsigned length = std::min(kLusPerLb - p, 1 + rng.below(scale));
      for (unsigned i = 0; i < length && !block; ++i) {
        positions.push_back(p + i);
        am.set(p + i, false);
      }
      p += length;
      block = !block;
    }
    if (positions.empty() || positions.size() > 640) continue;
    const MapCode code = encode_map(am);
    bool tie = false;
    for (unsigned k = 1; k < code.width && code.width != 0; ++k) tie = tie || rle_words(am, k) == code.words.size();
    if (!tie) continue;
    const uint32_t lbn = 20 + found++;
    bench.preload_state(lbn, preloads.take(), build_block_form(lbn, make_pua(0x800 + lbn, 0), 0x900 + lbn, 2).state);
    for (size_t first = 0; first < positions.size(); first += 64) {
      std::vector<unsigned> part(positions.begin() + first,
                                 positions.begin() + std::min(positions.size(), first + 64));
      std::vector<Location> placed;
      for (unsigned p : part) placed.push_back(Location{true, make_pua(0xc00 + lbn, p), 0});
      bench.submit(host_group(lbn, part, placed));
    }
  }
  bench.check(found > 0, "no tie found to test");
  bench.wait_quiet();
  bench.check_all();

  // Stripes of four: am codes smallest at width 1 (24 words against 32)
  const uint32_t lbn = 29;
  bench.preload_state(lbn, preloads.take(), build_block_form(lbn, make_pua(0xd00, 0), 0xd01, 2).state);
  std::vector<unsigned> stripes;
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    if ((p / 4) % 2 == 1) stripes.push_back(p);
  }
  for (size_t first = 0; first < stripes.size(); first += 64) {
    std::vector<unsigned> part(stripes.begin() + first, stripes.begin() + first + 64);
    std::vector<Location> placed;
    for (unsigned p : part) placed.push_back(Location{true, make_pua(0xe00, p), 0});
    bench.submit(host_group(lbn, part, placed));
  }
  bench.wait_quiet();
  const Parsed parsed = parse_descriptor(vector_reader(bench.lb(lbn).words));
  bench.check(parsed.stored[kMapAm] && parsed.width[kMapAm] == 1, "model: stripes of four should code am at width 1");
  bench.check_all();
}

// DR1: LPNs 10..12 share PU P at slots 0..2; overwriting 11 leaves 12 at slot 2
void test_cut_pu(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  const uint64_t pu = make_pua(0x55, 17);
  bench.submit(host_group(9, {10, 11, 12}, {{true, pu, 0}, {true, pu, 1}, {true, pu, 2}}));
  bench.submit(host_group(9, {11}, {{true, make_pua(0x60, 0), 0}}));
  bench.wait_quiet();
  const Location twelve = where(bench, 9, 12);
  bench.check(twelve.mapped && twelve.pua == pu && twelve.slot == 2, "model: 12 must resolve to P slot 2");
  bench.check_all();

  // The same cut on a preloaded, fully written LB
  Preloads preloads(bench);
  Rng rng(7);
  Flash flash(0x5000, rng.next());
  Built built = build_cut_pu(30, flash, rng, 3);
  bench.preload_state(30, preloads.take(), built.state);
  Writer writer(0x5800, 9);
  for (unsigned i = 0; i < 6; ++i) {
    const std::vector<unsigned> positions = random_positions(bench, 12);
    bench.submit(host_group(30, positions, writer.place(positions.size())));
  }
  bench.wait_quiet();
  bench.check_all();
}

// DR2: 16 and 32 B descriptors sharing lines, one of them committed
void test_neighbours(UpdateBench& bench, const std::string&) {
  bench.init_heap();

  // Preloaded neighbours: four 16 B descriptors in one line, two 32 B in the next
  Preloads preloads(bench);
  const uint32_t line_granule = preloads.take();
  for (unsigned i = 0; i < 4; ++i) {
    const uint32_t lbn = 60 + i;
    bench.preload_state(lbn, line_granule + i, build_block_form(lbn, make_pua(0x1100 + i, 0), 0x1200 + i, i).state);
  }
  for (unsigned i = 0; i < 2; ++i) {
    const uint32_t lbn = 64 + i;
    bench.preload_state(lbn, line_granule + 4 + 2 * i,
                        build_block_form(lbn, make_pua(0x1300 + i, 500), 0x1400 + i, i).state);
  }
  bench.submit(host_group(61, {5}, {{true, make_pua(0x1500, 0), 0}}));
  bench.submit(host_group(65, {700}, {{true, make_pua(0x1500, 1), 0}}));
  bench.wait_quiet();
  bench.check_all();

  // New 16 B copies allocated back to back: interleaved in-order fills
  std::vector<std::vector<UpdLu>> fills(12);
  for (unsigned first = 0; first < kLusPerLb; first += 64) {
    for (unsigned i = 0; i < fills.size(); ++i) {
      std::vector<UpdLu> group;
      for (unsigned p = first; p < first + 64; ++p) group.push_back(host(70 + i, p, make_pua(0x1600 + i, p), 0));
      bench.submit(group);
    }
  }
  bench.wait_quiet();
  bench.check_all();
  for (unsigned i = 0; i < 12; i += 3) {
    bench.submit(host_group(70 + i, {1000}, {{true, make_pua(0x1700 + i, 0), 0}}));
  }
  bench.wait_quiet();
  bench.check_all();
}

// Outgrowing into the 8 KiB class: every LU its own run, plain maps
void test_outgrow(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Rng rng(bench.options().seed);
  for (unsigned first = 0; first < kLusPerLb; first += 64) {
    std::vector<UpdLu> group;
    for (unsigned p = first; p < first + 64; ++p) {
      group.push_back(host(13, p, make_pua(0x2000 + 2 * p + (p & 1), rng.below(kLusPerLb)), 1 + (p % 7)));
    }
    bench.submit(group);
    bench.wait_quiet();
  }
  bench.check(words_class(bench.lb(13).words) == 9, "model: worst case should reach class 9");
  bench.check_all();
  std::vector<UpdLu> group;
  for (unsigned p = 0; p < 64; ++p) group.push_back(host(13, p * 16, make_pua(0x3000, p), 0));
  bench.submit(group);
  bench.wait_quiet();
  bench.check_all();
}

// Scrub CAS: a stale recorded entry fails, the right one applies, and the
// entry it replaced is stale for the next scrub group
void test_cas_fail(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  Rng rng(3);
  Flash flash(0x2000, rng.next());
  SizeModel sizes(rng.next(), 0.5);
  std::vector<unsigned> positions;
  for (unsigned i = 0; i < 200; ++i) positions.push_back(rng.below(kLusPerLb));
  const Built built = build_overwritten(14, flash, sizes, positions, 2, false);
  bench.preload_state(14, preloads.take(), built.state);
  const uint32_t entry = bench.read_entry(14);

  unsigned unit = 0;
  for (const uint32_t recorded : {entry + 512, entry, entry}) {
    std::vector<UpdLu> group;
    for (unsigned p = 128; p < 192; ++p) {
      group.push_back(relocation(kStreamScrub, 14, p, make_pua(0x4100, unit++), 0, where(bench, 14, p), recorded));
    }
    bench.submit(group);
    bench.wait_quiet();
    bench.check_all();
  }
  bench.check(bench.cas_seen >= 1, "no directory CAS seen");
}

// Scrub groups with scrub_dir 0: no directory check, a per-LU source check, and
// a CAS against the entry just read. Two groups in a row, so the second meets
// the entry that the first one's commit wrote.
void test_scrub_zero_dir(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  Rng rng(5);
  Flash flash(0x2400, rng.next());
  SizeModel sizes(rng.next(), 0.5);
  std::vector<unsigned> positions;
  for (unsigned i = 0; i < 300; ++i) positions.push_back(rng.below(kLusPerLb));
  const Built built = build_overwritten(16, flash, sizes, positions, 2, false);
  bench.preload_state(16, preloads.take(), built.state);
  bench.check(bench.read_entry(16) != 0, "preloaded LB has no directory entry");

  unsigned unit = 0;
  for (unsigned first : {256u, 320u}) {
    const uint32_t entry_before = bench.read_entry(16);
    const uint64_t applied_before = bench.relocations_applied;
    const uint64_t stale_before = bench.relocations_stale;
    std::vector<UpdLu> group;
    for (unsigned p = first; p < first + 64; ++p) {
      // Every third LU names a source it no longer resolves to
      Location source = where(bench, 16, p);
      if (p % 3 == 0) source = Location{true, make_pua(0x2300, p), 1};
      group.push_back(relocation(kStreamScrub, 16, p, make_pua(0x4600, unit++), 0, source));
    }
    bench.submit(group);
    bench.wait_quiet();
    bench.check_all();
    bench.check(bench.read_entry(16) != entry_before, "scrub group with scrub_dir 0 did not commit");
    bench.check(bench.relocations_applied > applied_before, "model: no scrub LU applied");
    bench.check(bench.relocations_stale > stale_before, "model: no scrub LU stale");
  }
  bench.check(bench.cas_failures_expected == 0, "model: a scrub group with scrub_dir 0 was judged by its entry");
}

// GC relocation whose source a host write replaced first
void test_gc_stale(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  fill_in_order(bench, 15, make_pua(0x4200, 0), 0x4201);
  bench.wait_quiet();
  std::vector<UpdLu> gc;
  std::vector<unsigned> positions;
  for (unsigned p = 100; p < 140; ++p) {
    positions.push_back(p);
    gc.push_back(relocation(kStreamGc, 15, p, make_pua(0x4300, p - 100), 0, where(bench, 15, p)));
  }
  bench.submit(host_group(15, {105, 120, 121, 139}, {{true, make_pua(0x4400, 0), 0}, {true, make_pua(0x4400, 1), 0},
                                                     {true, make_pua(0x4400, 1), 1}, {true, make_pua(0x4400, 2), 0}}));
  bench.submit(gc);
  bench.wait_quiet();
  bench.check(where(bench, 15, 120).pua == make_pua(0x4400, 1), "model: host write must survive the GC group");
  bench.check(where(bench, 15, 110).pua == make_pua(0x4300, 10), "model: GC copy must apply");
  bench.check_all();

  // A group none of whose relocations apply
  std::vector<UpdLu> stale;
  for (unsigned p = 200; p < 210; ++p) {
    stale.push_back(relocation(kStreamGc, 15, p, make_pua(0x4500, p), 0, Location{true, make_pua(0x4200, p), 3}));
  }
  bench.submit(stale);
  bench.wait_quiet();
  bench.check_all();
}

// Heap exhausted on a small heap: RspErrHeap and the old mapping kept
void test_heap_full(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  bench.allowed_errors = {kRspErrHeap};
  Writer writer(0x5000, 4);
  for (uint32_t lbn = 0; lbn < 64; ++lbn) {
    for (unsigned g = 0; g < 3; ++g) {
      const std::vector<unsigned> positions = random_positions(bench, 64);
      bench.submit(host_group(lbn, positions, writer.place(positions.size())));
      bench.wait_quiet();
    }
  }
  bench.check(bench.alloc_failures > 0, "the heap was never exhausted");
  bench.check(bench.alloc_count > bench.alloc_failures, "the heap refused every allocation");
  bench.check(bench.error_commits > 0, "no group answered RspErrHeap");
  bench.check_all();
  std::printf("  %llu allocations, %llu refused, %llu of %llu commits answered RspErrHeap\n",
              static_cast<unsigned long long>(bench.alloc_count), static_cast<unsigned long long>(bench.alloc_failures),
              static_cast<unsigned long long>(bench.error_commits), static_cast<unsigned long long>(bench.commits_seen));
}

// Corrupt old descriptors: RspErrDesc and nothing written
void test_corrupt(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  Rng rng(31);
  Writer writer(0x6000, 6);
  const std::vector<Corruption> kinds{Corruption::kLbnMismatch, Corruption::kSizeClass, Corruption::kRunsShort,
                                      Corruption::kRunsLong, Corruption::kBadMapByteWidth,
                                      Corruption::kBadMapByteLength, Corruption::kSmWithoutAm};
  uint32_t lbn = 80;
  for (Corruption kind : kinds) {
    bench.preload_raw(lbn, preloads.take(), build_corrupt(lbn, kind, rng));
    const std::vector<unsigned> positions = random_positions(bench, 20);
    bench.submit(host_group(lbn, positions, writer.place(positions.size())));
    bench.wait_quiet();
    ++lbn;
  }
  bench.check_all();
}

// AXI read errors and double-bit ECC errors on lines the group reads
void test_mem_errors(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  Writer writer(0x6800, 8);
  std::vector<uint32_t> lbns;
  for (uint32_t lbn = 90; lbn < 96; ++lbn) {
    Flash flash(0x2000 + 0x10 * lbn, lbn);
    SizeModel sizes(lbn, 0.3);
    std::vector<unsigned> positions;
    for (unsigned i = 0; i < 100; ++i) positions.push_back((i * 37 + lbn) % kLusPerLb);
    bench.preload_state(lbn, preloads.take(), build_overwritten(lbn, flash, sizes, positions, 4, false).state);
    lbns.push_back(lbn);
  }
  bench.allowed_errors = {kRspErrMem};
  unsigned injected = 0;
  for (unsigned round = 0; round < 12; ++round) {
    const uint32_t lbn = lbns[round % lbns.size()];
    bench.drop_cache();
    const uint32_t entry = bench.dram().read_word(bench.dir_addr(lbn));
    const uint64_t desc = bench.desc_addr(entry);
    const unsigned lines = static_cast<unsigned>((bench.lb(lbn).words.size() * 4 + (desc % 64) + 63) / 64);
    const uint64_t target = round % 3 == 0 ? bench.dir_addr(lbn) : desc + 64 * bench.below(lines);
    const uint64_t before = bench.error_commits;
    bench.error_lbns = {lbn};
    if (round % 2 == 0) {
      bench.dram().inject_error(target, round % 4 == 0 ? AxiDram::kSlvErr : AxiDram::kDecErr, AxiDram::kRead, 1);
    } else {
      // Bring the line in, then break two bits of it
      const BenchRsp warm = bench.cache_op(kRead, target / 64);
      bench.check(warm.status == kCacheOk, "warming read failed");
      bench.check(bench.flip(target / 64, bench.below(512)) && bench.flip(target / 64, 512 + bench.below(11)),
                  "line to break is not in the cache");
    }
    ++injected;
    const std::vector<unsigned> positions = random_positions(bench, 30);
    bench.submit(host_group(lbn, positions, writer.place(positions.size())));
    bench.wait_quiet();
    bench.check(bench.error_commits > before, "group reading a broken line (" + std::to_string(target) +
                                                  ") did not answer RspErrMem");
    bench.dram().clear_injected_errors();
  }
  bench.allowed_errors.clear();
  bench.error_lbns.clear();

  // Groups after the errors work as before
  for (uint32_t lbn : lbns) {
    const std::vector<unsigned> positions = random_positions(bench, 30);
    bench.submit(host_group(lbn, positions, writer.place(positions.size())));
  }
  bench.wait_quiet();
  bench.check_all();
  std::printf("  %u errors injected, %llu error commits\n", injected,
              static_cast<unsigned long long>(bench.error_commits));
}

// Errors on the last lines of large descriptors. The ppa lines go on arriving
// while the walk, the canonical form, the sizing, the allocation and the writer
// run, so an error there must end each of those steps cleanly.
void test_late_line_error(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  Rng rng(bench.options().seed);
  std::vector<uint32_t> lbns;
  for (unsigned set = 0; set < 3; ++set) {
    const uint32_t first = 700 + 4 * set;
    const std::vector<Built> trace = build_mixed_trace(first, 4, 0.35, rng.next(), 0x3000 + 0x100 * set);
    for (unsigned lb = 0; lb < 4; ++lb) {
      bench.preload_state(first + lb, preloads.take(), trace[lb].state);
      lbns.push_back(first + lb);
    }
  }
  Writer writer(0x7000, 9);
  bench.allowed_errors = {kRspErrMem};
  constexpr unsigned kRounds = 48;
  for (unsigned round = 0; round < kRounds; ++round) {
    const uint32_t lbn = lbns[round % lbns.size()];
    const uint32_t entry = bench.read_entry(lbn);
    const uint64_t desc = bench.desc_addr(entry);
    const unsigned lines = static_cast<unsigned>((bench.lb(lbn).words.size() * 4 + (desc % 64) + 63) / 64);
    const uint64_t target = desc / 64 * 64 + 64 * (lines - 1 - bench.below(std::min(lines, 4u)));
    const uint64_t before = bench.error_commits;
    bench.error_lbns = {lbn};
    if (round % 2 == 0) {
      // Every line from DRAM, the broken one among the last
      bench.drop_cache();
      bench.dram().inject_error(target, AxiDram::kSlvErr, AxiDram::kRead, 1);
    } else {
      // Every line cached, two bits of one of the last broken
      for (uint64_t line = desc / 64; line < desc / 64 + lines; ++line) bench.cache_op(kRead, line);
      bench.check(bench.flip(target / 64, bench.below(512)) && bench.flip(target / 64, 512 + bench.below(11)),
                  "line to break is not in the cache");
    }

    // Early positions translate from the first ppa entries, so the walk is done
    // long before the last line
    bench.submit(host_group(lbn, {bench.below(24)}, writer.place(1)));
    bench.wait_quiet();
    bench.check(bench.error_commits > before, "group reading a broken line (" + std::to_string(target) +
                                                  ") did not answer RspErrMem");
    bench.dram().clear_injected_errors();
  }
  bench.allowed_errors.clear();
  bench.error_lbns.clear();

  // Where the errors met the group: the walk, the steps after it and the writer
  constexpr unsigned kWalk = 6, kFinal = 7, kSize = 8, kAllocReq = 9, kAllocWait = 10, kEmit = 11,
                     kAllocGot = 20;
  const auto& at = bench.rsp_err_states;
  const uint64_t between = at[kFinal] + at[kSize] + at[kAllocReq] + at[kAllocWait] + at[kAllocGot];
  std::printf("  errors met in the walk %llu, after it %llu, in the writer %llu, elsewhere %llu\n",
              static_cast<unsigned long long>(at[kWalk]), static_cast<unsigned long long>(between),
              static_cast<unsigned long long>(at[kEmit]),
              static_cast<unsigned long long>(kRounds - at[kWalk] - between - at[kEmit]));
  bench.check(at[kEmit] > 0, "no error met the writer");
  bench.check(between > 0, "no error met the steps between the walk and the writer");

  // Groups after the errors work as before
  for (uint32_t lbn : lbns) bench.submit(host_group(lbn, {bench.below(kLusPerLb)}, writer.place(1)));
  bench.wait_quiet();
  bench.check_all();
}

// Random host groups with one-shot AXI read errors on lines they read. Each
// LB gets at most one group per round, so that a failed group can be taken
// back in the model.
void test_random_errors(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  std::vector<uint32_t> lbns = preload_population(bench, preloads, 100, bench.options().seed);
  for (uint32_t lbn = 200; lbn < 204; ++lbn) lbns.push_back(lbn);
  Writer writer(0xc000, bench.options().seed);
  bench.allowed_errors = {kRspErrMem};
  for (unsigned round = 0; round < 8; ++round) {
    bench.drop_cache();
    std::vector<uint32_t> chosen = lbns;
    for (size_t i = chosen.size() - 1; i > 0; --i) std::swap(chosen[i], chosen[bench.below(static_cast<unsigned>(i + 1))]);
    chosen.resize(6);
    bench.error_lbns.clear();
    for (uint32_t lbn : chosen) {
      if (!bench.chance(0.5)) continue;
      const uint32_t entry = bench.dram().read_word(bench.dir_addr(lbn));
      uint64_t target = bench.dir_addr(lbn);
      if (entry != 0 && bench.chance(0.7)) {
        const uint64_t desc = bench.desc_addr(entry);
        const unsigned lines = static_cast<unsigned>((bench.lb(lbn).words.size() * 4 + (desc % 64) + 63) / 64);
        target = desc + 64 * bench.below(lines);
        bench.error_lbns.insert(lbn);
      } else {
        // Every LB whose entry shares the directory line may meet the error
        for (uint32_t other : chosen) {
          if (bench.dir_addr(other) / 64 == target / 64) bench.error_lbns.insert(other);
        }
      }
      bench.dram().inject_error(target, bench.chance(0.5) ? AxiDram::kSlvErr : AxiDram::kDecErr, AxiDram::kRead, 1);
    }
    if (bench.error_lbns.empty()) bench.error_lbns.insert(~0u);
    for (uint32_t lbn : chosen) {
      const std::vector<unsigned> positions = random_positions(bench, 64);
      bench.submit(host_group(lbn, positions, writer.place(positions.size())));
    }
    bench.wait_quiet();
    bench.dram().clear_injected_errors();
    bench.error_lbns.clear();
    bench.check_blocks();
    bench.check_heap();
  }
  bench.check(bench.error_commits > 0, "no group answered RspErrMem");
  bench.check_dram();
  std::printf("  %llu of %llu commits answered RspErrMem\n", static_cast<unsigned long long>(bench.error_commits),
              static_cast<unsigned long long>(bench.commits_seen));
}

// Reset in mid-group, with snapshots flushed to DRAM at random times
void test_reset(UpdateBench& bench, const std::string&) {
  for (unsigned round = 0; round < 6; ++round) {
    bench.init_heap();
    Writer writer(0x8000 + 0x100 * round, round + 1);
    std::vector<uint32_t> lbns;
    for (uint32_t lbn = 0; lbn < 6; ++lbn) lbns.push_back(lbn * 17 + round);
    random_traffic(bench, lbns, 30, writer, 0.0, false);
    const uint64_t stop = bench.now() + 200 + bench.below(6000);
    while (bench.now() < stop && !bench.quiet()) {
      bench.run(50 + bench.below(300));
      if (bench.chance(0.5)) bench.cache_op(kFlushAll, 0);
    }
    bench.reset_and_check(3 + bench.below(10));

    // Work goes on after the reset
    bench.init_heap();
    random_traffic(bench, lbns, 10, writer, 0.0, false);
    bench.wait_quiet();
    bench.check_all();
    bench.reset_and_check(4);
  }
}

// Where the cycles of a group go, per sequencer state, averaged over its groups.
// Idle is counted up to the quiet point after each group.
void print_phases(const UpdateBench& bench, const char* what, unsigned groups) {
  static const char* const states[] = {
      "Idle",     "Take",  "Lock",      "DirReq", "DirWait", "Fetch",  "Walk",     "Final",
      "Size",     "AllocReq", "AllocWait", "Emit", "WriteWait", "CasReq", "CasWait", "Free",
      "Release",  "Finish", "DirCheck",  "DirGo",  "AllocGot", "AllocFail", "Drain"};
  static const char* const decoder[] = {"Idle", "Hdr", "Bp1", "MapHdr", "Map", "Skip", "Ppa", "Done"};
  static const char* const writer[] = {"Idle", "Hdr", "Bp1", "MapHdr", "Map", "MapPad", "Op", "Pad", "Flush", "Done"};
  constexpr unsigned kNamed = sizeof(states) / sizeof(states[0]);
  uint64_t cycles = 0;
  uint64_t enabled = 0;
  uint64_t cache = 0;
  std::printf("phases: %s, per group: state, cycles, engine enabled, cache enabled\n", what);
  for (unsigned key = 0; key < UpdateBench::kStates; ++key) {
    if (bench.phase_cycles[key] == 0) continue;
    const unsigned state = key / 16;
    const unsigned inner = key % 16;
    std::string name = state < kNamed ? states[state] : "?";
    if (state == 5) name += std::string(".") + (inner < 8 ? decoder[inner] : "?");
    if (state == 11) name += std::string(".") + (inner < 10 ? writer[inner] : "?");
    const double scale = 1.0 / groups;
    std::printf("phases:   %-16s %7.1f %7.1f %7.1f\n", name.c_str(), scale * bench.phase_cycles[key],
                scale * bench.phase_enabled[key], scale * bench.phase_cache_enabled[key]);
    if (state != 0) {
      cycles += bench.phase_cycles[key];
      enabled += bench.phase_enabled[key];
      cache += bench.phase_cache_enabled[key];
    }
  }
  std::printf("phases:   %-16s %7.1f %7.1f %7.1f\n", "not Idle", static_cast<double>(cycles) / groups,
              static_cast<double>(enabled) / groups, static_cast<double>(cache) / groups);
}

// Cycles per group, unloaded environment, each group on its own LB whose
// directory entry and descriptor lines are already cached
void test_perf(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  Preloads preloads(bench);
  Rng rng(5);
  constexpr unsigned kCount = 16;

  auto warm = [&](uint32_t lbn) {
    const uint32_t entry = bench.read_entry(lbn);
    const uint64_t first = bench.desc_addr(entry) / 64;
    const uint64_t last = (bench.desc_addr(entry) + 4 * bench.lb(lbn).words.size() - 1) / 64;
    for (uint64_t line = first; line <= last; ++line) bench.cache_op(kRead, line);
  };
  auto time_group = [&](const std::vector<UpdLu>& group) {
    bench.submit(group);
    const size_t index = bench.groups_submitted() - 1;
    bench.wait_quiet();
    const auto& timing = bench.timings.at(index);
    return std::max(timing.released, timing.last_commit) - timing.first_lu + 1;
  };

  std::vector<uint32_t> block_lbns;
  std::vector<uint32_t> page_lbns;
  for (unsigned i = 0; i < 2 * kCount; ++i) {
    const uint32_t lbn = 300 + i;
    bench.preload_state(lbn, preloads.take(), build_block_form(lbn, make_pua(0x9100 + i, 0), 0x9180 + i, 1).state);
    block_lbns.push_back(lbn);
  }
  for (unsigned i = 0; i < kCount; ++i) {
    const uint32_t lbn = 400 + i;
    Flash flash(0x9200 + 0x20 * i, rng.next());
    SizeModel sizes(rng.next(), 0.3);
    std::vector<unsigned> positions;
    for (unsigned j = 0; j < 1500; ++j) positions.push_back(rng.below(kLusPerLb));
    bench.preload_state(lbn, preloads.take(), build_overwritten(lbn, flash, sizes, positions, 1, true).state);
    page_lbns.push_back(lbn);
  }

  // LBs of the mixed trace, four at a time as on the top level's small drive.
  // The trace overwrites a quarter of the LUs, and the top level's saturated
  // run about a tenth more before its light load.
  constexpr double kMixedFraction = 0.35;
  std::vector<uint32_t> mixed_lbns;
  for (unsigned set = 0; set < kCount / 4; ++set) {
    const uint32_t first = 500 + 4 * set;
    const std::vector<Built> trace = build_mixed_trace(first, 4, kMixedFraction, rng.next(), 0x9800 + 0x100 * set);
    for (unsigned lb = 0; lb < 4; ++lb) {
      bench.preload_state(first + lb, preloads.take(), trace[lb].state);
      mixed_lbns.push_back(first + lb);
    }
  }

  Writer writer(0x9600, 2);
  uint64_t one = 0;
  uint64_t seq = 0;
  uint64_t page = 0;
  for (unsigned i = 0; i < kCount; ++i) {
    warm(block_lbns[i]);
    one += time_group(host_group(block_lbns[i], {rng.below(kLusPerLb)}, writer.place(1)));
  }
  for (unsigned i = 0; i < kCount; ++i) {
    const uint32_t lbn = block_lbns[kCount + i];
    warm(lbn);
    const unsigned base = 64 * rng.below(16);
    std::vector<UpdLu> group;
    for (unsigned p = base; p < base + 64; ++p) group.push_back(host(lbn, p, make_pua(0x9700 + i, p), 0));
    seq += time_group(group);
  }
  bench.clear_phases();
  for (unsigned i = 0; i < kCount; ++i) {
    warm(page_lbns[i]);
    bench.phase_count = true;
    page += time_group(host_group(page_lbns[i], {rng.below(kLusPerLb)}, writer.place(1)));
    bench.phase_count = false;
  }
  print_phases(bench, "one random LU into a cached page-mapped descriptor", kCount);
  uint64_t mixed = 0;
  uint64_t mixed_bits = 0;
  bench.clear_phases();
  for (unsigned i = 0; i < kCount; ++i) {
    warm(mixed_lbns[i]);
    mixed_bits += 32 * bench.lb(mixed_lbns[i]).words.size();
    bench.phase_count = true;
    mixed += time_group(host_group(mixed_lbns[i], {rng.below(kLusPerLb)}, writer.place(1)));
    bench.phase_count = false;
  }
  print_phases(bench, "one random LU into a cached mixed-trace descriptor", kCount);

  // Back to back: single-LU groups over the cached LBs
  const uint64_t start = bench.now();
  for (unsigned i = 0; i < 64; ++i) {
    bench.submit(host_group(block_lbns[i % block_lbns.size()], {rng.below(kLusPerLb)}, writer.place(1)));
  }
  bench.wait_quiet();
  const double streamed = static_cast<double>(bench.now() - start) / 64;

  std::printf("perf: one LU into a cached block-form descriptor: %.1f cycles per group\n",
              static_cast<double>(one) / kCount);
  std::printf("perf: 64 sequential LUs into a cached block-form descriptor: %.1f cycles per group\n",
              static_cast<double>(seq) / kCount);
  std::printf("perf: one random LU into a cached page-mapped descriptor: %.1f cycles per group\n",
              static_cast<double>(page) / kCount);
  std::printf("perf: one random LU into a cached mixed-trace descriptor (%.0f bits): %.1f cycles per group\n",
              static_cast<double>(mixed_bits) / kCount, static_cast<double>(mixed) / kCount);
  std::printf("perf: back-to-back single-LU groups: %.1f cycles per group\n", streamed);
  bench.check_all();
}

// Clock enable while nothing is to be done
void test_idle(UpdateBench& bench, const std::string&) {
  bench.init_heap();
  fill_in_order(bench, 2, make_pua(0x9900, 0), 0x9901);
  bench.wait_quiet();

  // The heap may refill its head caches after the traffic; then all is idle
  bench.run_until([&] { return bench.heap_idle(); }, 50000);
  bench.run(20);
  const uint64_t enabled = bench.update_enable_cycles;
  const uint64_t heap_enabled = bench.heap_enable_cycles;
  bench.run(2000);
  bench.check(bench.update_enable_cycles == enabled,
              "update engine enabled on " + std::to_string(bench.update_enable_cycles - enabled) +
                  " of 2,000 idle cycles");
  bench.check(bench.heap_enable_cycles == heap_enabled,
              "heap enabled on " + std::to_string(bench.heap_enable_cycles - heap_enabled) + " of 2,000 idle cycles");

  // 5% load: one single-LU group every 20 groups' time
  const uint64_t start_cycles = bench.measured_cycles;
  const uint64_t start_enable = bench.update_enable_cycles;
  Writer writer(0x9a00, 1);
  for (unsigned i = 0; i < 20; ++i) {
    bench.submit(host_group(2, {bench.below(kLusPerLb)}, writer.place(1)));
    bench.run(1000);
  }
  bench.wait_quiet();
  const double share = static_cast<double>(bench.update_enable_cycles - start_enable) /
                       static_cast<double>(bench.measured_cycles - start_cycles);
  std::printf("power: update engine enabled on %.1f%% of cycles at one group per 1,000 cycles\n", 100 * share);
  bench.check_all();
}

const std::map<std::string, std::pair<Test, std::function<void(UpdateBench::Options&)>>>& tests() {
  static const std::map<std::string, std::pair<Test, std::function<void(UpdateBench::Options&)>>> table{
      {"seq_fill", {test_seq_fill, nullptr}},
      {"preload_intact", {test_preload_intact, nullptr}},
      {"preload_forms", {test_preload_forms, nullptr}},
      {"random", {test_random, mild}},
      {"random_bp", {test_random, pressure}},
      {"random_errors", {test_random_errors, pressure}},
      {"block_tail", {test_random, [](UpdateBench::Options& options) { options.whole_block_tail = true; }}},
      {"straddle", {test_straddle, nullptr}},
      {"runs_256", {test_runs_256, nullptr}},
      {"plain_smaller", {test_plain_smaller, nullptr}},
      {"tie_rule", {test_tie_rule, nullptr}},
      {"form_change", {test_form_change, nullptr}},
      {"cut_pu", {test_cut_pu, nullptr}},
      {"neighbours", {test_neighbours, nullptr}},
      {"outgrow", {test_outgrow, nullptr}},
      {"cas_fail", {test_cas_fail, nullptr}},
      {"scrub_zero_dir", {test_scrub_zero_dir, nullptr}},
      {"gc_stale", {test_gc_stale, nullptr}},
      {"heap_full", {test_heap_full, [](UpdateBench::Options& options) { options.heap_size = 0x8000; }}},
      {"corrupt", {test_corrupt, nullptr}},
      {"mem_errors", {test_mem_errors, nullptr}},
      {"late_line_error", {test_late_line_error, nullptr}},
      {"reset", {test_reset, pressure}},
      {"perf", {test_perf, nullptr}},
      {"idle", {test_idle, nullptr}},
  };
  return table;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::printf("usage: %s TEST [SEED]\n", argv[0]);
    return 2;
  }
  const std::string name = argv[1];
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  auto found = tests().find(name);
  if (found == tests().end()) {
    std::printf("FAIL %s: no such test\n", name.c_str());
    return 1;
  }
  UpdateBench::Options options = base_options(seed);
  if (found->second.second) found->second.second(options);
  int status = 1;
  try {
    UpdateBench bench(name, options, argc, argv);
    try {
      found->second.first(bench, name);
    } catch (const BenchAbort&) {
    } catch (const std::exception& error) {
      bench.fail(std::string("exception: ") + error.what());
    }
    status = bench.finish();
  } catch (const BenchAbort&) {
    std::printf("FAIL %s: bench could not start\n", name.c_str());
  }
  return status;
}
