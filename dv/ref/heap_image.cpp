// Directory and heap image, and lookup expectations
#include "heap_image.h"

#include <algorithm>
#include <sstream>
#include <stdexcept>

namespace thb::ref {

void DramImage::write_word(uint64_t addr, uint32_t value) {
  auto it = lines_.find(addr >> 6);
  if (it == lines_.end()) it = lines_.emplace(addr >> 6, Line{}).first;
  it->second[(addr >> 2) & 15] = value;
}

uint32_t DramImage::read_word(uint64_t addr) const {
  auto it = lines_.find(addr >> 6);
  return it == lines_.end() ? 0 : it->second[(addr >> 2) & 15];
}

void DramImage::for_each_line(
    const std::function<void(uint64_t addr, const Line& line)>& visit) const {
  std::vector<uint64_t> order;
  for (const auto& item : lines_) order.push_back(item.first);
  std::sort(order.begin(), order.end());
  for (uint64_t line : order) visit(line << 6, lines_.at(line));
}

HeapBuilder::HeapBuilder(const Regions& regions, DramImage& image)
    : regions_(regions), image_(image) {}

void HeapBuilder::clear_directory() {
  for (uint32_t lbn = 0; lbn < regions_.lb_count; ++lbn) set_entry(lbn, 0);
}

void HeapBuilder::set_entry(uint32_t lbn, uint32_t entry) {
  image_.write_word(regions_.dir_base + 4 * uint64_t{lbn}, entry);
}

uint32_t HeapBuilder::entry(uint32_t lbn) const {
  return image_.read_word(regions_.dir_base + 4 * uint64_t{lbn});
}

void HeapBuilder::align_in_line(unsigned offset) {
  const uint32_t granules_per_line = 4;
  const uint32_t want = (offset / 16) % granules_per_line;
  while (next_granule_ % granules_per_line != want) ++next_granule_;
}

uint64_t HeapBuilder::place_at_granule(uint32_t lbn, const std::vector<uint32_t>& words,
                                       uint32_t granule) {
  const uint64_t addr = regions_.heap_base + 16 * uint64_t{granule};
  if (addr + 4 * words.size() > regions_.heap_base + regions_.heap_size) {
    throw std::runtime_error("descriptor does not fit in the heap");
  }
  for (size_t i = 0; i < words.size(); ++i) image_.write_word(addr + 4 * i, words[i]);
  set_entry(lbn, granule);
  return addr;
}

uint64_t HeapBuilder::place(uint32_t lbn, const std::vector<uint32_t>& words, Place place) {
  const uint32_t granules = static_cast<uint32_t>((words.size() * 4 + 15) / 16);
  switch (place) {
    case Place::kPacked:
      break;
    case Place::kClass: {
      const uint32_t align = 1u << size_class_for(static_cast<unsigned>(words.size() * 4));
      next_granule_ = (next_granule_ + align - 1) / align * align;
      break;
    }
    case Place::kLineStart:
      next_granule_ = (next_granule_ + 3) / 4 * 4;
      break;
  }
  const uint64_t addr = place_at_granule(lbn, words, next_granule_);
  next_granule_ += granules;
  return addr;
}

void HeapBuilder::place_population(const Population& population, Place place) {
  for (const auto& [lbn, record] : population.records()) {
    if (record.words.empty()) {
      set_entry(lbn, 0);
    } else {
      this->place(lbn, record.words, place);
    }
  }
}

const char* expect_name(Expect expect) {
  switch (expect) {
    case Expect::kOk:
      return "RspOk";
    case Expect::kUnmapped:
      return "RspUnmapped";
    case Expect::kErrRange:
      return "RspErrRange";
    case Expect::kErrDesc:
      return "RspErrDesc";
  }
  return "?";
}

namespace {

// Largest span a lookup can reach: header, bp1, map header, four plain maps
// and 2,047 ppa entries
constexpr unsigned kMaxReachWords = 4 + 2 + 1 + 4 * 32 + (2047 * 43 + 31) / 32;

Expected expect_from(const WordReader& read, uint32_t lbn, unsigned p, bool structural_fault) {
  Expected expected;
  const Lookup lookup = lookup_descriptor(read, lbn, p);
  expected.reason = lookup.reason;
  expected.lenient = lookup.lenient;
  switch (lookup.status) {
    case Status::kOk:
      expected.status = Expect::kOk;
      expected.pua = lookup.pua;
      expected.slot = lookup.slot;
      break;
    case Status::kUnmapped:
      expected.status = Expect::kUnmapped;
      break;
    case Status::kErrDesc:
      expected.status = Expect::kErrDesc;
      break;
  }
  if (expected.status != Expect::kErrDesc && structural_fault) expected.lenient = true;
  return expected;
}

}  // namespace

Expected Oracle::expect(uint64_t lpn) {
  const uint32_t lbn = static_cast<uint32_t>((lpn >> kPosBits) & kLbnMask);
  const unsigned p = static_cast<unsigned>(lpn & (kLusPerLb - 1));
  Expected expected;
  if (lbn >= regions_.lb_count) {
    expected.status = Expect::kErrRange;
    return expected;
  }
  const uint32_t entry = image_.read_word(regions_.dir_base + 4 * uint64_t{lbn});
  if (entry == 0) return expected;
  const uint64_t start = regions_.heap_base + 16 * uint64_t{entry};
  if (start + 16 > regions_.heap_base + regions_.heap_size) {
    expected.status = Expect::kErrDesc;
    expected.reason = "descriptor starts past the heap";
    expected.desc_addr = start;
    return expected;
  }
  auto it = cache_.find(start);
  if (it == cache_.end()) {
    Snapshot snapshot;
    snapshot.words.resize(kMaxReachWords);
    for (unsigned i = 0; i < kMaxReachWords; ++i) {
      snapshot.words[i] = image_.read_word(start + 4 * uint64_t{i});
    }
    const Parsed parsed = parse_descriptor(vector_reader(snapshot.words));
    snapshot.structural_fault = !parsed.structural_faults.empty();
    snapshot.total_words = std::min(std::max(parsed.total_words, kHeaderWords), kMaxReachWords);
    it = cache_.emplace(start, std::move(snapshot)).first;
  }
  const std::vector<uint32_t>& words = it->second.words;
  const WordReader read = [&words](uint64_t index) -> uint32_t {
    return index < words.size() ? words[index] : 0;
  };
  expected = expect_from(read, lbn, p, it->second.structural_fault);
  expected.desc_addr = start;
  expected.desc_words = it->second.total_words;
  return expected;
}

Expected expect_lookup(const DramImage& image, const Regions& regions, uint64_t lpn) {
  Expected expected;
  const uint32_t lbn = static_cast<uint32_t>((lpn >> kPosBits) & kLbnMask);
  const unsigned p = static_cast<unsigned>(lpn & (kLusPerLb - 1));
  if (lbn >= regions.lb_count) {
    expected.status = Expect::kErrRange;
    return expected;
  }

  const uint32_t entry = image.read_word(regions.dir_base + 4 * uint64_t{lbn});
  if (entry == 0) {
    expected.status = Expect::kUnmapped;
    return expected;
  }
  const uint64_t start = regions.heap_base + 16 * uint64_t{entry};
  expected.desc_addr = start;
  if (start + 16 > regions.heap_base + regions.heap_size) {
    expected.status = Expect::kErrDesc;
    expected.reason = "descriptor starts past the heap";
    return expected;
  }

  const WordReader read = [&image, start](uint64_t index) {
    return image.read_word(start + 4 * index);
  };
  const Parsed parsed = parse_descriptor(read);
  expected = expect_from(read, lbn, p, !parsed.structural_faults.empty());
  expected.desc_addr = start;
  expected.desc_words = std::min(std::max(parsed.total_words, kHeaderWords), kMaxReachWords);
  return expected;
}

std::string check_image(const DramImage& image, const Regions& regions,
                        const Population& population) {
  Oracle oracle(image, regions);
  for (const auto& [lbn, record] : population.records()) {
    if (!record.flat) continue;
    for (unsigned p = 0; p < kLusPerLb; ++p) {
      const uint64_t lpn = (uint64_t{lbn} << kPosBits) | p;
      const Expected expected = oracle.expect(lpn);
      const Location want = population.expected(lpn);
      const bool same = want.mapped ? (expected.status == Expect::kOk && expected.pua == want.pua &&
                                       expected.slot == want.slot)
                                    : expected.status == Expect::kUnmapped;
      if (!same || expected.lenient) {
        std::ostringstream out;
        out << "LB " << lbn << " (" << record.label << ") p " << p << ": image gives "
            << expect_name(expected.status) << " " << std::hex << expected.pua << std::dec
            << " slot " << expected.slot << " " << expected.reason << ", flat map gives "
            << (want.mapped ? "mapped " : "unmapped ") << std::hex << want.pua << std::dec
            << " slot " << want.slot;
        return out.str();
      }
    }
  }
  return {};
}

}  // namespace thb::ref
