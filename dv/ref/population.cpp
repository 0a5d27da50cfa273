// LB populations, canonical states and corruptions
#include "population.h"

#include <algorithm>
#include <cassert>
#include <cmath>
#include <stdexcept>

namespace thb::ref {

// ---------------------------------------------------------------------------
// Random numbers and sizes
// ---------------------------------------------------------------------------

uint64_t Rng::next() {
  state_ += 0x9e3779b97f4a7c15ull;
  uint64_t z = state_;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double Rng::normal() {
  const double u1 = std::max(uniform(), 1e-12);
  const double u2 = uniform();
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(6.283185307179586 * u2);
}

unsigned SizeModel::next() {
  if (rng_.chance(incompressible_)) return kPuBytes;

  // zstd compresses harder than lz4 and spreads wider
  const bool zstd = rng_.chance(0.6);
  const double mean = zstd ? std::log(2.6) : std::log(1.8);
  const double spread = zstd ? 0.45 : 0.35;
  const double ratio = std::exp(mean + spread * rng_.normal());
  if (ratio < 1.02) return kPuBytes;
  const long size = std::lround(kPuBytes / ratio);
  return static_cast<unsigned>(std::clamp<long>(size, 64, kPuBytes - 1));
}

// ---------------------------------------------------------------------------
// Flash placement
// ---------------------------------------------------------------------------

Flash::Flash(uint64_t first_pb, uint64_t seed, unsigned pb_gap)
    : rng_(seed), pb_gap_(pb_gap), pb_(first_pb) {}

void Flash::advance() {
  if (++unit_ == kLusPerLb) {
    unit_ = 0;
    pb_ += 1 + rng_.below(pb_gap_);
  }
}

std::vector<Location> Flash::program_batch(const std::vector<unsigned>& sizes) {
  std::vector<Location> placed;
  unsigned bytes = 0;
  unsigned count = 0;
  for (unsigned size : sizes) {
    assert(size >= 1 && size <= kPuBytes);
    if (count != 0 && (bytes + size > kPuBytes || count == kMaxLusPerPu)) {
      advance();
      bytes = 0;
      count = 0;
    }
    placed.push_back({true, make_pua(pb_, unit_), count});
    bytes += size;
    ++count;
  }
  if (count != 0) advance();
  return placed;
}

// ---------------------------------------------------------------------------
// Canonical state
// ---------------------------------------------------------------------------

namespace {

// b continues the run of a: same PU at the next slot, or slot 0 of the next
// PU in the same PB; unmapped positions continue each other
bool follows(const Location& a, const Location& b) {
  if (!a.mapped && !b.mapped) return true;
  if (a.mapped != b.mapped) return false;
  if (b.pua == a.pua && b.slot == a.slot + 1) return true;
  return b.slot == 0 && b.pua == a.pua + 1 && pb_of(b.pua) == pb_of(a.pua);
}

}  // namespace

LbState build_state(uint32_t lbn, uint32_t timestamp, const FlatLb& flat, const BlockPart& block,
                    const Map& block_mapped) {
  LbState state;
  state.lbn = lbn;
  state.timestamp = timestamp & ((1u << kTimestampBits) - 1);
  const bool has_block = block.present() && !block_mapped.none();
  if (has_block) {
    state.bp0 = block.bp0;
    state.cm0 = block.cm0;
    state.am = block_mapped;
    if (state.needs_bp1()) state.bp1 = block.bp1;
  } else {
    state.am.fill(false);
  }

  // Page-mapped runs
  state.sm.fill(false);
  state.cm1.fill(true);
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    if (state.am.get(p)) continue;
    const bool start = p == 0 || state.am.get(p - 1) || !follows(flat[p - 1], flat[p]);
    if (start) {
      state.sm.set(p);
      state.ppa.push_back(flat[p].mapped ? PpaEntry{flat[p].pua, flat[p].slot}
                                         : PpaEntry{kPuaNull, 0});
    } else if (flat[p].mapped && flat[p].pua == flat[p - 1].pua) {
      state.cm1.set(p, false);
    }
  }
  if (has_block) return state;

  // Block-form rewrite of one run from slot 0, or two cut at a PB end
  const auto& runs = state.ppa;
  bool all_mapped = std::all_of(runs.begin(), runs.end(),
                                [](const PpaEntry& entry) { return entry.pua != kPuaNull; });
  if (!all_mapped || runs.empty() || runs.size() > 2 || runs[0].slot != 0) return state;
  if (runs.size() == 2) {
    const unsigned second = static_cast<unsigned>(state.sm.select(1));
    if (runs[1].slot != 0 || unit_of(flat[second - 1].pua) != kLusPerLb - 1 ||
        unit_of(runs[1].pua) != 0) {
      return state;
    }
  }
  LbState block_form;
  block_form.lbn = state.lbn;
  block_form.timestamp = state.timestamp;
  block_form.bp0 = runs[0].pua;
  block_form.cm0 = state.cm1;
  if (runs.size() == 2) block_form.bp1 = runs[1].pua;
  return block_form;
}

BlockPart block_part_from(const FlatLb& flat) {
  const LbState state = build_state(0, 0, flat, BlockPart{}, Map(false));
  BlockPart block;
  if (!state.am.all_ones()) return block;
  block.bp0 = state.bp0;
  block.bp1 = state.bp1;
  block.cm0 = state.cm0;
  return block;
}

// ---------------------------------------------------------------------------
// Population
// ---------------------------------------------------------------------------

LbRecord& Population::add(uint32_t lbn, const FlatLb& flat, const LbState& state,
                          const EncodeOptions& options, const std::string& label) {
  LbRecord& record = records_[lbn];
  record.lbn = lbn;
  record.flat = std::make_shared<const FlatLb>(flat);
  record.state = state;
  record.options = options;
  record.words = encode(state, options);
  record.corrupt = false;
  record.label = label;
  return record;
}

LbRecord& Population::add_words(uint32_t lbn, std::vector<uint32_t> words,
                                const std::string& label) {
  LbRecord& record = records_[lbn];
  record.lbn = lbn;
  record.flat.reset();
  record.words = std::move(words);
  record.corrupt = true;
  record.label = label;
  return record;
}

void Population::add_missing(uint32_t lbn, const std::string& label) {
  LbRecord& record = records_[lbn];
  record.lbn = lbn;
  record.flat.reset();
  record.words.clear();
  record.corrupt = false;
  record.label = label;
}

const LbRecord* Population::find(uint32_t lbn) const {
  auto it = records_.find(lbn);
  return it == records_.end() ? nullptr : &it->second;
}

LbRecord* Population::find(uint32_t lbn) {
  auto it = records_.find(lbn);
  return it == records_.end() ? nullptr : &it->second;
}

Location Population::expected(uint64_t lpn) const {
  const LbRecord* record = find(static_cast<uint32_t>(lpn >> kPosBits));
  if (record == nullptr || !record->flat) return Location{};
  return (*record->flat)[lpn & (kLusPerLb - 1)];
}

// ---------------------------------------------------------------------------
// Builders
// ---------------------------------------------------------------------------

namespace {

FlatLb unmapped_lb() {
  FlatLb flat;
  flat.fill(Location{});
  return flat;
}

// LUs written in order with the block part starting at start; the PB that
// follows start's PB is next_pb
FlatLb write_in_order(uint64_t start, uint64_t next_pb, const std::vector<unsigned>& sizes) {
  FlatLb flat = unmapped_lb();
  uint64_t pb = pb_of(start);
  unsigned unit = unit_of(start);
  unsigned bytes = 0;
  unsigned count = 0;
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    if (count != 0 && (bytes + sizes[p] > kPuBytes || count == kMaxLusPerPu)) {
      bytes = 0;
      count = 0;
      if (++unit == kLusPerLb) {
        unit = 0;
        pb = next_pb;
      }
    }
    flat[p] = {true, make_pua(pb, unit), count};
    bytes += sizes[p];
    ++count;
  }
  return flat;
}

}  // namespace

Built build_block_form(uint32_t lbn, uint64_t start, uint64_t next_pb, uint32_t timestamp) {
  return build_compressed_block(lbn, start, next_pb, std::vector<unsigned>(kLusPerLb, kPuBytes),
                                timestamp);
}

Built build_compressed_block(uint32_t lbn, uint64_t start, uint64_t next_pb,
                             const std::vector<unsigned>& sizes, uint32_t timestamp) {
  Built built;
  built.flat = write_in_order(start, next_pb, sizes);
  built.state = build_state(lbn, timestamp, built.flat, BlockPart{}, Map(false));
  return built;
}

Built build_overwritten(uint32_t lbn, Flash& flash, SizeModel& sizes,
                        const std::vector<unsigned>& positions, uint32_t timestamp, bool fresh) {
  Built built;
  built.flat = unmapped_lb();
  BlockPart block;
  if (!fresh) {
    for (unsigned first = 0; first < kLusPerLb; first += 64) {
      std::vector<unsigned> batch;
      for (unsigned i = 0; i < 64; ++i) batch.push_back(sizes.next());
      const std::vector<Location> placed = flash.program_batch(batch);
      for (unsigned i = 0; i < 64; ++i) built.flat[first + i] = placed[i];
    }
    block = block_part_from(built.flat);
  }

  // Overwrites in batches of up to 64, each sorted, with LUs of other LBs
  // packed around them now and then
  Rng rng(uint64_t{lbn} * 7919 + timestamp);
  Map block_mapped(block.present());
  size_t next = 0;
  while (next < positions.size()) {
    const size_t count = std::min<size_t>(positions.size() - next, rng.range(1, 64));
    std::vector<unsigned> batch(positions.begin() + next, positions.begin() + next + count);
    std::sort(batch.begin(), batch.end());
    batch.erase(std::unique(batch.begin(), batch.end()), batch.end());
    const unsigned before = rng.chance(0.5) ? rng.below(4) : 0;
    const unsigned after = rng.chance(0.5) ? rng.below(4) : 0;
    std::vector<unsigned> batch_sizes;
    for (unsigned i = 0; i < before + batch.size() + after; ++i)
      batch_sizes.push_back(sizes.next());
    const std::vector<Location> placed = flash.program_batch(batch_sizes);
    for (size_t i = 0; i < batch.size(); ++i) {
      built.flat[batch[i]] = placed[before + i];
      block_mapped.set(batch[i], false);
    }
    next += count;
  }
  built.state = build_state(lbn, timestamp, built.flat, block, block_mapped);
  return built;
}

std::vector<unsigned> striped_positions(Rng& rng, unsigned width) {
  std::vector<unsigned> positions;
  const unsigned low = (1u << width) + 1;
  const unsigned high = 1u << (width + 1);
  bool overwrite = rng.chance(0.5);
  unsigned p = 0;
  while (p < kLusPerLb) {
    const unsigned length = std::min(rng.range(low, high), kLusPerLb - p);
    if (overwrite) {
      for (unsigned i = 0; i < length; ++i) positions.push_back(p + i);
    }
    p += length;
    overwrite = !overwrite;
  }
  return positions;
}

Built build_worst_case(uint32_t lbn, Rng& rng, uint32_t timestamp) {
  Built built;
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    Location& location = built.flat[p];
    do {
      location = {true, make_pua(0x40000 + rng.below(0x10000), rng.below(kLusPerLb)),
                  rng.below(kMaxSlot + 1)};
    } while (p != 0 && follows(built.flat[p - 1], location));
  }
  built.state = build_state(lbn, timestamp, built.flat, BlockPart{}, Map(false));

  // A stale block part that reaches into a second PB keeps cm0 and bp1 stored
  built.state.bp0 = make_pua(0x777, 1000);
  built.state.bp1 = make_pua(0x779, 0);
  for (unsigned p = 0; p < kLusPerLb; ++p) built.state.cm0.set(p, (p & 1) == 0);
  built.options.force_am = true;
  built.options.force_cm = true;
  built.options.force_sm = true;
  built.options.force_bp1 = true;
  built.options.width = {0, 0, 0, 0};
  return built;
}

Built build_cut_pu(uint32_t lbn, Flash& flash, Rng& rng, uint32_t timestamp) {
  Built built;
  built.flat = unmapped_lb();

  // Three groups in one batch: 8 LUs, 8 LUs and 16 LUs of 500 bytes, so
  // every PU holds 8 (the first may start behind LUs of another LB)
  const unsigned group_a = rng.range(1, 200);
  const unsigned group_b = rng.range(300, 500);
  const unsigned group_c = rng.range(600, 1000);
  const unsigned foreign = rng.below(4);
  std::vector<unsigned> written;
  for (unsigned i = 0; i < 8; ++i) written.push_back(group_a + i);
  for (unsigned i = 0; i < 8; ++i) written.push_back(group_b + i);
  for (unsigned i = 0; i < 16; ++i) written.push_back(group_c + i);
  std::vector<Location> placed =
      flash.program_batch(std::vector<unsigned>(foreign + written.size(), 500));
  for (size_t i = 0; i < written.size(); ++i) built.flat[written[i]] = placed[foreign + i];

  // Cut every PU in the middle
  const std::vector<unsigned> cut{group_a,     group_a + 2, group_a + 4, group_a + 6,
                                  group_b + 1, group_b + 3, group_b + 5, group_c + 2};
  placed = flash.program_batch(std::vector<unsigned>(cut.size(), 500));
  for (size_t i = 0; i < cut.size(); ++i) built.flat[cut[i]] = placed[i];

  built.state = build_state(lbn, timestamp, built.flat, BlockPart{}, Map(false));
  return built;
}

std::vector<Built> build_mixed_trace(uint32_t first_lbn, unsigned count, double fraction,
                                     uint64_t seed, uint64_t first_pb) {
  Flash flash(first_pb, seed);
  SizeModel sizes(seed ^ 0x5a5a5a5aull);
  Rng rng(seed + 1);
  std::vector<FlatLb> flats(count, unmapped_lb());
  std::vector<BlockPart> blocks(count);

  // Sequential fill in batches of 64
  for (unsigned lb = 0; lb < count; ++lb) {
    for (unsigned first = 0; first < kLusPerLb; first += 64) {
      std::vector<unsigned> batch;
      for (unsigned i = 0; i < 64; ++i) batch.push_back(sizes.next());
      const std::vector<Location> placed = flash.program_batch(batch);
      for (unsigned i = 0; i < 64; ++i) flats[lb][first + i] = placed[i];
    }
    blocks[lb] = block_part_from(flats[lb]);
  }

  // Overwrites of distinct LUs in random order, batches of 64 sorted by LPN
  std::vector<uint32_t> order(count * kLusPerLb);
  for (uint32_t i = 0; i < order.size(); ++i) order[i] = i;
  for (size_t i = order.size() - 1; i > 0; --i) std::swap(order[i], order[rng.below(i + 1)]);
  order.resize(static_cast<size_t>(fraction * order.size()));
  std::vector<Map> block_mapped;
  for (unsigned lb = 0; lb < count; ++lb) block_mapped.emplace_back(blocks[lb].present());
  for (size_t first = 0; first < order.size(); first += 64) {
    const size_t end = std::min(order.size(), first + 64);
    std::vector<uint32_t> batch(order.begin() + first, order.begin() + end);
    std::sort(batch.begin(), batch.end());
    std::vector<unsigned> batch_sizes;
    for (size_t i = 0; i < batch.size(); ++i) batch_sizes.push_back(sizes.next());
    const std::vector<Location> placed = flash.program_batch(batch_sizes);
    for (size_t i = 0; i < batch.size(); ++i) {
      const unsigned lb = batch[i] / kLusPerLb;
      const unsigned p = batch[i] % kLusPerLb;
      flats[lb][p] = placed[i];
      block_mapped[lb].set(p, false);
    }
  }

  std::vector<Built> built(count);
  for (unsigned lb = 0; lb < count; ++lb) {
    built[lb].flat = flats[lb];
    built[lb].state =
        build_state(first_lbn + lb, 0x100000 + lb, flats[lb], blocks[lb], block_mapped[lb]);
  }
  return built;
}

// ---------------------------------------------------------------------------
// Corruptors
// ---------------------------------------------------------------------------

const char* corruption_name(Corruption corruption) {
  switch (corruption) {
    case Corruption::kLbnMismatch:
      return "lbn_mismatch";
    case Corruption::kSizeClass:
      return "size_class";
    case Corruption::kSmWithoutAm:
      return "sm_without_am";
    case Corruption::kNumPpaWithoutAm:
      return "num_ppa_without_am";
    case Corruption::kBadMapByteWidth:
      return "map_byte_plain_with_length";
    case Corruption::kBadMapByteLength:
      return "map_byte_rle_without_length";
    case Corruption::kRunsShort:
      return "runs_short";
    case Corruption::kRunsLong:
      return "runs_long";
    case Corruption::kRunAboveNumPpa:
      return "run_above_num_ppa";
    case Corruption::kOffsetSumNoBp1:
      return "offset_sum_without_bp1";
    case Corruption::kNullBp0:
      return "null_bp0";
    case Corruption::kCm0NoLeadingOne:
      return "cm0_no_leading_one";
    case Corruption::kSmNoLeadingOne:
      return "sm_no_leading_one";
    case Corruption::kSlotAboveSeven:
      return "slot_above_seven";
  }
  return "?";
}

std::vector<Corruption> all_corruptions() {
  return {Corruption::kLbnMismatch,     Corruption::kSizeClass,       Corruption::kSmWithoutAm,
          Corruption::kNumPpaWithoutAm, Corruption::kBadMapByteWidth, Corruption::kBadMapByteLength,
          Corruption::kRunsShort,       Corruption::kRunsLong,        Corruption::kRunAboveNumPpa,
          Corruption::kOffsetSumNoBp1,  Corruption::kNullBp0,         Corruption::kCm0NoLeadingOne,
          Corruption::kSmNoLeadingOne,  Corruption::kSlotAboveSeven};
}

namespace {

// A partly overwritten, compressed LB: every map stored, most run-length
Built mixed_lb(uint32_t lbn, Rng& rng) {
  Flash flash(0x2000 + rng.below(0x1000), rng.next());
  SizeModel sizes(rng.next());
  std::vector<unsigned> positions;
  const unsigned count = rng.range(20, 120);
  for (unsigned i = 0; i < count; ++i) positions.push_back(rng.below(kLusPerLb));
  return build_overwritten(lbn, flash, sizes, positions, rng.below(1u << 28), false);
}

Built straddling_block(uint32_t lbn, Rng& rng, bool compressed) {
  std::vector<unsigned> sizes(kLusPerLb, kPuBytes);
  SizeModel model(rng.next());
  if (compressed) {
    for (auto& size : sizes) size = model.next();
  }
  const uint64_t pb = 0x3000 + rng.below(0x1000);
  return build_compressed_block(lbn, make_pua(pb, rng.range(600, 1000)), pb + 5, sizes,
                                rng.below(1u << 28));
}

// A stored run-length map of a mixed LB, picked at random
unsigned pick_rle_map(const Built& built, Rng& rng, unsigned& width) {
  const std::vector<uint32_t> words = encode(built.state, built.options);
  const Parsed parsed = parse_descriptor(vector_reader(words));
  std::vector<unsigned> candidates;
  for (unsigned map = 0; map < kNumMaps; ++map) {
    if (parsed.stored[map] && parsed.width[map] != 0) candidates.push_back(map);
  }
  if (candidates.empty()) throw std::runtime_error("no run-length map to corrupt");
  const unsigned map = candidates[rng.below(static_cast<unsigned>(candidates.size()))];
  width = parsed.width[map];
  return map;
}

const Map& map_of(const LbState& state, unsigned map) {
  switch (map) {
    case kMapAm:
      return state.am;
    case kMapCm0:
      return state.cm0;
    case kMapSm:
      return state.sm;
    default:
      return state.cm1;
  }
}

}  // namespace

namespace {

std::vector<uint32_t> corrupt_once(uint32_t lbn, Corruption corruption, Rng& rng) {
  Built built = mixed_lb(lbn, rng);
  std::vector<uint32_t> words;
  switch (corruption) {
    case Corruption::kLbnMismatch: {
      words = encode(built.state, built.options);
      Header header = read_header(words);
      header.lbn = (lbn + 1 + rng.below(1000)) & kLbnMask;
      write_header(words, header);
      break;
    }
    case Corruption::kSizeClass:
      built.options.size_class = static_cast<int>(rng.range(kMaxSizeClass + 1, 15));
      words = encode(built.state, built.options);
      break;
    case Corruption::kSmWithoutAm: {
      built = straddling_block(lbn, rng, true);
      words = encode(built.state, built.options);
      Header header = read_header(words);
      header.sm = true;
      write_header(words, header);
      break;
    }
    case Corruption::kNumPpaWithoutAm: {
      built = straddling_block(lbn, rng, false);
      words = encode(built.state, built.options);
      Header header = read_header(words);
      header.num_ppa = rng.range(1, 100);
      write_header(words, header);
      break;
    }
    case Corruption::kBadMapByteWidth:
    case Corruption::kBadMapByteLength: {
      words = encode(built.state, built.options);
      const Parsed parsed = parse_descriptor(vector_reader(words));
      std::vector<unsigned> stored;
      for (unsigned map = 0; map < kNumMaps; ++map) {
        if (parsed.stored[map]) stored.push_back(map);
      }
      const unsigned map = stored[rng.below(static_cast<unsigned>(stored.size()))];
      const unsigned byte =
          corruption == Corruption::kBadMapByteWidth ? (rng.range(1, 31) << 3) : rng.range(1, 7);
      const unsigned index = parsed.header.bp1 ? 6 : 4;
      words[index] = (words[index] & ~(0xffu << (8 * map))) | (byte << (8 * map));
      break;
    }
    case Corruption::kRunsShort: {
      unsigned width = 0;
      const unsigned map = pick_rle_map(built, rng, width);
      RleEntries entries = rle_entries(map_of(built.state, map), width);
      const size_t keep = entries.size() - std::max<size_t>(1, entries.size() / 3);
      entries.resize(std::max<size_t>(keep, 1));
      built.options.code[map] = encode_map_rle_entries(entries, width);
      words = encode(built.state, built.options);
      break;
    }
    case Corruption::kRunsLong: {
      // Grow one entry so that the runs pass 1,023 inside an entry; a prefix
      // that lands exactly on 1,024 would end the map cleanly instead
      unsigned width = 0;
      const unsigned map = pick_rle_map(built, rng, width);
      RleEntries entries = rle_entries(map_of(built.state, map), width);
      const unsigned longest = 1u << (width + 1);
      std::vector<size_t> growable;
      for (size_t i = 0; i < entries.size(); ++i) {
        if (entries[i].second < longest) growable.push_back(i);
      }
      if (growable.empty()) {
        entries.emplace_back(false, 2);
      } else {
        auto& entry = entries[growable[rng.below(static_cast<unsigned>(growable.size()))]];
        entry.second = rng.range(entry.second + 1, longest);
      }
      unsigned sum = 0;
      for (const auto& entry : entries) {
        sum += entry.second;
        if (sum == kLusPerLb) return {};
      }
      built.options.code[map] = encode_map_rle_entries(entries, width);
      words = encode(built.state, built.options);
      break;
    }
    case Corruption::kRunAboveNumPpa: {
      if (built.state.sm.count() < 3) return {};
      words = encode(built.state, built.options);
      Header header = read_header(words);
      header.num_ppa -= rng.range(1, std::min(header.num_ppa - 1, 10u));
      write_header(words, header);
      break;
    }
    case Corruption::kOffsetSumNoBp1:
      built = straddling_block(lbn, rng, rng.chance(0.5));
      built.options.omit_bp1 = true;
      words = encode(built.state, built.options);
      break;
    case Corruption::kNullBp0:
      built.state.bp0 = kPuaNull;
      words = encode(built.state, built.options);
      break;
    case Corruption::kCm0NoLeadingOne: {
      built = straddling_block(lbn, rng, true);
      const unsigned first = rng.range(1, 40);
      for (unsigned p = 0; p < first; ++p) built.state.cm0.set(p, false);
      built.state.cm0.set(first);
      words = encode(built.state, built.options);
      break;
    }
    case Corruption::kSmNoLeadingOne: {
      const int first = built.state.sm.select(0);
      if (first < 0) return {};
      built.state.sm.set(static_cast<unsigned>(first), false);
      built.state.ppa.erase(built.state.ppa.begin());
      built.options.force_sm = true;
      words = encode(built.state, built.options);
      break;
    }
    case Corruption::kSlotAboveSeven:
      if (rng.chance(0.5)) {
        // Ten LUs counted into one block PU
        built = straddling_block(lbn, rng, false);
        const unsigned start = rng.range(0, kLusPerLb - 11);
        for (unsigned p = start + 1; p < start + 10; ++p) built.state.cm0.set(p, false);
      } else {
        // Runs that start in slot 7 and keep their second LU in that PU
        for (unsigned run = 0; run < built.state.ppa.size(); ++run) {
          if (built.state.ppa[run].pua == kPuaNull) continue;
          built.state.ppa[run].slot = kMaxSlot;
          const unsigned start = static_cast<unsigned>(built.state.sm.select(run));
          if (start + 1 < kLusPerLb && !built.state.am.get(start + 1) &&
              !built.state.sm.get(start + 1)) {
            built.state.cm1.set(start + 1, false);
          }
        }
      }
      words = encode(built.state, built.options);
      break;
  }
  return words;
}

}  // namespace

std::vector<uint32_t> build_corrupt(uint32_t lbn, Corruption corruption, Rng& rng) {
  // Retry until some position must answer RspErrDesc
  for (unsigned attempt = 0; attempt < 100; ++attempt) {
    const std::vector<uint32_t> words = corrupt_once(lbn, corruption, rng);
    if (words.empty()) continue;
    const WordReader read = vector_reader(words);
    for (unsigned p = 0; p < kLusPerLb; ++p) {
      if (lookup_descriptor(read, lbn, p).status == Status::kErrDesc) return words;
    }
  }
  throw std::runtime_error(std::string("no corrupt descriptor built for ") +
                           corruption_name(corruption));
}

}  // namespace thb::ref
