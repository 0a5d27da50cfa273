// Reference model of the packer's batching and packing rule
#include "packer_model.h"

#include <algorithm>

namespace packer {

std::vector<Lu> SortBatch(const std::vector<Lu>& arrived) {
  std::vector<Lu> sorted = arrived;
  std::stable_sort(sorted.begin(), sorted.end(), [](const Lu& a, const Lu& b) { return a.lpn < b.lpn; });
  return sorted;
}

std::vector<PuPlan> PackBatch(const std::vector<Lu>& sorted, int stream) {
  std::vector<PuPlan> pus;
  int fill = 0;
  for (size_t i = 0; i < sorted.size(); ++i) {
    const Lu& lu = sorted[i];
    bool fits = !pus.empty() && fill + lu.size <= kPuBytes && pus.back().lus.size() < kMaxLusPerPu;
    if (stream == kScrub && i > 0 && sorted[i - 1].lb_last) fits = false;
    if (!fits) {
      pus.emplace_back();
      fill = 0;
    }
    pus.back().lus.push_back(static_cast<int>(i));
    pus.back().offsets.push_back(fill);
    fill += lu.size;
    pus.back().end = fill;
  }
  return pus;
}

std::vector<bool> GroupLast(const std::vector<Lu>& sorted) {
  std::vector<bool> last(sorted.size(), false);
  for (size_t i = 0; i < sorted.size(); ++i) {
    last[i] = (i + 1 == sorted.size()) || ((sorted[i + 1].lpn >> 10) != (sorted[i].lpn >> 10));
  }
  return last;
}

}  // namespace packer
