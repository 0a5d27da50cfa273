// DRAM image of the directory and the descriptor heap, and the expected
// answer of a lookup against it
#ifndef THB_REF_HEAP_IMAGE_H
#define THB_REF_HEAP_IMAGE_H

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <unordered_map>
#include <vector>

#include "population.h"
#include "thb_ref.h"

namespace thb::ref {

struct Regions {
  uint64_t dir_base = 0x0010000000;
  uint64_t heap_base = 0x0020000000;
  uint64_t heap_size = 0x0004000000;
  uint32_t lb_count = 4096;
};

// Sparse image of 64-byte lines; bytes never written read as zero
class DramImage {
 public:
  using Line = std::array<uint32_t, 16>;
  void write_word(uint64_t addr, uint32_t value);
  uint32_t read_word(uint64_t addr) const;
  void for_each_line(const std::function<void(uint64_t addr, const Line& line)>& visit) const;

 private:
  std::unordered_map<uint64_t, Line> lines_;
};

// Places descriptors in the heap and points the directory at them
class HeapBuilder {
 public:
  enum class Place {
    kPacked,     // next free granule, so neighbours share lines
    kClass,      // aligned to the descriptor's size class, as the allocator does
    kLineStart,  // next line start
  };

  HeapBuilder(const Regions& regions, DramImage& image);

  // Writes every directory entry below lb_count as 0
  void clear_directory();

  // Returns the descriptor's byte address
  uint64_t place(uint32_t lbn, const std::vector<uint32_t>& words, Place place = Place::kPacked);
  uint64_t place_at_granule(uint32_t lbn, const std::vector<uint32_t>& words, uint32_t granule);
  void set_entry(uint32_t lbn, uint32_t entry);
  uint32_t entry(uint32_t lbn) const;

  // Moves the packing point to the given byte offset within its line
  void align_in_line(unsigned offset);
  uint32_t next_granule() const { return next_granule_; }

  // Places every record of a population (missing ones get entry 0)
  void place_population(const Population& population, Place place = Place::kPacked);

 private:
  Regions regions_;
  DramImage& image_;
  uint32_t next_granule_ = 1;  // granule 0 is the no-descriptor entry
};

// Expected outcome of one lookup, before any memory error
enum class Expect { kOk, kUnmapped, kErrRange, kErrDesc };
const char* expect_name(Expect expect);

struct Expected {
  Expect status = Expect::kUnmapped;
  uint64_t pua = 0;
  unsigned slot = 0;
  bool lenient = false;  // RspErrDesc is also right
  std::string reason;
  uint64_t desc_addr = 0;   // 0 when no descriptor is read
  uint32_t desc_words = 0;  // its parsed length
};

Expected expect_lookup(const DramImage& image, const Regions& regions, uint64_t lpn);

// Same, with each descriptor read and parsed once; the image must not change
// while it is in use (or call forget())
class Oracle {
 public:
  Oracle(const DramImage& image, const Regions& regions) : image_(image), regions_(regions) {}
  Expected expect(uint64_t lpn);
  void forget() { cache_.clear(); }

 private:
  struct Snapshot {
    std::vector<uint32_t> words;
    unsigned total_words = 0;
    bool structural_fault = false;
  };
  const DramImage& image_;
  Regions regions_;
  std::unordered_map<uint64_t, Snapshot> cache_;
};

// Whole-population check: decoding every descriptor from the image
// reproduces the flat map; returns the first mismatch or an empty string
std::string check_image(const DramImage& image, const Regions& regions,
                        const Population& population);

}  // namespace thb::ref

#endif  // THB_REF_HEAP_IMAGE_H
