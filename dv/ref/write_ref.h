// Expected descriptors after host writes, and checks of stored descriptors
#ifndef THB_WRITE_REF_H
#define THB_WRITE_REF_H

#include <cstdint>
#include <optional>
#include <string>
#include <vector>

#include "thb_ref.h"

namespace thb::ref {

// One LU of an LB group: position and new location
struct WrittenLu {
  unsigned pos = 0;
  uint64_t pua = kPuaNull;
  unsigned slot = 0;
};

// b continues a's run (both unmapped, next slot of one PU, or slot 0 of the
// next PU of the same PB)
bool follows(const Location& a, const Location& b);

// Canonical state from am, the block part and the location of every
// page-mapped position (page[p] is read only where am[p] is 0)
LbState canonical_form(uint32_t lbn, uint32_t timestamp, const Map& am, uint64_t bp0, uint64_t bp1,
                       const Map& cm0, const FlatLb& page);

// A group of one LB applied to its state (nullopt: no descriptor yet)
LbState apply_writes(const std::optional<LbState>& old, uint32_t lbn,
                     const std::vector<WrittenLu>& group, uint32_t timestamp);

FlatLb flat_of(const LbState& state);

// First difference between two states, or an empty string
std::string compare_states(const LbState& want, const LbState& got, bool with_timestamp);

// A stored descriptor read back and checked on its own: structure, lbn, size
// class, canonical coding of the maps, and canonical form given its am and
// block part
struct StoredDescriptor {
  Parsed parsed;
  std::vector<uint32_t> words;
  std::vector<std::string> faults;
};

StoredDescriptor read_stored(const WordReader& read, uint32_t lbn);

}  // namespace thb::ref

#endif  // THB_WRITE_REF_H
