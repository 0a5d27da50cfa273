// Reference model of the logical block descriptor and its translation
#ifndef THB_REF_H
#define THB_REF_H

#include <array>
#include <cstdint>
#include <functional>
#include <optional>
#include <string>
#include <vector>

namespace thb::ref {

constexpr unsigned kLusPerLb = 1024;
constexpr unsigned kPosBits = 10;
constexpr unsigned kPuaBits = 40;
constexpr uint64_t kPuaMask = (uint64_t{1} << kPuaBits) - 1;
constexpr uint64_t kPuaNull = kPuaMask;
constexpr unsigned kLbnBits = 30;
constexpr uint32_t kLbnMask = (uint32_t{1} << kLbnBits) - 1;
constexpr unsigned kTimestampBits = 28;
constexpr unsigned kMaxSlot = 7;
constexpr unsigned kMaxLusPerPu = 8;
constexpr unsigned kPuBytes = 4096;
constexpr unsigned kHeaderWords = 4;
constexpr unsigned kMapWords = 32;
constexpr unsigned kMaxRleWords = 31;
constexpr unsigned kPpaEntryBits = 43;
constexpr unsigned kMaxSizeClass = 9;
constexpr unsigned kNumMaps = 4;

inline uint64_t pb_of(uint64_t pua) { return pua >> kPosBits; }
inline unsigned unit_of(uint64_t pua) { return static_cast<unsigned>(pua & (kLusPerLb - 1)); }
inline uint64_t make_pua(uint64_t pb, unsigned unit) {
  return ((pb << kPosBits) | unit) & kPuaMask;
}
inline uint64_t pua_add(uint64_t pua, uint64_t offset) { return (pua + offset) & kPuaMask; }

// One 1,024-bit map with the rank and last-one queries of translation
class Map {
 public:
  Map() = default;
  explicit Map(bool ones) { fill(ones); }

  bool get(unsigned p) const { return (bits_[p >> 6] >> (p & 63)) & 1; }
  void set(unsigned p, bool value = true);
  void fill(bool value);
  uint32_t word(unsigned index) const;
  void set_word(unsigned index, uint32_t value);

  unsigned count() const { return rank(kLusPerLb); }
  unsigned rank(unsigned end) const;
  int last(unsigned p) const;
  int select(unsigned index) const;
  bool all_ones() const { return count() == kLusPerLb; }
  bool none() const { return count() == 0; }

  Map operator~() const;
  bool operator==(const Map& other) const { return bits_ == other.bits_; }
  bool operator!=(const Map& other) const { return !(*this == other); }

 private:
  std::array<uint64_t, kLusPerLb / 64> bits_{};
};

enum MapId : unsigned { kMapAm = 0, kMapCm0 = 1, kMapSm = 2, kMapCm1 = 3 };
const char* map_name(unsigned map);

struct PpaEntry {
  uint64_t pua = kPuaNull;
  unsigned slot = 0;
  bool operator==(const PpaEntry& other) const { return pua == other.pua && slot == other.slot; }
};

// Logical content of one descriptor
struct LbState {
  uint32_t lbn = 0;
  uint32_t timestamp = 0;
  uint64_t bp0 = kPuaNull;
  uint64_t bp1 = kPuaNull;
  Map am{true};
  Map cm0{true};
  Map sm{false};
  Map cm1{true};
  std::vector<PpaEntry> ppa;

  unsigned block_pus() const { return cm0.count(); }
  bool needs_bp1() const;
};

struct Location {
  bool mapped = false;
  uint64_t pua = 0;
  unsigned slot = 0;
  bool operator==(const Location& other) const {
    return mapped == other.mapped && (!mapped || (pua == other.pua && slot == other.slot));
  }
  bool operator!=(const Location& other) const { return !(*this == other); }
};

using FlatLb = std::array<Location, kLusPerLb>;

// Translation of a well-formed logical state (no error checks)
Location translate(const LbState& state, unsigned p);

// Header fields as stored
struct Header {
  bool bp1 = false;
  bool am = false;
  bool cm = false;
  bool sm = false;
  uint32_t timestamp = 0;
  uint64_t bp0 = kPuaNull;
  uint32_t lbn = 0;
  unsigned num_ppa = 0;
  unsigned pm_count = 0;
  unsigned size_class = 0;
};

Header read_header(const std::vector<uint32_t>& words);
void write_header(std::vector<uint32_t>& words, const Header& header);

// Bit string helpers over little-endian word arrays
uint64_t get_bits(const std::vector<uint32_t>& words, uint64_t pos, unsigned width);
void put_bits(std::vector<uint32_t>& words, uint64_t pos, unsigned width, uint64_t value);

// Map coding
struct MapCode {
  unsigned width = 0;  // 0 plain, 1..7 run-length
  std::vector<uint32_t> words;
  uint8_t header_byte() const;
};

// Run-length entries at width k: runs of equal value, each cut into entries of
// at most 2^(k+1) positions, full entries first and the remainder last
using RleEntries = std::vector<std::pair<bool, unsigned>>;
RleEntries rle_entries(const Map& map, unsigned width);

// Words a map takes at width k (1..7), or 0 when it does not fit in 31 words
unsigned rle_words(const Map& map, unsigned width);
MapCode encode_map(const Map& map, int width = -1);  // -1 picks the smallest form
MapCode encode_map_rle_entries(const RleEntries& entries, unsigned width);

struct EncodeOptions {
  // Store a map or bp1 even where the flags would leave it out
  bool force_am = false;
  bool force_cm = false;
  bool force_sm = false;
  bool force_bp1 = false;
  // Per map width: -1 smallest form, 0 plain, 1..7 run-length
  std::array<int, kNumMaps> width{-1, -1, -1, -1};
  // Corruptions: a map stored as given, bp1 left out, a size class forced
  std::array<std::optional<MapCode>, kNumMaps> code{};
  bool omit_bp1 = false;
  int size_class = -1;
};

std::vector<uint32_t> encode(const LbState& state, const EncodeOptions& options = {});
unsigned size_class_for(unsigned bytes);

// Decoding from memory: word i of the descriptor
using WordReader = std::function<uint32_t(uint64_t index)>;
WordReader vector_reader(const std::vector<uint32_t>& words);

enum class Status { kOk, kUnmapped, kErrDesc };
const char* status_name(Status status);

struct Lookup {
  Status status = Status::kUnmapped;
  uint64_t pua = 0;
  unsigned slot = 0;
  std::string reason;    // why a lookup is corrupt
  bool lenient = false;  // the lookup may also answer RspErrDesc
};

// Translation of position p straight from the stored words, with every check
// that the lookup of p must make
Lookup lookup_descriptor(const WordReader& read, uint32_t lbn, unsigned p);

// Whole-descriptor parse, for round trips and for finding faults that a
// lookup of some position may or may not see
struct Parsed {
  Header header;
  uint64_t bp1 = kPuaNull;
  uint32_t map_header = 0;
  std::array<bool, kNumMaps> stored{};
  std::array<unsigned, kNumMaps> width{};
  std::array<unsigned, kNumMaps> first_word{};
  unsigned ppa_word = 0;
  unsigned total_words = 0;
  LbState state;
  std::vector<std::string> structural_faults;  // map bytes and run-length sums
};

Parsed parse_descriptor(const WordReader& read);

std::string to_hex(const std::vector<uint32_t>& words);

}  // namespace thb::ref

#endif  // THB_REF_H
