// Reference model of the packer's batching and packing rule
#pragma once

#include <cstdint>
#include <vector>

namespace packer {

constexpr int kHost = 0;
constexpr int kGc = 1;
constexpr int kScrub = 2;
constexpr int kNumStreams = 3;
constexpr int kBatchLus = 64;
constexpr int kPuBytes = 4096;
constexpr int kMaxLusPerPu = 8;
constexpr int kUnitsPerPb = 1024;
constexpr uint64_t kPuaNull = (1ull << 40) - 1;

struct Lu {
  int stream = 0;
  uint64_t lpn = 0;
  int size = 0;
  int tag = 0;
  uint64_t src_pua = kPuaNull;
  int src_slot = 0;
  uint32_t dir = 0;
  bool lb_last = false;
  uint64_t accept_edge = 0;
};

// One PU of a batch: the LUs it holds (indices into the sorted batch)
struct PuPlan {
  std::vector<int> lus;
  std::vector<int> offsets;
  int end = 0;
};

// Sorts a closed batch by LPN, keeping arrival order among equal LPNs
std::vector<Lu> SortBatch(const std::vector<Lu>& arrived);

// The packing rule: LUs join the open PU in sorted order while the sum of
// sizes stays within 4,096 bytes and the PU holds fewer than 8 LUs; on the
// scrub stream the LU after the last LU of an LB starts a new PU
std::vector<PuPlan> PackBatch(const std::vector<Lu>& sorted, int stream);

// LB group ends: true where the next LU is in another LB or the batch ends
std::vector<bool> GroupLast(const std::vector<Lu>& sorted);

}  // namespace packer
