// Update engine reference: group application and canonical form
#include "update_ref.h"

#include <cstdio>
#include <stdexcept>

namespace thb::ref {

const char* commit_status_name(unsigned status) {
  switch (status) {
    case kRspOk:
      return "RspOk";
    case kRspErrDesc:
      return "RspErrDesc";
    case kRspErrMem:
      return "RspErrMem";
    case kRspErrHeap:
      return "RspErrHeap";
    default:
      return "?";
  }
}

void BlockCounts::add(const BlockCounts& other) {
  for (const auto& [pb, count] : other.committed) committed[pb] += count;
  for (const auto& [pb, count] : other.invalidated) invalidated[pb] += count;
}

namespace {

std::string diff_one(const char* what, const std::map<uint64_t, uint64_t>& want,
                     const std::map<uint64_t, uint64_t>& got) {
  auto value = [](const std::map<uint64_t, uint64_t>& counts, uint64_t pb) -> uint64_t {
    auto found = counts.find(pb);
    return found == counts.end() ? 0 : found->second;
  };
  std::map<uint64_t, bool> pbs;
  for (const auto& item : want) pbs[item.first] = true;
  for (const auto& item : got) pbs[item.first] = true;
  for (const auto& item : pbs) {
    const uint64_t expected = value(want, item.first);
    const uint64_t seen = value(got, item.first);
    if (expected != seen) {
      return std::string(what) + " on PB 0x" + [&] {
        char text[24];
        std::snprintf(text, sizeof(text), "%llx", static_cast<unsigned long long>(item.first));
        return std::string(text);
      }() + ": expected " + std::to_string(expected) + " LUs, seen " + std::to_string(seen);
    }
  }
  return "";
}

// b continues a's run: both unmapped, the next slot of one PU, or slot 0 of
// the next PU of the same PB
bool continues(const Location& a, const Location& b) {
  if (!a.mapped || !b.mapped) return !a.mapped && !b.mapped;
  if (a.pua == b.pua) return b.slot == a.slot + 1;
  return b.slot == 0 && unit_of(a.pua) < kLusPerLb - 1 && b.pua == a.pua + 1;
}

struct Run {
  unsigned first = 0;
  unsigned last = 0;
  Location start;
  Location end;
};

}  // namespace

std::string compare_counts(const BlockCounts& want, const BlockCounts& got) {
  std::string text = diff_one("BlkCommitted", want.committed, got.committed);
  if (text.empty()) text = diff_one("BlkInvalidate", want.invalidated, got.invalidated);
  return text;
}

FlatLb flatten(const std::optional<LbState>& state) {
  FlatLb flat;
  for (unsigned p = 0; p < kLusPerLb; ++p) flat[p] = state ? translate(*state, p) : Location{};
  return flat;
}

LbState canonical_state(uint32_t lbn, uint32_t timestamp, const LbState* block_source,
                        const Map& block_mapped, const FlatLb& flat) {
  LbState state;
  state.lbn = lbn & kLbnMask;
  state.timestamp = timestamp & ((1u << kTimestampBits) - 1);
  state.sm.fill(false);
  state.cm1.fill(true);

  // Block part kept while any position still uses it
  if (block_source != nullptr && block_source->bp0 != kPuaNull && !block_mapped.none()) {
    state.am = block_mapped;
    state.bp0 = block_source->bp0;
    state.bp1 = block_source->bp1;
    state.cm0 = block_source->cm0;
  } else {
    state.am.fill(false);
  }

  // Maximal page-mapped runs
  std::vector<Run> runs;
  for (unsigned p = 0; p < kLusPerLb; ++p) {
    if (state.am.get(p)) continue;
    const bool joins = !runs.empty() && runs.back().last + 1 == p && continues(runs.back().end, flat[p]);
    if (joins) {
      Run& run = runs.back();
      if (flat[p].mapped && flat[p].pua == run.end.pua) state.cm1.set(p, false);
      run.last = p;
      run.end = flat[p];
    } else {
      runs.push_back(Run{p, p, flat[p], flat[p]});
    }
  }
  for (const Run& run : runs) {
    state.sm.set(run.first);
    state.ppa.push_back(run.start.mapped ? PpaEntry{run.start.pua, run.start.slot}
                                         : PpaEntry{kPuaNull, 0});
  }

  // Block form: every position mapped, one run from slot 0, or two from slot 0
  // cut exactly at the end of the first run's PB
  if (!state.am.none()) return state;
  bool block_form = !runs.empty() && runs.size() <= 2;
  for (const Run& run : runs) block_form = block_form && run.start.mapped && run.start.slot == 0;
  if (block_form && runs.size() == 2) {
    block_form = unit_of(runs[0].end.pua) == kLusPerLb - 1 && unit_of(runs[1].start.pua) == 0;
  }
  if (!block_form) return state;

  LbState block;
  block.lbn = state.lbn;
  block.timestamp = state.timestamp;
  block.bp0 = runs[0].start.pua;
  if (runs.size() == 2) block.bp1 = runs[1].start.pua;
  block.cm0 = state.cm1;
  return block;
}

namespace {

void count_commits(const std::vector<UpdLu>& group, BlockCounts& blocks) {
  for (const UpdLu& lu : group) ++blocks.committed[pb_of(lu.pua)];
}

}  // namespace

GroupResult fail_group(const std::optional<LbState>& old, const std::vector<UpdLu>& group,
                       unsigned status) {
  GroupResult result;
  result.outcome = GroupOutcome::kFailed;
  result.state = old;
  result.applied.assign(group.size(), false);
  count_commits(group, result.blocks);
  for (const UpdLu& lu : group) {
    ++result.blocks.invalidated[pb_of(lu.pua)];
    if (lu.stream == kStreamHost) result.commits.push_back({lu.tag, status, 0, 0});
  }
  return result;
}

GroupResult apply_group(const std::optional<LbState>& old, const std::vector<UpdLu>& group,
                        uint32_t timestamp, uint32_t dir_entry) {
  if (group.empty()) throw std::runtime_error("empty group");
  const uint32_t lbn = static_cast<uint32_t>(group.front().lpn >> kPosBits) & kLbnMask;
  for (const UpdLu& lu : group) {
    if ((static_cast<uint32_t>(lu.lpn >> kPosBits) & kLbnMask) != lbn) {
      throw std::runtime_error("group spans LBs");
    }
  }

  GroupResult result;
  // A scrub group with scrub_dir 0 has no directory check, as a GC group
  if (group.front().stream == kStreamScrub && group.front().scrub_dir != 0 &&
      group.front().scrub_dir != dir_entry) {
    result = fail_group(old, group, kRspOk);
    result.outcome = GroupOutcome::kCasFailed;
    return result;
  }

  const FlatLb before = flatten(old);
  FlatLb after = before;
  Map block_mapped = old ? old->am : Map(false);
  result.applied.assign(group.size(), false);
  count_commits(group, result.blocks);

  for (size_t i = 0; i < group.size(); ++i) {
    const UpdLu& lu = group[i];
    const unsigned p = static_cast<unsigned>(lu.lpn & (kLusPerLb - 1));
    const Location& now = before[p];
    bool apply = lu.stream == kStreamHost;
    if (!apply) apply = now.mapped && now.pua == lu.src_pua && now.slot == lu.src_slot;
    if (apply) {
      result.applied[i] = true;
      result.any_applied = true;
      if (now.mapped) ++result.blocks.invalidated[pb_of(now.pua)];
      after[p] = Location{true, lu.pua & kPuaMask, lu.slot};
      block_mapped.set(p, false);
    } else {
      ++result.blocks.invalidated[pb_of(lu.pua)];
    }
    if (lu.stream == kStreamHost) result.commits.push_back({lu.tag, kRspOk, lu.pua, lu.slot});
  }

  result.outcome = GroupOutcome::kWritten;
  result.state = canonical_state(lbn, timestamp, old ? &*old : nullptr, block_mapped, after);
  result.words = encode(*result.state);
  return result;
}

unsigned words_class(const std::vector<uint32_t>& words) {
  return size_class_for(static_cast<unsigned>(words.size() * 4));
}

}  // namespace thb::ref
