// Self-test of the reference model against the worked examples of the
// descriptor specification, and random round trips
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "heap_image.h"
#include "population.h"
#include "thb_ref.h"

using namespace thb::ref;

namespace {

int failures = 0;

void check(bool condition, const std::string& what) {
  if (!condition) {
    ++failures;
    std::printf("  mismatch: %s\n", what.c_str());
  }
}

void check_words(const std::vector<uint32_t>& got, const std::string& want,
                 const std::string& what) {
  const std::string text = to_hex(got);
  check(text == want, what + ": got " + text + ", want " + want);
}

void check_location(const Lookup& lookup, uint64_t pb, unsigned unit, unsigned slot,
                    const std::string& what) {
  check(lookup.status == Status::kOk && lookup.pua == make_pua(pb, unit) && lookup.slot == slot,
        what + ": got " + status_name(lookup.status) + " " + std::to_string(pb_of(lookup.pua)) +
            ":" + std::to_string(unit_of(lookup.pua)) + " slot " + std::to_string(lookup.slot));
}

FlatLb unmapped() {
  FlatLb flat;
  flat.fill(Location{});
  return flat;
}

// ---------------------------------------------------------------------------
// Worked examples
// ---------------------------------------------------------------------------

void example_block_form() {
  const Built built = build_block_form(5, make_pua(0x123, 0), 0x124, 0xabc);
  const auto words = encode(built.state);
  check_words(words, "0000abc0 00048c00 00000500 00000000", "block form");
  const WordReader read = vector_reader(words);
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    check_location(lookup_descriptor(read, 5, p), 0x123, p, 0, "block form p " + std::to_string(p));
  }
}

void example_offset_sum() {
  const Built built = build_block_form(6, make_pua(7, 1000), 9, 0x10);
  const auto words = encode(built.state);
  check_words(words, "00000101 00001fe8 00000600 10000000 00002400 00000000", "offset sum");
  const WordReader read = vector_reader(words);
  check_location(lookup_descriptor(read, 6, 23), 7, 1023, 0, "offset sum m - 1");
  check_location(lookup_descriptor(read, 6, 24), 9, 0, 0, "offset sum m");
  check_location(lookup_descriptor(read, 6, 1023), 9, 999, 0, "offset sum p 1023");
}

void example_runs_of_256() {
  Map am(false);
  for (unsigned p = 0; p < kLusPerLb; ++p) am.set(p, (p / 256) % 2 == 0);
  const MapCode code = encode_map(am);
  check(code.width == 7, "256 runs code at k = 7");
  check_words(code.words, "f7fffdff 0000000f", "256 runs words");
  check(code.header_byte() == 0x17, "256 runs header byte");
  check(rle_words(am, 6) == 2, "256 runs at k = 6 take two words");
}

void example_plain_smaller() {
  Map cm0(false);
  for (unsigned p = 0; p < kLusPerLb; p += 2) cm0.set(p);
  const MapCode code = encode_map(cm0);
  check(code.width == 0 && code.words.size() == 32 && code.header_byte() == 0,
        "alternating cm0 is stored plain");
  check(rle_words(cm0, 1) == 0, "alternating cm0 at k = 1 needs more than 31 words");
}

void example_null_runs() {
  FlatLb flat = unmapped();
  for (unsigned i = 0; i < 4; ++i) flat[100 + i] = {true, make_pua(20, 5), 2 + i};
  const LbState state = build_state(3, 0x20, flat, BlockPart{}, Map(false));
  const auto words = encode(state);
  check_words(words,
              "0000020e ffffffff 000003ff 380000c0 171f1717 f7fbfdfe 0000000f ffffffff "
              "0000000f 20058801 7fbfc010 00012cff fffc08c9 0025ffff ffffffff 028028ff "
              "ffd00000 3fffffff 00000000",
              "NULL runs");
  const WordReader read = vector_reader(words);
  check(lookup_descriptor(read, 3, 50).status == Status::kUnmapped, "NULL runs p 50 unmapped");
  check_location(lookup_descriptor(read, 3, 100), 20, 5, 2, "NULL runs p 100");
  check_location(lookup_descriptor(read, 3, 103), 20, 5, 5, "NULL runs p 103");
  check(lookup_descriptor(read, 3, 104).status == Status::kUnmapped, "NULL runs p 104 unmapped");
}

void example_next_pu() {
  FlatLb flat = unmapped();
  flat[12] = {true, make_pua(20, 5), 6};
  flat[13] = {true, make_pua(20, 5), 7};
  flat[14] = {true, make_pua(20, 6), 0};
  flat[15] = {true, make_pua(20, 6), 1};
  const LbState state = build_state(8, 1, flat, BlockPart{}, Map(false));
  check(state.sm.get(12) && !state.sm.get(13) && !state.sm.get(14) && !state.sm.get(15),
        "next PU: one run from 12");
  check(state.cm1.get(12) && !state.cm1.get(13) && state.cm1.get(14) && !state.cm1.get(15),
        "next PU: cm1 1, 0, 1, 0");
  const WordReader read = vector_reader(encode(state));
  check_location(lookup_descriptor(read, 8, 13), 20, 5, 7, "next PU p 13");
  check_location(lookup_descriptor(read, 8, 14), 20, 6, 0, "next PU p 14");
  check_location(lookup_descriptor(read, 8, 15), 20, 6, 1, "next PU p 15");
}

// ---------------------------------------------------------------------------
// Random round trips
// ---------------------------------------------------------------------------

// The smallest form with the tie rules, recomputed from scratch
unsigned expected_width(const Map& map) {
  unsigned best = 0;
  unsigned best_words = kMapWords;
  for (unsigned k = 1; k <= 7; ++k) {
    unsigned entries = 0;
    unsigned p = 0;
    while (p < kLusPerLb) {
      unsigned length = 1;
      while (p + length < kLusPerLb && map.get(p + length) == map.get(p)) ++length;
      entries += (length + (1u << (k + 1)) - 1) >> (k + 1);
      p += length;
    }
    const unsigned words = (entries * (k + 2) + 31) / 32;
    if (words <= kMaxRleWords && (words < best_words || (words == best_words && best != 0))) {
      best = k;
      best_words = words;
    }
  }
  return best;
}

std::array<unsigned, 8> widths_seen{};
unsigned worst_bytes = 0;

void round_trip(const Built& built, const std::string& label) {
  const auto words = encode(built.state, built.options);
  const WordReader read = vector_reader(words);
  const LbState& state = built.state;
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    const Lookup lookup = lookup_descriptor(read, state.lbn, p);
    const Location& want = built.flat[p];
    const Location logical = translate(state, p);
    const bool same = want.mapped ? (lookup.status == Status::kOk && lookup.pua == want.pua &&
                                     lookup.slot == want.slot)
                                  : lookup.status == Status::kUnmapped;
    if (!same || lookup.lenient || logical != want) {
      check(false, label + " p " + std::to_string(p) + ": " + status_name(lookup.status) + " " +
                       lookup.reason);
      return;
    }
  }

  const Parsed parsed = parse_descriptor(read);
  check(parsed.structural_faults.empty(), label + ": structural fault");
  check(parsed.total_words == words.size(), label + ": parsed size");
  check(parsed.header.size_class == size_class_for(static_cast<unsigned>(words.size() * 4)),
        label + ": size class");
  check(parsed.header.num_ppa == (parsed.header.am ? state.sm.count() : 0), label + ": num_ppa");
  check(parsed.header.pm_count == kLusPerLb - state.am.count(), label + ": pm_count");
  check(parsed.state.am == state.am && parsed.state.cm0 == state.cm0 &&
            parsed.state.sm == state.sm && parsed.state.ppa == state.ppa,
        label + ": maps and ppa");
  if (parsed.header.am) check(parsed.state.cm1 == state.cm1, label + ": cm1");

  // Canonical bits and stored forms
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    if (state.am.get(p) && (!state.cm1.get(p) || state.sm.get(p))) {
      check(false, label + ": non-canonical cm1 or sm under am");
      break;
    }
  }
  const std::array<const Map*, kNumMaps> maps{&state.am, &state.cm0, &state.sm, &state.cm1};
  for (unsigned map = 0; map < kNumMaps; ++map) {
    if (!parsed.stored[map]) continue;
    ++widths_seen[parsed.width[map]];
    if (built.options.width[map] < 0) {
      check(parsed.width[map] == expected_width(*maps[map]),
            label + ": " + map_name(map) + " not in its smallest form");
    }
  }
  if (words.size() * 4 > worst_bytes) worst_bytes = static_cast<unsigned>(words.size() * 4);
}

void random_round_trips() {
  Rng rng(11);
  for (unsigned i = 0; i < 40; ++i) {
    const uint64_t pb = 0x100 + rng.below(0x1000);
    std::vector<unsigned> sizes(kLusPerLb);
    SizeModel model(rng.next(), rng.uniform());
    for (auto& size : sizes) size = model.next();
    round_trip(build_compressed_block(i, make_pua(pb, rng.below(kLusPerLb)), pb + 3, sizes,
                                      rng.below(1u << 28)),
               "compressed block " + std::to_string(i));
    round_trip(build_block_form(i, make_pua(pb, rng.below(kLusPerLb)), pb + 1, 7),
               "block form " + std::to_string(i));
  }
  for (unsigned i = 0; i < 60; ++i) {
    Flash flash(0x2000 + 8 * i, rng.next());
    SizeModel sizes(rng.next(), rng.uniform() * 0.5);
    std::vector<unsigned> positions;
    const unsigned count = rng.chance(0.3) ? rng.range(1, 10) : rng.range(10, 1200);
    const unsigned spread = rng.chance(0.5) ? kLusPerLb : rng.range(16, 300);
    const unsigned base = rng.below(kLusPerLb - spread + 1);
    for (unsigned j = 0; j < count; ++j) positions.push_back(base + rng.below(spread));
    round_trip(build_overwritten(i, flash, sizes, positions, rng.below(1u << 28), rng.chance(0.4)),
               "overwritten " + std::to_string(i));
  }
  for (unsigned width = 1; width <= 7; ++width) {
    Flash flash(0x4000 + 8 * width, rng.next());
    SizeModel sizes(rng.next(), 1.0);
    round_trip(build_overwritten(width, flash, sizes, striped_positions(rng, width), 1, false),
               "striped " + std::to_string(width));
  }
  for (unsigned i = 0; i < 8; ++i) {
    Flash flash(0x5000 + 4 * i, rng.next());
    round_trip(build_cut_pu(i, flash, rng, 3), "cut PU " + std::to_string(i));
  }
  Rng worst_rng(5);
  const Built worst = build_worst_case(77, worst_rng, 9);
  round_trip(worst, "worst case");
  check(encode(worst.state, worst.options).size() * 4 == 6044, "worst case is 6,044 bytes");

  // Mixed trace, with its footprint before any scrubbing
  unsigned lb = 0;
  uint64_t heap_bytes = 0;
  for (const Built& built : build_mixed_trace(1000, 64, 0.25, 3)) {
    round_trip(built, "mixed trace " + std::to_string(lb++));
    heap_bytes += 16u << read_header(encode(built.state, built.options)).size_class;
  }
  std::printf(
      "mixed trace: %.2f bits per mapped LU (heap blocks and directory, before scrubbing)\n",
      8.0 * static_cast<double>(heap_bytes + 4 * lb) / (lb * kLusPerLb));
}

// ---------------------------------------------------------------------------
// Corruptions and the heap image
// ---------------------------------------------------------------------------

void corruptions() {
  Rng rng(21);
  for (Corruption corruption : all_corruptions()) {
    for (unsigned i = 0; i < 4; ++i) {
      const auto words = build_corrupt(40 + i, corruption, rng);
      unsigned errors = 0;
      const WordReader read = vector_reader(words);
      for (unsigned p = 0; p < kLusPerLb; ++p) {
        if (lookup_descriptor(read, 40 + i, p).status == Status::kErrDesc) ++errors;
      }
      check(errors > 0, std::string("corruption ") + corruption_name(corruption));
    }
  }
}

void heap_image() {
  Regions regions;
  regions.lb_count = 256;
  DramImage image;
  HeapBuilder heap(regions, image);
  heap.clear_directory();
  Population population;
  unsigned lbn = 0;
  for (const Built& built : build_mixed_trace(0, 64, 0.25, 4)) {
    population.add(lbn++, built.flat, built.state, built.options, "mixed");
  }
  for (unsigned i = 0; i < 32; ++i) {
    const Built built = build_block_form(lbn, make_pua(0x900 + i, 0), 0x990 + i, i);
    population.add(lbn++, built.flat, built.state, built.options, "16 B");
  }
  population.add_missing(lbn++, "missing");
  heap.place_population(population);

  const std::string mismatch = check_image(image, regions, population);
  check(mismatch.empty(), "heap image: " + mismatch);

  // Descriptors packed back to back start mid-line and span lines
  unsigned mid_line = 0;
  unsigned spanning = 0;
  for (const auto& [number, record] : population.records()) {
    const uint32_t entry = heap.entry(number);
    if (entry == 0) continue;
    const uint64_t start = regions.heap_base + 16 * uint64_t{entry};
    if (start % 64 != 0) ++mid_line;
    if ((start + 4 * record.words.size() - 1) / 64 != start / 64) ++spanning;
  }
  check(mid_line > 10 && spanning > 10, "heap image: too few mid-line or spanning descriptors");
  check(expect_lookup(image, regions, uint64_t{300} << kPosBits).status == Expect::kErrRange,
        "range check");
}

}  // namespace

int main() {
  example_block_form();
  example_offset_sum();
  example_runs_of_256();
  example_plain_smaller();
  example_null_runs();
  example_next_pu();
  random_round_trips();
  corruptions();
  heap_image();

  std::printf("map widths seen:");
  for (unsigned k = 0; k < 8; ++k) std::printf(" k%u=%u", k, widths_seen[k]);
  std::printf("\nlargest descriptor: %u bytes\n", worst_bytes);
  for (unsigned k = 0; k < 8; ++k) {
    if (widths_seen[k] == 0) check(false, "no map coded at width " + std::to_string(k));
  }
  std::printf("%s ref_selftest\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
