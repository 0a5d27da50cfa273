// Descriptor codec and translation of the reference model
#include "thb_ref.h"

#include <cassert>
#include <cstdio>
#include <sstream>
#include <stdexcept>

namespace thb::ref {

// ---------------------------------------------------------------------------
// Map
// ---------------------------------------------------------------------------

void Map::set(unsigned p, bool value) {
  const uint64_t mask = uint64_t{1} << (p & 63);
  if (value) {
    bits_[p >> 6] |= mask;
  } else {
    bits_[p >> 6] &= ~mask;
  }
}

void Map::fill(bool value) { bits_.fill(value ? ~uint64_t{0} : 0); }

uint32_t Map::word(unsigned index) const {
  return static_cast<uint32_t>(bits_[index >> 1] >> ((index & 1) * 32));
}

void Map::set_word(unsigned index, uint32_t value) {
  const unsigned shift = (index & 1) * 32;
  bits_[index >> 1] &= ~(uint64_t{0xffffffff} << shift);
  bits_[index >> 1] |= uint64_t{value} << shift;
}

unsigned Map::rank(unsigned end) const {
  unsigned ones = 0;
  unsigned full = end >> 6;
  for (unsigned i = 0; i < full; ++i) ones += __builtin_popcountll(bits_[i]);
  if (end & 63) ones += __builtin_popcountll(bits_[full] & ((uint64_t{1} << (end & 63)) - 1));
  return ones;
}

int Map::last(unsigned p) const {
  for (int i = static_cast<int>(p); i >= 0; --i) {
    if (get(static_cast<unsigned>(i))) return i;
  }
  return -1;
}

int Map::select(unsigned index) const {
  unsigned seen = 0;
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    if (get(p)) {
      if (seen == index) return static_cast<int>(p);
      ++seen;
    }
  }
  return -1;
}

Map Map::operator~() const {
  Map result;
  for (unsigned i = 0; i < bits_.size(); ++i) result.bits_[i] = ~bits_[i];
  return result;
}

const char* map_name(unsigned map) {
  static const char* names[kNumMaps] = {"am", "cm0", "sm", "cm1"};
  return map < kNumMaps ? names[map] : "?";
}

bool LbState::needs_bp1() const {
  if (bp0 == kPuaNull) return false;
  return unit_of(bp0) + block_pus() > kLusPerLb;
}

// ---------------------------------------------------------------------------
// Translation on the logical state
// ---------------------------------------------------------------------------

Location translate(const LbState& state, unsigned p) {
  Location location;
  if (state.am.get(p)) {
    const unsigned po = state.cm0.rank(p + 1) - 1;
    const unsigned start = static_cast<unsigned>(state.cm0.last(p));
    const unsigned bo = unit_of(state.bp0);
    location.mapped = true;
    location.slot = p - start;
    location.pua =
        bo + po < kLusPerLb ? pua_add(state.bp0, po) : pua_add(state.bp1, bo + po - kLusPerLb);
    return location;
  }

  const unsigned run = state.sm.rank(p + 1);
  const unsigned pbase = static_cast<unsigned>(state.sm.last(p));
  const PpaEntry& entry = state.ppa.at(run - 1);
  if (entry.pua == kPuaNull) return location;
  const unsigned pus = state.cm1.rank(p + 1) - state.cm1.rank(pbase + 1);
  location.mapped = true;
  location.pua = pua_add(entry.pua, pus);
  location.slot = pus == 0 ? entry.slot + (p - pbase) : p - state.cm1.last(p);
  return location;
}

// ---------------------------------------------------------------------------
// Bit strings
// ---------------------------------------------------------------------------

uint64_t get_bits(const std::vector<uint32_t>& words, uint64_t pos, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const uint64_t bit = pos + i;
    const uint64_t index = bit >> 5;
    if (index < words.size() && ((words[index] >> (bit & 31)) & 1)) value |= uint64_t{1} << i;
  }
  return value;
}

void put_bits(std::vector<uint32_t>& words, uint64_t pos, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    const uint64_t bit = pos + i;
    const uint64_t index = bit >> 5;
    if (index >= words.size()) words.resize(index + 1, 0);
    const uint32_t mask = uint32_t{1} << (bit & 31);
    if ((value >> i) & 1) {
      words[index] |= mask;
    } else {
      words[index] &= ~mask;
    }
  }
}

// ---------------------------------------------------------------------------
// Header
// ---------------------------------------------------------------------------

Header read_header(const std::vector<uint32_t>& words) {
  Header header;
  header.bp1 = get_bits(words, 0, 1);
  header.am = get_bits(words, 1, 1);
  header.cm = get_bits(words, 2, 1);
  header.sm = get_bits(words, 3, 1);
  header.timestamp = static_cast<uint32_t>(get_bits(words, 4, 28));
  header.bp0 = get_bits(words, 32, 40);
  header.lbn = static_cast<uint32_t>(get_bits(words, 72, 30));
  header.num_ppa = static_cast<unsigned>(get_bits(words, 102, 11));
  header.pm_count = static_cast<unsigned>(get_bits(words, 113, 11));
  header.size_class = static_cast<unsigned>(get_bits(words, 124, 4));
  return header;
}

void write_header(std::vector<uint32_t>& words, const Header& header) {
  if (words.size() < kHeaderWords) words.resize(kHeaderWords, 0);
  put_bits(words, 0, 1, header.bp1);
  put_bits(words, 1, 1, header.am);
  put_bits(words, 2, 1, header.cm);
  put_bits(words, 3, 1, header.sm);
  put_bits(words, 4, 28, header.timestamp);
  put_bits(words, 32, 40, header.bp0);
  put_bits(words, 72, 30, header.lbn);
  put_bits(words, 102, 11, header.num_ppa);
  put_bits(words, 113, 11, header.pm_count);
  put_bits(words, 124, 4, header.size_class);
}

// ---------------------------------------------------------------------------
// Map coding
// ---------------------------------------------------------------------------

uint8_t MapCode::header_byte() const {
  const unsigned length = width == 0 ? 0 : static_cast<unsigned>(words.size());
  return static_cast<uint8_t>((length << 3) | width);
}

RleEntries rle_entries(const Map& map, unsigned width) {
  RleEntries entries;
  const unsigned longest = 1u << (width + 1);
  unsigned p = 0;
  while (p < kLusPerLb) {
    const bool value = map.get(p);
    unsigned length = 1;
    while (p + length < kLusPerLb && map.get(p + length) == value) ++length;
    unsigned left = length;
    while (left > longest) {
      entries.emplace_back(value, longest);
      left -= longest;
    }
    entries.emplace_back(value, left);
    p += length;
  }
  return entries;
}

unsigned rle_words(const Map& map, unsigned width) {
  const size_t bits = rle_entries(map, width).size() * (width + 2);
  const unsigned words = static_cast<unsigned>((bits + 31) / 32);
  return words <= kMaxRleWords ? words : 0;
}

MapCode encode_map_rle_entries(const RleEntries& entries, unsigned width) {
  MapCode code;
  code.width = width;
  const unsigned entry_bits = width + 2;
  uint64_t pos = 0;
  for (const auto& [value, length] : entries) {
    assert(length >= 1 && length <= (1u << (width + 1)));
    put_bits(code.words, pos, entry_bits, (uint64_t{length - 1} << 1) | (value ? 1 : 0));
    pos += entry_bits;
  }
  code.words.resize((pos + 31) / 32, 0);
  return code;
}

MapCode encode_map(const Map& map, int width) {
  MapCode code;
  if (width < 0) {
    unsigned best_words = kMapWords;
    int best_width = 0;
    for (int k = 7; k >= 1; --k) {
      const unsigned words = rle_words(map, static_cast<unsigned>(k));
      if (words != 0 && words < best_words) {
        best_words = words;
        best_width = k;
      }
    }
    width = best_width;
  }

  if (width == 0) {
    code.width = 0;
    code.words.resize(kMapWords);
    for (unsigned i = 0; i < kMapWords; ++i) code.words[i] = map.word(i);
    return code;
  }

  code = encode_map_rle_entries(rle_entries(map, static_cast<unsigned>(width)),
                                static_cast<unsigned>(width));
  if (code.words.size() > kMaxRleWords) {
    throw std::runtime_error("map does not fit in 31 words at the forced width");
  }
  return code;
}

unsigned size_class_for(unsigned bytes) {
  unsigned size_class = 0;
  while ((16u << size_class) < bytes) ++size_class;
  return size_class;
}

// ---------------------------------------------------------------------------
// Encoder
// ---------------------------------------------------------------------------

std::vector<uint32_t> encode(const LbState& state, const EncodeOptions& options) {
  Header header;
  header.am = !state.am.all_ones() || options.force_am;
  header.sm = (header.am && state.sm != ~state.am) || options.force_sm;
  header.cm = !state.cm0.all_ones() || (header.am && !state.cm1.all_ones()) || options.force_cm;
  header.bp1 = (state.needs_bp1() || options.force_bp1) && !options.omit_bp1;
  header.timestamp = state.timestamp & ((1u << kTimestampBits) - 1);
  header.bp0 = state.bp0;
  header.lbn = state.lbn & kLbnMask;
  header.num_ppa = header.am ? state.sm.count() : 0;
  header.pm_count = kLusPerLb - state.am.count();

  std::vector<uint32_t> words(kHeaderWords, 0);
  if (header.bp1) {
    words.push_back(static_cast<uint32_t>(state.bp1));
    words.push_back(static_cast<uint32_t>((state.bp1 >> 32) & 0xff));
  }

  const std::array<const Map*, kNumMaps> maps{&state.am, &state.cm0, &state.sm, &state.cm1};
  const std::array<bool, kNumMaps> stored{header.am, header.cm, header.sm, header.cm && header.am};
  if (header.am || header.cm || header.sm) {
    const size_t header_index = words.size();
    words.push_back(0);
    uint32_t map_header = 0;
    for (unsigned map = 0; map < kNumMaps; ++map) {
      if (!stored[map]) continue;
      const MapCode code =
          options.code[map] ? *options.code[map] : encode_map(*maps[map], options.width[map]);
      map_header |= uint32_t{code.header_byte()} << (8 * map);
      words.insert(words.end(), code.words.begin(), code.words.end());
    }
    words[header_index] = map_header;
  }

  if (header.am) {
    std::vector<uint32_t> ppa;
    for (unsigned i = 0; i < header.num_ppa; ++i) {
      const PpaEntry& entry = state.ppa.at(i);
      put_bits(ppa, uint64_t{i} * kPpaEntryBits, kPpaEntryBits,
               (uint64_t{entry.slot & kMaxSlot} << kPuaBits) | (entry.pua & kPuaMask));
    }
    ppa.resize((uint64_t{header.num_ppa} * kPpaEntryBits + 31) / 32, 0);
    words.insert(words.end(), ppa.begin(), ppa.end());
  }

  header.size_class = options.size_class >= 0
                          ? static_cast<unsigned>(options.size_class)
                          : size_class_for(static_cast<unsigned>(words.size() * 4));
  write_header(words, header);
  return words;
}

// ---------------------------------------------------------------------------
// Decoder
// ---------------------------------------------------------------------------

WordReader vector_reader(const std::vector<uint32_t>& words) {
  return [words](uint64_t index) -> uint32_t { return index < words.size() ? words[index] : 0; };
}

const char* status_name(Status status) {
  switch (status) {
    case Status::kOk:
      return "RspOk";
    case Status::kUnmapped:
      return "RspUnmapped";
    case Status::kErrDesc:
      return "RspErrDesc";
  }
  return "?";
}

namespace {

// Bit reader over descriptor words fetched on demand
class Bits {
 public:
  explicit Bits(const WordReader& read) : read_(read) {}
  uint64_t get(uint64_t pos, unsigned width) {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; ++i) {
      const uint64_t bit = pos + i;
      if ((word(bit >> 5) >> (bit & 31)) & 1) value |= uint64_t{1} << i;
    }
    return value;
  }
  uint32_t word(uint64_t index) {
    if (index != cached_index_) {
      cached_index_ = index;
      cached_word_ = read_(index);
    }
    return cached_word_;
  }

 private:
  const WordReader& read_;
  uint64_t cached_index_ = ~uint64_t{0};
  uint32_t cached_word_ = 0;
};

struct DecodedMap {
  Map bits;
  unsigned reached = 0;  // positions below this are defined
  int overflow_at = -1;  // start of an entry that passes position 1,023
};

DecodedMap decode_map(Bits& bits, unsigned first_word, unsigned width, unsigned length) {
  DecodedMap decoded;
  if (width == 0) {
    for (unsigned i = 0; i < kMapWords; ++i) decoded.bits.set_word(i, bits.word(first_word + i));
    decoded.reached = kLusPerLb;
    return decoded;
  }

  const unsigned entry_bits = width + 2;
  const unsigned entries = length * 32 / entry_bits;
  const uint64_t base = uint64_t{first_word} * 32;
  unsigned pos = 0;
  for (unsigned i = 0; i < entries && pos < kLusPerLb; ++i) {
    const uint64_t entry = bits.get(base + uint64_t{i} * entry_bits, entry_bits);
    const bool value = entry & 1;
    const unsigned run = static_cast<unsigned>(entry >> 1) + 1;
    if (pos + run > kLusPerLb) {
      decoded.overflow_at = static_cast<int>(pos);
      break;
    }
    for (unsigned j = 0; j < run; ++j) decoded.bits.set(pos + j, value);
    pos += run;
  }
  decoded.reached = pos;
  return decoded;
}

struct Layout {
  Header header;
  uint64_t bp1 = kPuaNull;
  uint32_t map_header = 0;
  std::array<bool, kNumMaps> stored{};
  std::array<unsigned, kNumMaps> width{};
  std::array<unsigned, kNumMaps> length{};
  std::array<unsigned, kNumMaps> first_word{};
  std::array<bool, kNumMaps> bad_byte{};
  unsigned ppa_word = 0;
};

Layout read_layout(Bits& bits) {
  Layout layout;
  std::vector<uint32_t> header_words(kHeaderWords);
  for (unsigned i = 0; i < kHeaderWords; ++i) header_words[i] = bits.word(i);
  layout.header = read_header(header_words);
  const Header& header = layout.header;

  unsigned index = kHeaderWords;
  if (header.bp1) {
    layout.bp1 = bits.get(uint64_t{index} * 32, kPuaBits);
    index += 2;
  }
  layout.stored = {header.am, header.cm, header.sm, header.cm && header.am};
  if (header.am || header.cm || header.sm) {
    layout.map_header = bits.word(index);
    ++index;
  }
  for (unsigned map = 0; map < kNumMaps; ++map) {
    if (!layout.stored[map]) continue;
    const unsigned byte = (layout.map_header >> (8 * map)) & 0xff;
    layout.width[map] = byte & 7;
    layout.length[map] = byte >> 3;
    layout.bad_byte[map] = (layout.width[map] == 0) != (layout.length[map] == 0);
    layout.first_word[map] = index;
    index += layout.width[map] == 0 ? kMapWords : layout.length[map];
  }
  layout.ppa_word = index;
  return layout;
}

Lookup desc_error(const std::string& reason) {
  Lookup lookup;
  lookup.status = Status::kErrDesc;
  lookup.reason = reason;
  return lookup;
}

}  // namespace

Lookup lookup_descriptor(const WordReader& read, uint32_t lbn, unsigned p) {
  Bits bits(read);
  const Layout layout = read_layout(bits);
  const Header& header = layout.header;

  if (header.lbn != (lbn & kLbnMask)) return desc_error("lbn mismatch");
  if (header.size_class > kMaxSizeClass) return desc_error("size class above 9");
  if (header.sm && !header.am) return desc_error("SM without AM");
  if (!header.am && header.num_ppa != 0) return desc_error("num_ppa without AM");

  bool lenient = false;
  auto fetch = [&](unsigned map, unsigned needed_up_to, Map& out, std::string& fault) -> bool {
    // Map bytes up to this one place it, so each must be sound
    for (unsigned before = 0; before <= map; ++before) {
      if (layout.stored[before] && layout.bad_byte[before]) {
        fault = std::string("bad map-header byte for ") + map_name(before);
        return false;
      }
    }
    if (!layout.stored[map]) return true;
    const DecodedMap decoded =
        decode_map(bits, layout.first_word[map], layout.width[map], layout.length[map]);
    if (decoded.overflow_at >= 0 && static_cast<unsigned>(decoded.overflow_at) <= needed_up_to) {
      fault = std::string(map_name(map)) + " entry passes position 1023";
      return false;
    }
    if (decoded.reached <= needed_up_to) {
      fault = std::string(map_name(map)) + " ends before p";
      return false;
    }
    // A fault past p may or may not be seen, depending on how far the map is read
    if (decoded.reached < kLusPerLb || decoded.overflow_at >= 0) lenient = true;
    out = decoded.bits;
    return true;
  };

  std::string fault;
  Map am(true);
  if (!fetch(kMapAm, p, am, fault)) return desc_error(fault);

  Lookup lookup;
  if (am.get(p)) {
    // Faults in maps this path never reads may or may not be seen
    for (unsigned map = kMapSm; map < kNumMaps; ++map) {
      if (layout.stored[map] && layout.bad_byte[map]) lenient = true;
    }
    Map cm0(true);
    if (!fetch(kMapCm0, p, cm0, fault)) return desc_error(fault);
    const int start = cm0.last(p);
    if (start < 0) return desc_error("cm0 has no one at or before p");
    const unsigned po = cm0.rank(p + 1) - 1;
    const unsigned bo = unit_of(header.bp0);
    uint64_t pua;
    if (bo + po < kLusPerLb) {
      if (header.bp0 == kPuaNull) return desc_error("bp0 is NULL");
      pua = pua_add(header.bp0, po);
    } else {
      if (!header.bp1) return desc_error("offset sum reaches m without BP1");
      if (layout.bp1 == kPuaNull) return desc_error("bp1 is NULL");
      pua = pua_add(layout.bp1, bo + po - kLusPerLb);
    }
    const unsigned slot = p - static_cast<unsigned>(start);
    if (slot > kMaxSlot) return desc_error("slot above 7");
    lookup.status = Status::kOk;
    lookup.pua = pua;
    lookup.slot = slot;
    lookup.lenient = lenient;
    return lookup;
  }

  Map sm = ~am;
  Map cm1(true);
  if (!fetch(kMapSm, p, sm, fault)) return desc_error(fault);
  if (!fetch(kMapCm1, p, cm1, fault)) return desc_error(fault);
  // The ppa sits behind every stored map
  for (unsigned map = 0; map < kNumMaps; ++map) {
    if (layout.stored[map] && layout.bad_byte[map]) {
      return desc_error(std::string("bad map-header byte for ") + map_name(map));
    }
  }
  const int pbase = sm.last(p);
  if (pbase < 0) return desc_error("sm has no one at or before p");
  const unsigned run = sm.rank(p + 1);
  if (run > header.num_ppa) return desc_error("r above num_ppa");
  const uint64_t entry =
      bits.get(uint64_t{layout.ppa_word} * 32 + uint64_t{run - 1} * kPpaEntryBits, kPpaEntryBits);
  const uint64_t base = entry & kPuaMask;
  const unsigned first_slot = static_cast<unsigned>(entry >> kPuaBits);
  lookup.lenient = lenient;
  if (base == kPuaNull) {
    lookup.status = Status::kUnmapped;
    return lookup;
  }
  const unsigned start = static_cast<unsigned>(pbase);
  const unsigned pus = cm1.rank(p + 1) - cm1.rank(start + 1);
  const unsigned slot =
      pus == 0 ? first_slot + (p - start) : p - static_cast<unsigned>(cm1.last(p));
  if (slot > kMaxSlot) return desc_error("slot above 7");
  lookup.status = Status::kOk;
  lookup.pua = pua_add(base, pus);
  lookup.slot = slot;
  return lookup;
}

Parsed parse_descriptor(const WordReader& read) {
  Bits bits(read);
  const Layout layout = read_layout(bits);
  Parsed parsed;
  parsed.header = layout.header;
  parsed.bp1 = layout.bp1;
  parsed.map_header = layout.map_header;
  parsed.stored = layout.stored;
  parsed.width = layout.width;
  parsed.first_word = layout.first_word;
  parsed.ppa_word = layout.ppa_word;

  LbState& state = parsed.state;
  state.lbn = layout.header.lbn;
  state.timestamp = layout.header.timestamp;
  state.bp0 = layout.header.bp0;
  state.bp1 = layout.header.bp1 ? layout.bp1 : kPuaNull;

  bool placed = true;
  std::array<Map*, kNumMaps> maps{&state.am, &state.cm0, &state.sm, &state.cm1};
  for (unsigned map = 0; map < kNumMaps; ++map) {
    if (!layout.stored[map]) continue;
    if (layout.bad_byte[map]) {
      parsed.structural_faults.push_back(std::string("bad map-header byte for ") + map_name(map));
      placed = false;
      continue;
    }
    if (!placed) continue;
    const DecodedMap decoded =
        decode_map(bits, layout.first_word[map], layout.width[map], layout.length[map]);
    if (decoded.overflow_at >= 0) {
      parsed.structural_faults.push_back(std::string(map_name(map)) + " entry passes 1023");
    } else if (decoded.reached < kLusPerLb) {
      parsed.structural_faults.push_back(std::string(map_name(map)) + " runs short of 1024");
    }
    *maps[map] = decoded.bits;
  }
  if (!layout.stored[kMapSm]) state.sm = ~state.am;

  unsigned words = layout.ppa_word;
  if (layout.header.am) {
    const unsigned entries = layout.header.num_ppa;
    for (unsigned i = 0; i < entries; ++i) {
      const uint64_t entry =
          bits.get(uint64_t{layout.ppa_word} * 32 + uint64_t{i} * kPpaEntryBits, kPpaEntryBits);
      state.ppa.push_back({entry & kPuaMask, static_cast<unsigned>(entry >> kPuaBits)});
    }
    words += static_cast<unsigned>((uint64_t{entries} * kPpaEntryBits + 31) / 32);
  }
  parsed.total_words = words;
  return parsed;
}

std::string to_hex(const std::vector<uint32_t>& words) {
  std::ostringstream out;
  for (size_t i = 0; i < words.size(); ++i) {
    char text[16];
    std::snprintf(text, sizeof(text), "%08x", words[i]);
    out << (i ? " " : "") << text;
  }
  return out.str();
}

}  // namespace thb::ref
