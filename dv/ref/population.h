// LB populations for the lookup tests: physical placement, canonical state,
// descriptors and corruptions
#ifndef THB_REF_POPULATION_H
#define THB_REF_POPULATION_H

#include <cstdint>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "thb_ref.h"

namespace thb::ref {

class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x9e3779b97f4a7c15ull + 0x632be59bd9b4e019ull) {}
  uint64_t next();
  unsigned below(unsigned bound) { return static_cast<unsigned>(next() % bound); }
  unsigned range(unsigned low, unsigned high) { return low + below(high - low + 1); }
  double uniform() { return static_cast<double>(next() >> 11) * (1.0 / 9007199254740992.0); }
  bool chance(double probability) { return uniform() < probability; }
  double normal();

 private:
  uint64_t state_;
};

// Compressed LU sizes shaped like zstd and lz4 output on mixed data
class SizeModel {
 public:
  explicit SizeModel(uint64_t seed, double incompressible = 0.12)
      : rng_(seed), incompressible_(incompressible) {}
  unsigned next();

 private:
  Rng rng_;
  double incompressible_;
};

// Open-block writer: packs a batch into PUs, sharing a PU while the LUs fit
// whole, and moves to a fresh PB when one fills up
class Flash {
 public:
  Flash(uint64_t first_pb, uint64_t seed, unsigned pb_gap = 3);
  std::vector<Location> program_batch(const std::vector<unsigned>& sizes);

 private:
  void advance();
  Rng rng_;
  unsigned pb_gap_;
  uint64_t pb_;
  unsigned unit_ = 0;
};

// What the block part looked like when it was written
struct BlockPart {
  uint64_t bp0 = kPuaNull;
  uint64_t bp1 = kPuaNull;
  Map cm0{true};
  bool present() const { return bp0 != kPuaNull; }
};

// Canonical state of an LB from where its LUs are. Positions set in
// block_mapped still translate through the block part; every other position
// takes its location from flat. An LB left with no block-mapped position
// drops its block part, and one that is a single run from slot 0 (or two, cut
// at a PB end) is rewritten in block form.
LbState build_state(uint32_t lbn, uint32_t timestamp, const FlatLb& flat, const BlockPart& block,
                    const Map& block_mapped);

// Block part of an LB written whole in LPN order from the given locations
BlockPart block_part_from(const FlatLb& flat);

// One LB of a population
struct LbRecord {
  uint32_t lbn = 0;
  std::shared_ptr<const FlatLb> flat;  // expected translation of each position
  LbState state;
  EncodeOptions options;
  std::vector<uint32_t> words;  // as placed in DRAM (possibly corrupted)
  bool corrupt = false;
  std::string label;
};

class Population {
 public:
  LbRecord& add(uint32_t lbn, const FlatLb& flat, const LbState& state,
                const EncodeOptions& options, const std::string& label);
  LbRecord& add_words(uint32_t lbn, std::vector<uint32_t> words, const std::string& label);
  void add_missing(uint32_t lbn, const std::string& label);
  const LbRecord* find(uint32_t lbn) const;
  LbRecord* find(uint32_t lbn);
  const std::map<uint32_t, LbRecord>& records() const { return records_; }
  Location expected(uint64_t lpn) const;  // flat map; unmapped where no record

 private:
  std::map<uint32_t, LbRecord> records_;
};

// ---------------------------------------------------------------------------
// Builders. Each returns the flat map and canonical state of one LB.
// ---------------------------------------------------------------------------

struct Built {
  FlatLb flat;
  LbState state;
  EncodeOptions options;
};

// Incompressible LB written in order from start (may run into next_pb)
Built build_block_form(uint32_t lbn, uint64_t start, uint64_t next_pb, uint32_t timestamp);

// Compressed LB written in order from start, LUs packed by size
Built build_compressed_block(uint32_t lbn, uint64_t start, uint64_t next_pb,
                             const std::vector<unsigned>& sizes, uint32_t timestamp);

// LB written in order through the flash model in batches, then overwritten at
// the given positions in batches that may share PUs with other LBs
Built build_overwritten(uint32_t lbn, Flash& flash, SizeModel& sizes,
                        const std::vector<unsigned>& positions, uint32_t timestamp, bool fresh);

// Overwrite positions in stripes, so that am and the maps around it are run
// lengths of 2^k + 1 to 2^(k+1) and code best at width k
std::vector<unsigned> striped_positions(Rng& rng, unsigned width);

// Fully page-mapped worst case: every position its own run, plain maps, bp1
Built build_worst_case(uint32_t lbn, Rng& rng, uint32_t timestamp);

// DR1: a shared PU cut in the middle leaves runs starting at nonzero slots
Built build_cut_pu(uint32_t lbn, Flash& flash, Rng& rng, uint32_t timestamp);

// Mixed trace: sequential fill of count LBs from first_lbn, then overwrites
// of the given fraction of their LUs at random in batches of 64
std::vector<Built> build_mixed_trace(uint32_t first_lbn, unsigned count, double fraction,
                                     uint64_t seed, uint64_t first_pb = 0x100);

// ---------------------------------------------------------------------------
// Corruptors. Each returns the stored words of a corrupt descriptor.
// ---------------------------------------------------------------------------

enum class Corruption {
  kLbnMismatch,
  kSizeClass,
  kSmWithoutAm,
  kNumPpaWithoutAm,
  kBadMapByteWidth,   // plain width with a nonzero length
  kBadMapByteLength,  // run-length width with length 0
  kRunsShort,         // run-length entries end before 1,024
  kRunsLong,          // an entry passes position 1,023
  kRunAboveNumPpa,
  kOffsetSumNoBp1,
  kNullBp0,
  kCm0NoLeadingOne,
  kSmNoLeadingOne,
  kSlotAboveSeven,
};

const char* corruption_name(Corruption corruption);
std::vector<Corruption> all_corruptions();

// Builds an LB fit for the corruption and returns its corrupt words
std::vector<uint32_t> build_corrupt(uint32_t lbn, Corruption corruption, Rng& rng);

}  // namespace thb::ref

#endif  // THB_REF_POPULATION_H
