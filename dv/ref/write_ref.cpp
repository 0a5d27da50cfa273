// Expected descriptors after host writes, and checks of stored descriptors
#include "write_ref.h"

#include <cstdio>

namespace thb::ref {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string first_map_difference(const Map& want, const Map& got) {
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    if (want.get(p) != got.get(p)) {
      return "position " + std::to_string(p) + " want " + std::to_string(want.get(p)) + " got " +
             std::to_string(got.get(p));
    }
  }
  return "";
}

}  // namespace

bool follows(const Location& a, const Location& b) {
  if (!a.mapped || !b.mapped) return !a.mapped && !b.mapped;
  if (a.pua == b.pua) return b.slot == a.slot + 1;
  return b.slot == 0 && pb_of(a.pua) == pb_of(b.pua) && unit_of(a.pua) < kLusPerLb - 1 &&
         b.pua == a.pua + 1;
}

LbState canonical_form(uint32_t lbn, uint32_t timestamp, const Map& am, uint64_t bp0, uint64_t bp1,
                       const Map& cm0, const FlatLb& page) {
  LbState state;
  state.lbn = lbn;
  state.timestamp = timestamp;
  state.am = am;
  state.sm.fill(false);
  state.cm1.fill(true);
  if (am.none()) {
    state.bp0 = kPuaNull;
    state.bp1 = kPuaNull;
    state.cm0.fill(true);
  } else {
    state.bp0 = bp0;
    state.bp1 = bp1;
    state.cm0 = cm0;
  }

  // Runs, PU steps and page pointers
  bool all_mapped = true;
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    if (am.get(p)) continue;
    all_mapped = all_mapped && page[p].mapped;
    const bool start = p == 0 || am.get(p - 1) || !follows(page[p - 1], page[p]);
    if (start) {
      state.sm.set(p);
      PpaEntry entry;
      if (page[p].mapped) {
        entry.pua = page[p].pua;
        entry.slot = page[p].slot;
      }
      state.ppa.push_back(entry);
    } else if (page[p].mapped && page[p].pua == page[p - 1].pua) {
      state.cm1.set(p, false);
    }
  }

  // Block form
  if (!am.none() || !all_mapped) return state;
  const std::vector<PpaEntry>& ppa = state.ppa;
  bool block = false;
  if (ppa.size() == 1) {
    block = ppa[0].slot == 0;
  } else if (ppa.size() == 2) {
    const int second = state.sm.select(1);
    block = ppa[0].slot == 0 && ppa[1].slot == 0 && second > 0 &&
            unit_of(page[static_cast<unsigned>(second - 1)].pua) == kLusPerLb - 1 &&
            unit_of(ppa[1].pua) == 0;
  }
  if (block) {
    state.bp0 = ppa[0].pua;
    state.bp1 = ppa.size() == 2 ? ppa[1].pua : kPuaNull;
    state.cm0 = state.cm1;
    state.am.fill(true);
    state.sm.fill(false);
    state.cm1.fill(true);
    state.ppa.clear();
  }
  return state;
}

FlatLb flat_of(const LbState& state) {
  FlatLb flat;
  for (unsigned p = 0; p < kLusPerLb; ++p) flat[p] = translate(state, p);
  return flat;
}

LbState apply_writes(const std::optional<LbState>& old, uint32_t lbn,
                     const std::vector<WrittenLu>& group, uint32_t timestamp) {
  Map am(false);
  FlatLb page{};
  uint64_t bp0 = kPuaNull;
  uint64_t bp1 = kPuaNull;
  Map cm0(true);
  if (old) {
    am = old->am;
    bp0 = old->bp0;
    bp1 = old->bp1;
    cm0 = old->cm0;
    for (unsigned p = 0; p < kLusPerLb; ++p) {
      if (!am.get(p)) page[p] = translate(*old, p);
    }
  }
  for (const WrittenLu& lu : group) {
    am.set(lu.pos, false);
    page[lu.pos] = Location{true, lu.pua, lu.slot};
  }
  return canonical_form(lbn, timestamp, am, bp0, bp1, cm0, page);
}

std::string compare_states(const LbState& want, const LbState& got, bool with_timestamp) {
  if (want.lbn != got.lbn) return "lbn " + std::to_string(got.lbn);
  if (with_timestamp && want.timestamp != got.timestamp) return "timestamp";
  if (want.bp0 != got.bp0) return "bp0 " + hex(got.bp0) + ", want " + hex(want.bp0);
  if (want.bp1 != got.bp1) return "bp1 " + hex(got.bp1) + ", want " + hex(want.bp1);
  if (want.am != got.am) return "am at " + first_map_difference(want.am, got.am);
  if (want.cm0 != got.cm0) return "cm0 at " + first_map_difference(want.cm0, got.cm0);
  if (want.sm != got.sm) return "sm at " + first_map_difference(want.sm, got.sm);
  if (want.cm1 != got.cm1) return "cm1 at " + first_map_difference(want.cm1, got.cm1);
  if (want.ppa.size() != got.ppa.size()) {
    return std::to_string(got.ppa.size()) + " ppa entries, want " +
           std::to_string(want.ppa.size());
  }
  for (size_t i = 0; i < want.ppa.size(); ++i) {
    if (!(want.ppa[i] == got.ppa[i])) {
      return "ppa entry " + std::to_string(i) + " " + hex(got.ppa[i].pua) + " slot " +
             std::to_string(got.ppa[i].slot) + ", want " + hex(want.ppa[i].pua) + " slot " +
             std::to_string(want.ppa[i].slot);
    }
  }
  return "";
}

StoredDescriptor read_stored(const WordReader& read, uint32_t lbn) {
  StoredDescriptor stored;
  stored.parsed = parse_descriptor(read);
  const Parsed& parsed = stored.parsed;
  for (const std::string& fault : parsed.structural_faults) stored.faults.push_back(fault);
  if (!stored.faults.empty()) return stored;
  for (unsigned i = 0; i < parsed.total_words; ++i) stored.words.push_back(read(i));

  const Header& header = parsed.header;
  if (header.lbn != lbn) stored.faults.push_back("lbn " + std::to_string(header.lbn));
  if (header.size_class != size_class_for(4 * parsed.total_words)) {
    stored.faults.push_back("size class " + std::to_string(header.size_class) + " for " +
                            std::to_string(4 * parsed.total_words) + " bytes");
  }

  // Coding: the encoder's words from the parsed state
  const std::vector<uint32_t> encoded = encode(parsed.state);
  if (encoded != stored.words) {
    std::string at = "length " + std::to_string(encoded.size());
    for (size_t i = 0; i < encoded.size() && i < stored.words.size(); ++i) {
      if (encoded[i] != stored.words[i]) {
        at = "word " + std::to_string(i) + " " + hex(stored.words[i]) + ", canonical " +
             hex(encoded[i]);
        break;
      }
    }
    stored.faults.push_back("not canonically coded, " + at);
  }

  // Canonical form given its own am and block part
  const LbState& state = parsed.state;
  const LbState canonical = canonical_form(lbn, state.timestamp, state.am, state.bp0, state.bp1,
                                           state.cm0, flat_of(state));
  const std::string difference = compare_states(canonical, state, false);
  if (!difference.empty()) stored.faults.push_back("not in canonical form, " + difference);
  return stored;
}

}  // namespace thb::ref
