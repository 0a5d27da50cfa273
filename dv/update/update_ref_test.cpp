// Self-test of the update engine's reference model
#include <algorithm>
#include <cstdio>
#include <optional>
#include <string>
#include <vector>

#include "population.h"
#include "thb_ref.h"
#include "update_ref.h"

using namespace thb::ref;

namespace {

int failures = 0;

void check(bool condition, const std::string& what) {
  if (!condition) {
    ++failures;
    std::printf("  mismatch: %s\n", what.c_str());
  }
}

UpdLu host_lu(uint32_t lbn, unsigned p, uint64_t pua, unsigned slot, unsigned tag = 0) {
  UpdLu lu;
  lu.stream = kStreamHost;
  lu.tag = tag;
  lu.lpn = (uint64_t{lbn} << kPosBits) | p;
  lu.pua = pua;
  lu.slot = slot;
  return lu;
}

// Every position of the words translates as the flat map says
void check_translation(const std::vector<uint32_t>& words, uint32_t lbn, const FlatLb& flat,
                       const std::string& what) {
  const WordReader read = vector_reader(words);
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    const Lookup lookup = lookup_descriptor(read, lbn, p);
    const bool same = flat[p].mapped ? lookup.status == Status::kOk &&
                                           lookup.pua == flat[p].pua && lookup.slot == flat[p].slot
                                     : lookup.status == Status::kUnmapped;
    if (!same) {
      check(false, what + ": p " + std::to_string(p) + " " + status_name(lookup.status) + " " +
                       lookup.reason);
      return;
    }
  }
}

// Worked examples of the descriptor specification, reached through groups

void sequential_fill() {
  std::optional<LbState> state;
  for (unsigned first = 0; first < kLusPerLb; first += 64) {
    std::vector<UpdLu> group;
    for (unsigned p = first; p < first + 64; ++p) group.push_back(host_lu(5, p, make_pua(0x123, p), 0));
    const GroupResult result = apply_group(state, group, first == 960 ? 0xabc : first, 0);
    state = result.state;
    if (first == 960) {
      check(to_hex(result.words) == "0000abc0 00048c00 00000500 00000000",
            "sequential fill: " + to_hex(result.words));
    }
  }
}

void straddle_fill() {
  std::optional<LbState> state;
  for (unsigned first = 0; first < kLusPerLb; first += 64) {
    std::vector<UpdLu> group;
    for (unsigned p = first; p < first + 64; ++p) {
      group.push_back(host_lu(6, p, p < 24 ? make_pua(7, 1000 + p) : make_pua(9, p - 24), 0));
    }
    const GroupResult result = apply_group(state, group, 0x10, 0);
    state = result.state;
    if (first == 960) {
      check(to_hex(result.words) == "00000101 00001fe8 00000600 10000000 00002400 00000000",
            "straddle fill: " + to_hex(result.words));
    }
  }
}

void null_runs() {
  std::vector<UpdLu> group;
  for (unsigned i = 0; i < 4; ++i) group.push_back(host_lu(3, 100 + i, make_pua(20, 5), 2 + i));
  const GroupResult result = apply_group(std::nullopt, group, 0x20, 0);
  check(to_hex(result.words) ==
            "0000020e ffffffff 000003ff 380000c0 171f1717 f7fbfdfe 0000000f ffffffff "
            "0000000f 20058801 7fbfc010 00012cff fffc08c9 0025ffff ffffffff 028028ff "
            "ffd00000 3fffffff 00000000",
        "NULL runs: " + to_hex(result.words));
  check(result.commits.size() == 4 && result.blocks.committed.at(20) == 4 &&
            result.blocks.invalidated.empty(),
        "NULL runs: commits and block counts");
}

// A cut shared PU: 10..12 in P at slots 0..2, 11 overwritten
void cut_pu() {
  const uint64_t pu = make_pua(0x55, 17);
  std::vector<UpdLu> group;
  for (unsigned i = 0; i < 3; ++i) group.push_back(host_lu(9, 10 + i, pu, i));
  GroupResult result = apply_group(std::nullopt, group, 1, 0);
  result = apply_group(result.state, {host_lu(9, 11, make_pua(0x60, 0), 0)}, 2, 0);
  const Location twelve = translate(*result.state, 12);
  check(twelve.mapped && twelve.pua == pu && twelve.slot == 2, "cut PU: 12 resolves to P slot 2");
  check(result.blocks.invalidated.at(0x55) == 1, "cut PU: one LU invalidated in P");
  FlatLb flat = flatten(std::nullopt);
  flat[10] = {true, pu, 0};
  flat[11] = {true, make_pua(0x60, 0), 0};
  flat[12] = {true, pu, 2};
  check_translation(result.words, 9, flat, "cut PU");
}

// Conditional streams and the scrub CAS
void conditional() {
  std::vector<UpdLu> group;
  for (unsigned p = 0; p < 8; ++p) group.push_back(host_lu(4, p, make_pua(0x70, p), 0));
  const std::optional<LbState> old = apply_group(std::nullopt, group, 1, 0).state;

  std::vector<UpdLu> gc;
  for (unsigned p = 2; p < 5; ++p) {
    UpdLu lu = host_lu(4, p, make_pua(0x80, 0), p - 2);
    lu.stream = kStreamGc;
    lu.src_pua = make_pua(0x70, p);
    lu.src_slot = p == 3 ? 1 : 0;  // stale for 3
    gc.push_back(lu);
  }
  const GroupResult moved = apply_group(old, gc, 2, 0);
  check(moved.applied == std::vector<bool>{true, false, true}, "GC: applied where it resolves");
  check(moved.commits.empty(), "GC: no commits");
  check(moved.blocks.invalidated.at(0x70) == 2 && moved.blocks.invalidated.at(0x80) == 1 &&
            moved.blocks.committed.at(0x80) == 3,
        "GC: block counts");
  check(translate(*moved.state, 3).pua == make_pua(0x70, 3), "GC: stale LU left in place");

  std::vector<UpdLu> scrub = gc;
  for (UpdLu& lu : scrub) {
    lu.stream = kStreamScrub;
    lu.scrub_dir = 0x40;
  }
  const GroupResult stale = apply_group(old, scrub, 3, 0x44);
  check(stale.outcome == GroupOutcome::kCasFailed && stale.blocks.invalidated.at(0x80) == 3,
        "scrub: CAS fails on another entry");
  const GroupResult matched = apply_group(old, scrub, 3, 0x40);
  check(matched.outcome == GroupOutcome::kWritten && matched.any_applied, "scrub: CAS matches");
}

// Growth into the 8 KiB class: every position its own run, plain maps
void worst_growth() {
  Rng rng(3);
  std::optional<LbState> state;
  FlatLb flat = flatten(std::nullopt);
  for (unsigned first = 0; first < kLusPerLb; first += 64) {
    std::vector<UpdLu> group;
    for (unsigned p = first; p < first + 64; ++p) {
      const uint64_t pua = make_pua(0x1000 + 2 * p + (p & 1), rng.below(kLusPerLb));
      group.push_back(host_lu(12, p, pua, 1 + (p % 7)));
      flat[p] = {true, pua, 1 + (p % 7)};
    }
    state = apply_group(state, group, 4, 0).state;
  }
  const std::vector<uint32_t> words = encode(*state);
  check(words_class(words) == 9, "worst growth: class 9, got " + std::to_string(words_class(words)));
  check_translation(words, 12, flat, "worst growth");
}

// The model's canonical form against population.cpp's build_state, on random
// group sequences
void cross_check() {
  Rng rng(17);
  for (unsigned trial = 0; trial < 60; ++trial) {
    const uint32_t lbn = 100 + trial;
    Flash flash(0x3000 + 16 * trial, rng.next(), 2);
    SizeModel sizes(rng.next(), rng.uniform());
    std::optional<LbState> state;
    FlatLb flat = flatten(std::nullopt);
    BlockPart block;
    Map block_mapped(false);

    // Start from a full in-order write now and then
    if (rng.chance(0.5)) {
      for (unsigned first = 0; first < kLusPerLb; first += 64) {
        std::vector<unsigned> batch;
        for (unsigned i = 0; i < 64; ++i) batch.push_back(sizes.next());
        const std::vector<Location> placed = flash.program_batch(batch);
        std::vector<UpdLu> group;
        for (unsigned i = 0; i < 64; ++i) {
          group.push_back(host_lu(lbn, first + i, placed[i].pua, placed[i].slot));
          flat[first + i] = placed[i];
        }
        state = apply_group(state, group, 7, 0).state;
      }
      block = block_part_from(flat);
      block_mapped = Map(block.present());
    }

    const unsigned groups = rng.range(1, 12);
    for (unsigned g = 0; g < groups; ++g) {
      const unsigned count = rng.range(1, 64);
      const unsigned spread = rng.chance(0.5) ? kLusPerLb : rng.range(count, 200);
      const unsigned base = rng.below(kLusPerLb - spread + 1);
      std::vector<unsigned> positions;
      for (unsigned i = 0; i < count; ++i) positions.push_back(base + rng.below(spread));
      std::sort(positions.begin(), positions.end());
      positions.erase(std::unique(positions.begin(), positions.end()), positions.end());
      std::vector<unsigned> batch;
      for (size_t i = 0; i < positions.size(); ++i) batch.push_back(sizes.next());
      const std::vector<Location> placed = flash.program_batch(batch);
      std::vector<UpdLu> group;
      for (size_t i = 0; i < positions.size(); ++i) {
        group.push_back(host_lu(lbn, positions[i], placed[i].pua, placed[i].slot));
        flat[positions[i]] = placed[i];
        block_mapped.set(positions[i], false);
      }
      const uint32_t timestamp = rng.below(1u << 28);
      const GroupResult result = apply_group(state, group, timestamp, 0);
      state = result.state;
      const LbState want = build_state(lbn, timestamp, flat, block, block_mapped);
      const std::string label = "trial " + std::to_string(trial) + " group " + std::to_string(g);
      if (encode(want) != result.words) {
        check(false, label + ": differs from build_state");
        break;
      }
      check_translation(result.words, lbn, flat, label);
    }
  }
}

}  // namespace

int main() {
  sequential_fill();
  straddle_fill();
  null_runs();
  cut_pu();
  conditional();
  worst_growth();
  cross_check();
  std::printf("%s update_ref_selftest\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
