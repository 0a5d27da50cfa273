// Self-test of the write reference against the worked examples of the
// descriptor specification, and of the flash model's checks
#include <array>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "flash_model.h"
#include "population.h"
#include "thb_ref.h"
#include "write_ref.h"

using namespace thb::ref;

namespace {

int failures = 0;

void expect_words(const char* name, const LbState& state, const std::vector<uint32_t>& want) {
  const std::vector<uint32_t> got = encode(state);
  if (got != want) {
    std::printf("ERROR %s: %s, want %s\n", name, to_hex(got).c_str(), to_hex(want).c_str());
    ++failures;
  }
  const StoredDescriptor stored = read_stored(vector_reader(got), state.lbn);
  for (const std::string& fault : stored.faults) {
    std::printf("ERROR %s: %s\n", name, fault.c_str());
    ++failures;
  }
}

std::vector<WrittenLu> in_order(unsigned first, unsigned count, uint64_t pua, unsigned per_pu) {
  std::vector<WrittenLu> group;
  for (unsigned i = 0; i < count; ++i) {
    group.push_back({first + i, pua_add(pua, i / per_pu), i % per_pu});
  }
  return group;
}

}  // namespace

int main() {
  // Block form
  {
    LbState state;
    for (unsigned batch = 0; batch < 16; ++batch) {
      std::optional<LbState> old;
      if (batch) old = state;
      state = apply_writes(old, 5, in_order(64 * batch, 64, make_pua(0x123, 64 * batch), 1), 0xabc);
    }
    expect_words("block form", state, {0x0000abc0, 0x00048c00, 0x00000500, 0x00000000});
  }

  // Offset sum m: LB 6 from unit 1000 of PB 7, then PB 9
  {
    std::vector<WrittenLu> group = in_order(0, 24, make_pua(7, 1000), 1);
    for (const WrittenLu& lu : in_order(24, 1000, make_pua(9, 0), 1)) group.push_back(lu);
    const LbState state = apply_writes(std::nullopt, 6, group, 0x10);
    expect_words("offset sum m", state,
                 {0x00000101, 0x00001fe8, 0x00000600, 0x10000000, 0x00002400, 0x00000000});
  }

  // NULL runs and a run starting at slot 2
  {
    std::vector<WrittenLu> group;
    for (unsigned i = 0; i < 4; ++i) group.push_back({100 + i, make_pua(20, 5), 2 + i});
    const LbState state = apply_writes(std::nullopt, 3, group, 0x20);
    expect_words("nonzero slot", state,
                 {0x0000020e, 0xffffffff, 0x000003ff, 0x380000c0, 0x171f1717, 0xf7fbfdfe,
                  0x0000000f, 0xffffffff, 0x0000000f, 0x20058801, 0x7fbfc010, 0x00012cff,
                  0xfffc08c9, 0x0025ffff, 0xffffffff, 0x028028ff, 0xffd00000, 0x3fffffff,
                  0x00000000});
  }

  // Runs of 256: a block-form LB with its second and fourth quarters rewritten
  {
    LbState state = apply_writes(std::nullopt, 1, in_order(0, 1024, make_pua(40, 0), 1), 1);
    state = apply_writes(state, 1, in_order(256, 256, make_pua(41, 0), 1), 2);
    state = apply_writes(state, 1, in_order(768, 256, make_pua(41, 256), 1), 3);
    const std::vector<uint32_t> words = encode(state);
    const Parsed parsed = parse_descriptor(vector_reader(words));
    if (parsed.width[kMapAm] != 7 || words[parsed.first_word[kMapAm]] != 0xf7fffdff) {
      std::printf("ERROR runs of 256: am not coded at width 7 as f7fffdff 0000000f\n");
      ++failures;
    }
    expect_words("runs of 256", state, words);
  }

  // Two LUs per PU: cm0 stored plain
  {
    const LbState state = apply_writes(std::nullopt, 2, in_order(0, 1024, make_pua(50, 0), 2), 4);
    const std::vector<uint32_t> words = encode(state);
    const Parsed parsed = parse_descriptor(vector_reader(words));
    if (!parsed.stored[kMapCm0] || parsed.width[kMapCm0] != 0 || words.size() != 37) {
      std::printf("ERROR two per PU: cm0 not stored plain in 37 words\n");
      ++failures;
    }
    expect_words("two per PU", state, words);
  }

  // Random groups against the population builder's canonical state
  Rng rng(7);
  for (unsigned trial = 0; trial < 300; ++trial) {
    std::optional<LbState> state;
    FlatLb flat{};
    const unsigned groups = rng.range(1, 12);
    uint64_t pb = 100 + trial * 4;
    unsigned unit = rng.below(1024);
    for (unsigned g = 0; g < groups; ++g) {
      std::vector<WrittenLu> group;
      const unsigned first = rng.below(1024);
      const unsigned count = rng.chance(0.3) ? 1024 - first : rng.range(1, 64);
      unsigned slot = 0;
      for (unsigned i = 0; i < count && first + i < 1024; ++i) {
        if (rng.chance(0.05)) continue;
        group.push_back({first + i, make_pua(pb, unit), slot});
        flat[first + i] = Location{true, make_pua(pb, unit), slot};
        if (rng.chance(0.6) || slot == 7) {
          slot = 0;
          if (++unit == 1024) {
            unit = 0;
            pb += 1;
          }
        } else {
          ++slot;
        }
      }
      state = apply_writes(state, 9, group, g);
      const std::vector<uint32_t> words = encode(*state);
      const StoredDescriptor stored = read_stored(vector_reader(words), 9);
      for (const std::string& fault : stored.faults) {
        std::printf("ERROR random trial %u: %s\n", trial, fault.c_str());
        ++failures;
      }
      const FlatLb got = flat_of(*state);
      for (unsigned p = 0; p < 1024; ++p) {
        if (got[p] != flat[p]) {
          std::printf("ERROR random trial %u: position %u translates wrong\n", trial, p);
          ++failures;
          break;
        }
      }
    }
  }

  // Flash model: each rule must catch its fault
  {
    using thb::FlashModel;
    struct Write {
      uint64_t lpn;
      unsigned size;
    };
    std::map<unsigned, Write> host{{1, {0x400, 4096}}, {2, {0x401, 1000}}, {3, {0x402, 500}}};
    FlashModel::Config config;
    config.cmd_ready = 1.0;
    config.cpl_valid = 1.0;
    config.program_min = 5;
    config.program_max = 30;
    // Every command below must complete within the 40 cycles send() waits
    config.erase_min = 5;
    config.erase_max = 30;
    config.read_min = 5;
    config.read_max = 30;
    FlashModel flash(config);
    flash.set_host_lookup([&host](unsigned tag) {
      FlashModel::HostLu lu;
      auto found = host.find(tag);
      if (found == host.end()) return lu;
      lu.waiting = true;
      lu.lpn = found->second.lpn;
      lu.size = found->second.size;
      lu.token = 100 + tag;
      return lu;
    });
    uint64_t now = 0;
    unsigned next_id = 0;
    uint32_t seq = 1;
    auto send = [&](unsigned op, uint64_t pua, std::vector<unsigned> tags, unsigned size_fix) {
      std::array<uint32_t, thb::kFlashCmdWords> words{};
      thb::put_field(words.data(), 0, 8, next_id++);
      thb::put_field(words.data(), 8, 3, op);
      thb::put_field(words.data(), 11, 40, pua);
      thb::Oob oob;
      oob.count = static_cast<unsigned>(tags.size());
      oob.seq = seq++;
      oob.open_serial = static_cast<uint32_t>(pua >> 10);
      unsigned offset = 0;
      for (unsigned i = 0; i < tags.size(); ++i) {
        thb::put_field(words.data(), 91 + 6 * i, 6, tags[i]);
        const auto found = host.find(tags[i]);
        const Write write = found == host.end() ? Write{0x999, 100} : found->second;
        oob.slots[i].lpn = write.lpn;
        oob.slots[i].offset = offset;
        oob.slots[i].src_pua = thb::kFlashPuaNull;
        offset += write.size + size_fix;
      }
      oob.end_offset = offset;
      thb::pack_oob(oob, words.data(), 139);
      bool ready = false;
      bool valid = false;
      uint32_t cpl[thb::kFlashCplWords];
      flash.drive(ready, valid, cpl);
      flash.sample(true, words.data(), false, now++);
      for (unsigned i = 0; i < 40; ++i) {
        flash.drive(ready, valid, cpl);
        flash.sample(false, words.data(), true, now++);
      }
      return flash.take_errors();
    };
    auto expect = [&](const char* name, const std::vector<std::string>& errors, bool want) {
      if (errors.empty() != want) {
        std::printf("ERROR flash model, %s: %s\n", name,
                    errors.empty() ? "no error raised" : errors.front().c_str());
        ++failures;
      }
    };
    expect("program before erase", send(thb::kFlashProgram, 5 << 10, {1}, 0), false);
    expect("erase", send(thb::kFlashErase, 6 << 10, {}, 0), true);
    expect("program unit 3", send(thb::kFlashProgram, (6 << 10) | 3, {1}, 0), true);
    expect("program unit 3 again", send(thb::kFlashProgram, (6 << 10) | 3, {1}, 0), false);
    expect("program unit 2", send(thb::kFlashProgram, (6 << 10) | 2, {1}, 0), false);
    expect("two LUs", send(thb::kFlashProgram, (6 << 10) | 7, {2, 3}, 0), true);
    expect("wrong size", send(thb::kFlashProgram, (6 << 10) | 8, {2}, 1), false);
    expect("unknown tag", send(thb::kFlashProgram, (6 << 10) | 9, {9}, 0), false);
    const FlashModel::Unit* unit = flash.unit((6 << 10) | 7);
    if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed ||
        unit->tokens[1] != 103) {
      std::printf("ERROR flash model: unit 7 does not hold its data\n");
      ++failures;
    }
    seq = 1;
    expect("seq going back", send(thb::kFlashProgram, (6 << 10) | 10, {1}, 0), false);
  }

  std::printf("%s write_ref_selftest\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
