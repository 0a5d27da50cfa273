// Compressed LU sizes from zstd and lz4 on generated 4 KiB data
#ifndef THB_REF_COMP_SIZES_H
#define THB_REF_COMP_SIZES_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace thb::ref {

enum class Codec : unsigned { kZstd = 0, kLz4 = 1 };
const char* codec_name(Codec codec);

// Kinds of 4 KiB content, from the most to the least compressible
enum class Content : unsigned {
  kSparse = 0,   // mostly zero pages with a few short records
  kRecords = 1,  // fixed-layout records with small varying fields
  kText = 2,     // words from a small vocabulary
  kMixed = 3,    // text with random stretches
  kRandom = 4,   // incompressible bytes
};
constexpr unsigned kContentKinds = 5;
const char* content_name(Content content);

// zstd runs at level 3 and lz4 at its default. A result of 4,096 bytes or more
// is stored as 4,096, the uncompressed size.
unsigned compressed_size(const std::vector<uint8_t>& data, Codec codec);

// Fixed-seed source of LU data and its compressed size. Each (LPN, version)
// pair gets its own content, so a rewrite draws new data and the sizes do not
// depend on the order in which a test asks for them.
class CompSizes {
 public:
  explicit CompSizes(uint64_t seed);

  // Share of each content kind, in Content order
  void set_mix(const std::array<double, kContentKinds>& mix) { mix_ = mix; }

  std::vector<uint8_t> data(uint64_t lpn, unsigned version, Content* kind = nullptr) const;
  unsigned size(uint64_t lpn, unsigned version, Codec codec);

  // The codec of an LB when sizes alternate by LB
  static Codec codec_of_lb(uint64_t lbn) { return (lbn & 1) ? Codec::kLz4 : Codec::kZstd; }
  unsigned size_by_lb(uint64_t lpn, unsigned version) {
    return size(lpn, version, codec_of_lb(lpn >> 10));
  }

  struct Stats {
    uint64_t sizes = 0;
    uint64_t bytes = 0;
    uint64_t stored_whole = 0;  // 4,096
    std::array<uint64_t, kContentKinds> kinds{};
    std::array<uint64_t, kContentKinds> kind_bytes{};
  };
  const Stats& stats() const { return stats_; }
  std::string summary() const;

 private:
  uint64_t seed_;
  std::array<double, kContentKinds> mix_{0.15, 0.25, 0.30, 0.15, 0.15};
  Stats stats_;
};

}  // namespace thb::ref

#endif  // THB_REF_COMP_SIZES_H
