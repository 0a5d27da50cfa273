// Reference model of the update engine: an LB group applied to a descriptor
#ifndef THB_UPDATE_REF_H
#define THB_UPDATE_REF_H

#include <cstdint>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "thb_ref.h"

namespace thb::ref {

// Streams of thb_stream_e
enum UpdStream : unsigned { kStreamHost = 0, kStreamGc = 1, kStreamScrub = 2 };

// Response codes of thb_rsp_status_e that a commit can carry
enum CommitStatus : unsigned { kRspOk = 0, kRspErrDesc = 4, kRspErrMem = 5, kRspErrHeap = 6 };
const char* commit_status_name(unsigned status);

// One LU of thb_upd_lu_t
struct UpdLu {
  unsigned stream = kStreamHost;
  unsigned tag = 0;
  uint64_t lpn = 0;
  uint64_t pua = kPuaNull;
  unsigned slot = 0;
  uint64_t src_pua = kPuaNull;
  unsigned src_slot = 0;
  uint32_t scrub_dir = 0;
};

struct CommitRecord {
  unsigned tag = 0;
  unsigned status = kRspOk;
  uint64_t pua = 0;
  unsigned slot = 0;
};

// LUs per PB of the block-table operations, summed
struct BlockCounts {
  std::map<uint64_t, uint64_t> committed;
  std::map<uint64_t, uint64_t> invalidated;
  void add(const BlockCounts& other);
  bool operator==(const BlockCounts& other) const {
    return committed == other.committed && invalidated == other.invalidated;
  }
};

// First difference between two sums, or an empty string
std::string compare_counts(const BlockCounts& want, const BlockCounts& got);

enum class GroupOutcome {
  kWritten,    // a new descriptor replaces the old one
  kCasFailed,  // scrub group whose recorded entry no longer matches
  kFailed,     // memory, descriptor or heap error: old mapping kept
};

struct GroupResult {
  GroupOutcome outcome = GroupOutcome::kWritten;
  std::optional<LbState> state;  // LB state after the group (nullopt: no descriptor)
  std::vector<uint32_t> words;   // the new descriptor when written
  std::vector<bool> applied;     // per LU of the group
  bool any_applied = false;
  std::vector<CommitRecord> commits;  // host LUs, in group order
  BlockCounts blocks;
};

// Location of every position; an LB without a descriptor is all unmapped
FlatLb flatten(const std::optional<LbState>& state);

// Canonical state of "Updates and canonical form" from the block part of
// block_source (kept where block_mapped has ones) and the location of every
// other position. Written apart from population.cpp's build_state, so that the
// two can be checked against each other.
LbState canonical_state(uint32_t lbn, uint32_t timestamp, const LbState* block_source,
                        const Map& block_mapped, const FlatLb& flat);

// Applies a group of one LB. old is the current state (nullopt for directory
// entry 0) and dir_entry the entry the directory holds, against which a scrub
// group's CAS is judged.
GroupResult apply_group(const std::optional<LbState>& old, const std::vector<UpdLu>& group,
                        uint32_t timestamp, uint32_t dir_entry);

// The same group failing with a memory, descriptor or heap error
GroupResult fail_group(const std::optional<LbState>& old, const std::vector<UpdLu>& group,
                       unsigned status);

// Heap size class of the descriptor words
unsigned words_class(const std::vector<uint32_t>& words);

}  // namespace thb::ref

#endif  // THB_UPDATE_REF_H
