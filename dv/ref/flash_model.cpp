// Flash channel model for the top-level testbench
#include "flash_model.h"

#include <cstdio>

namespace thb {

namespace {

// Field positions of the interface specification (Out-of-band record, Flash
// commands)
constexpr unsigned kCmdOobBase = 139;
constexpr unsigned kCplOobBase = 11;
constexpr unsigned kSlotBits = 95;
constexpr unsigned kSeqPos = 30;
constexpr unsigned kFirstSeqPos = kSeqPos + kSeqBits;
constexpr unsigned kSerialPos = kFirstSeqPos + kSeqBits;
constexpr unsigned kCountPos = kSerialPos + kSerialBits;
constexpr unsigned kEndPos = kCountPos + 4;
constexpr unsigned kSlotBase = kEndPos + 13;
static_assert(kSlotBase + 8 * kSlotBits == kOobBits, "OOB record layout");

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string pua_text(uint64_t pua) {
  return "PB " + std::to_string(pua >> 10) + " unit " + std::to_string(pua & 1023);
}

}  // namespace

uint64_t get_field(const uint32_t* words, unsigned pos, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = pos + i;
    value |= uint64_t{(words[bit / 32] >> (bit % 32)) & 1u} << i;
  }
  return value;
}

void put_field(uint32_t* words, unsigned pos, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; ++i) {
    const unsigned bit = pos + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

unsigned Oob::size(unsigned slot) const {
  const unsigned end = slot + 1 < count ? slots[slot + 1].offset : end_offset;
  return end - slots[slot].offset;
}

Oob unpack_oob(const uint32_t* words, unsigned base) {
  Oob oob;
  oob.stream = static_cast<unsigned>(get_field(words, base + 0, 2));
  oob.timestamp = static_cast<uint32_t>(get_field(words, base + 2, 28));
  oob.seq = get_field(words, base + kSeqPos, kSeqBits);
  oob.first_seq = get_field(words, base + kFirstSeqPos, kSeqBits);
  oob.open_serial = get_field(words, base + kSerialPos, kSerialBits);
  oob.count = static_cast<unsigned>(get_field(words, base + kCountPos, 4));
  oob.end_offset = static_cast<unsigned>(get_field(words, base + kEndPos, 13));
  for (unsigned i = 0; i < 8; ++i) {
    const unsigned slot = base + kSlotBase + kSlotBits * i;
    oob.slots[i].src_slot = static_cast<unsigned>(get_field(words, slot + 0, 3));
    oob.slots[i].src_pua = get_field(words, slot + 3, 40);
    oob.slots[i].offset = static_cast<unsigned>(get_field(words, slot + 43, 12));
    oob.slots[i].lpn = get_field(words, slot + 55, 40);
  }
  return oob;
}

void pack_oob(const Oob& oob, uint32_t* words, unsigned base) {
  put_field(words, base + 0, 2, oob.stream);
  put_field(words, base + 2, 28, oob.timestamp);
  put_field(words, base + kSeqPos, kSeqBits, oob.seq);
  put_field(words, base + kFirstSeqPos, kSeqBits, oob.first_seq);
  put_field(words, base + kSerialPos, kSerialBits, oob.open_serial);
  put_field(words, base + kCountPos, 4, oob.count);
  put_field(words, base + kEndPos, 13, oob.end_offset);
  for (unsigned i = 0; i < 8; ++i) {
    const unsigned slot = base + kSlotBase + kSlotBits * i;
    put_field(words, slot + 0, 3, oob.slots[i].src_slot);
    put_field(words, slot + 3, 40, oob.slots[i].src_pua);
    put_field(words, slot + 43, 12, oob.slots[i].offset);
    put_field(words, slot + 55, 40, oob.slots[i].lpn);
  }
}

FlashCmd unpack_cmd(const uint32_t* words) {
  FlashCmd cmd;
  cmd.id = static_cast<unsigned>(get_field(words, 0, 8));
  cmd.op = static_cast<unsigned>(get_field(words, 8, 3));
  cmd.pua = get_field(words, 11, 40);
  cmd.dram_addr = get_field(words, 51, 40);
  for (unsigned i = 0; i < 8; ++i) {
    cmd.host_tag[i] = static_cast<unsigned>(get_field(words, 91 + 6 * i, 6));
  }
  cmd.oob = unpack_oob(words, kCmdOobBase);
  return cmd;
}

// ---------------------------------------------------------------------------
// Model
// ---------------------------------------------------------------------------

FlashModel::FlashModel(const Config& config)
    : config_(config), random_state_(config.seed * 0x9e3779b97f4a7c15ull + 0x51ed27) {
  if (random_state_ == 0) random_state_ = 1;
}

uint64_t FlashModel::random() {
  random_state_ ^= random_state_ << 13;
  random_state_ ^= random_state_ >> 7;
  random_state_ ^= random_state_ << 17;
  return random_state_;
}

bool FlashModel::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return static_cast<double>(random() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

unsigned FlashModel::uniform(unsigned low, unsigned high) {
  if (high <= low) return low;
  return low + static_cast<unsigned>(random() % (high - low + 1));
}

void FlashModel::error(const std::string& text) {
  errors_.push_back(text);
  new_errors_.push_back(text);
}

std::vector<std::string> FlashModel::take_errors() {
  std::vector<std::string> taken;
  taken.swap(new_errors_);
  return taken;
}

std::map<uint64_t, unsigned> FlashModel::take_erase_log() {
  std::map<uint64_t, unsigned> taken;
  taken.swap(erase_log_);
  return taken;
}

std::string FlashModel::where(const FlashCmd& cmd) const {
  return "flash command id " + std::to_string(cmd.id) + " op " + std::to_string(cmd.op) + " at " +
         pua_text(cmd.pua);
}

const FlashModel::Pb* FlashModel::pb(uint64_t pbn) const {
  auto found = pbs_.find(pbn);
  return found == pbs_.end() ? nullptr : &found->second;
}

const FlashModel::Unit* FlashModel::unit(uint64_t pua) const {
  const Pb* block = pb(pua >> 10);
  if (block == nullptr) return nullptr;
  auto found = block->units.find(static_cast<unsigned>(pua & 1023));
  return found == block->units.end() ? nullptr : &found->second;
}

std::set<uint64_t> FlashModel::bad_pbs() const {
  std::set<uint64_t> bad;
  for (const auto& [pbn, block] : pbs_) {
    if (block.bad) bad.insert(pbn);
  }
  return bad;
}

void FlashModel::send_unknown_completion() { unknown_due_ = true; }

bool FlashModel::make_unreadable(uint64_t pua) {
  auto block = pbs_.find(pua >> 10);
  if (block == pbs_.end()) return false;
  auto found = block->second.units.find(static_cast<unsigned>(pua & 1023));
  if (found == block->second.units.end() || found->second.state != UnitState::kProgrammed) {
    return false;
  }
  found->second.unreadable = true;
  return true;
}

void FlashModel::garble(uint64_t pbn) {
  Pb& block = pbs_[pbn];
  block.units.clear();
  block.cut.clear();
  block.last_unit = -1;
  block.has_serial = false;
  block.lus = 0;
  block.garbled = true;
}

bool FlashModel::set_oob(uint64_t pua, const Oob& oob) {
  auto block = pbs_.find(pua >> 10);
  if (block == pbs_.end()) return false;
  auto found = block->second.units.find(static_cast<unsigned>(pua & 1023));
  if (found == block->second.units.end() || found->second.state != UnitState::kProgrammed) {
    return false;
  }
  found->second.oob = oob;
  return true;
}

// Command port
void FlashModel::accept(const FlashCmd& cmd, uint64_t now) {
  ++stats_.commands;
  if (outstanding_.count(cmd.id) != 0) {
    error(where(cmd) + ": ID already outstanding");
    return;
  }
  if (config_.pb_limit != 0 && (cmd.pua >> 10) >= config_.pb_limit) {
    error(where(cmd) + ": the flash has " + std::to_string(config_.pb_limit) + " PBs");
    return;
  }
  Pending pending;
  pending.cmd = cmd;
  pending.serial = accepted_++;
  switch (cmd.op) {
    case kFlashProgram:
      accept_program(cmd, pending);
      pending.due = now + uniform(config_.program_min, config_.program_max);
      break;
    case kFlashErase:
      accept_erase(cmd, pending);
      pending.due = now + uniform(config_.erase_min, config_.erase_max);
      break;
    case kFlashReadOob:
      accept_read(cmd, pending);
      pending.due = now + uniform(config_.read_min, config_.read_max);
      break;
    case kFlashProgramDram:
      accept_program_dram(cmd, pending);
      pending.due = now + uniform(config_.program_min, config_.program_max);
      break;
    case kFlashReadDram:
      accept_read_dram(cmd, pending);
      pending.due = now + uniform(config_.read_min, config_.read_max);
      break;
    default:
      error(where(cmd) + ": operation not modelled by the flash model");
      return;
  }
  outstanding_[cmd.id] = pending;
  if (outstanding_.size() > stats_.max_outstanding) {
    stats_.max_outstanding = static_cast<unsigned>(outstanding_.size());
  }
}

void FlashModel::accept_program(const FlashCmd& cmd, Pending& pending) {
  ++stats_.programs;
  const uint64_t pbn = cmd.pua >> 10;
  const unsigned unit_index = static_cast<unsigned>(cmd.pua & 1023);
  Pb& block = pbs_[pbn];
  const Oob& oob = cmd.oob;
  const std::string what = where(cmd);
  check_erased_unit(cmd, block);

  // Command fields and OOB record
  if (cmd.dram_addr != 0) error(what + ": program with a DRAM address");
  for (unsigned i = oob.stream == 0 ? oob.count : 0; i < 8; ++i) {
    if (cmd.host_tag[i] != 0) error(what + ": host tag " + std::to_string(i) + " set past the LUs");
  }
  if (oob.count < 1 || oob.count > 8) {
    error(what + ": OOB count " + std::to_string(oob.count));
    return;
  }
  if (oob.slots[0].offset != 0) error(what + ": slot 0 offset is not 0");
  for (unsigned i = 1; i < oob.count; ++i) {
    if (oob.slots[i].offset <= oob.slots[i - 1].offset) {
      error(what + ": OOB offsets not increasing at slot " + std::to_string(i));
    }
  }
  if (oob.end_offset <= oob.slots[oob.count - 1].offset || oob.end_offset > kPuBytes) {
    error(what + ": OOB end offset " + std::to_string(oob.end_offset));
  }
  for (unsigned i = oob.count; i < 8; ++i) {
    const OobSlot& slot = oob.slots[i];
    if (slot.lpn != 0 || slot.offset != 0 || slot.src_pua != 0 || slot.src_slot != 0) {
      error(what + ": OOB slot " + std::to_string(i) + " at or above count is not zero");
    }
  }
  for (unsigned i = 0; i < oob.count; ++i) {
    if (oob.size(i) == kPuBytes && oob.count != 1) {
      error(what + ": uncompressed LU shares its PU");
    }
  }
  // Sequence numbers and serials never wrap, so they compare as plain numbers
  if (have_seq_ && oob.seq <= last_seq_) {
    error(what + ": OOB seq " + std::to_string(oob.seq) + " after " + std::to_string(last_seq_));
  }
  if (oob.stream != 3 && oob.first_seq > oob.seq) {
    error(what + ": OOB first_seq " + std::to_string(oob.first_seq) + " above seq " + std::to_string(oob.seq));
  }
  have_seq_ = true;
  last_seq_ = oob.seq;
  if (oob.timestamp < last_timestamp_) {
    error(what + ": OOB timestamp went back from " + std::to_string(last_timestamp_) + " to " +
         std::to_string(oob.timestamp));
  }
  last_timestamp_ = oob.timestamp;
  if (block.has_serial && oob.open_serial != block.serial) {
    error(what + ": open serial " + std::to_string(oob.open_serial) + ", earlier units of the PB " +
          std::to_string(block.serial));
  }
  if (!block.has_serial) {
    // Serials are a count below the stream bits, compared modulo its width,
    // which a 64-bit serial never reaches
    const uint64_t count_mask = (uint64_t{1} << (kSerialBits - 2)) - 1;
    const uint64_t rise = (oob.open_serial - last_serial_) & count_mask;
    if (have_serial_ && (rise == 0 || rise > (count_mask >> 1)) && oob.stream == 0) {
      error(what + ": open serial " + std::to_string(oob.open_serial) + " not above " +
           std::to_string(last_serial_));
    }
    block.has_serial = true;
    block.serial = oob.open_serial;
    if (oob.stream == 0) {
      have_serial_ = true;
      last_serial_ = oob.open_serial;
    }
  }

  // Slots against the writes or the source units they copy
  Unit unit;
  unit.state = UnitState::kPending;
  unit.oob = oob;
  for (unsigned i = 0; i < oob.count; ++i) {
    const OobSlot& slot = oob.slots[i];
    const std::string at = what + " slot " + std::to_string(i);
    if (oob.stream == 0) {
      if (slot.src_pua != kFlashPuaNull || slot.src_slot != 0) error(at + ": host slot with a source");
      const HostLu host = host_lookup_ ? host_lookup_(cmd.host_tag[i]) : HostLu{};
      if (!host.waiting) {
        error(at + ": host tag " + std::to_string(cmd.host_tag[i]) +
              " has no write waiting for its program");
        continue;
      }
      if (host.lpn != slot.lpn) {
        error(at + ": LPN " + hex(slot.lpn) + ", host tag " + std::to_string(cmd.host_tag[i]) +
              " wrote " + hex(host.lpn));
      }
      if (host.size != oob.size(i)) {
        error(at + ": size " + std::to_string(oob.size(i)) + ", compressed size of tag " +
              std::to_string(cmd.host_tag[i]) + " is " + std::to_string(host.size));
      }
      unit.tokens[i] = host.token;
    } else {
      const Unit* source = this->unit(slot.src_pua);
      if (source == nullptr || source->state != UnitState::kProgrammed ||
          slot.src_slot >= source->oob.count) {
        error(at + ": source " + pua_text(slot.src_pua) + " slot " + std::to_string(slot.src_slot) +
              " not programmed");
        continue;
      }
      const OobSlot& from = source->oob.slots[slot.src_slot];
      if (from.lpn != slot.lpn) error(at + ": source holds LPN " + hex(from.lpn));
      if (source->oob.size(slot.src_slot) != oob.size(i)) error(at + ": size differs from source");
      unit.tokens[i] = source->tokens[slot.src_slot];
    }
  }
  block.units[unit_index] = unit;
  if (fail_program_puas_.erase(cmd.pua) != 0 || chance(config_.program_fail)) {
    pending.status = kFlashProgramFail;
  }
}

// NAND rules: erased units only, in increasing unit order within a PB
void FlashModel::check_erased_unit(const FlashCmd& cmd, Pb& block) {
  const unsigned unit_index = static_cast<unsigned>(cmd.pua & 1023);
  const std::string what = where(cmd);
  if (block.erases == 0) error(what + ": PB was never erased");
  if (block.erase_pending) error(what + ": PB erase still in flight");
  if (block.bad) error(what + ": PB is bad (its erase failed)");
  if (block.garbled) error(what + ": PB not erased since an erase was cut");
  if (block.units.count(unit_index) != 0) error(what + ": unit is not erased");
  if (static_cast<int>(unit_index) <= block.last_unit) {
    error(what + ": unit order, unit " + std::to_string(block.last_unit) +
          " was programmed already");
  }
  block.last_unit = static_cast<int>(unit_index);
}

std::vector<uint32_t> FlashModel::read_pu(uint64_t addr) const {
  std::vector<uint32_t> data(kPuBytes / 4, 0);
  if (dram_read_) {
    for (unsigned i = 0; i < data.size(); ++i) data[i] = dram_read_(addr + 4 * uint64_t{i});
  }
  return data;
}

// The PU is taken from DRAM when the command is accepted and again at its
// completion; the two must match, because the block promises not to write a
// region while it is being programmed
void FlashModel::accept_program_dram(const FlashCmd& cmd, Pending& pending) {
  ++stats_.dram_programs;
  const uint64_t pbn = cmd.pua >> 10;
  Pb& block = pbs_[pbn];
  const std::string what = where(cmd);
  check_erased_unit(cmd, block);
  if (!dram_read_) error(what + ": the flash model has no DRAM to read");
  for (unsigned i = 0; i < 8; ++i) {
    if (cmd.host_tag[i] != 0) error(what + ": host tag " + std::to_string(i) + " set");
  }
  Unit unit;
  unit.state = UnitState::kPending;
  unit.oob = cmd.oob;
  unit.from_dram = true;
  unit.data = read_pu(cmd.dram_addr);
  block.units[static_cast<unsigned>(cmd.pua & 1023)] = unit;
  if (fail_program_puas_.erase(cmd.pua) != 0 || chance(config_.program_fail)) {
    pending.status = kFlashProgramFail;
  }
}

void FlashModel::accept_read_dram(const FlashCmd& cmd, Pending& pending) {
  ++stats_.dram_reads;
  if (!dram_write_) error(where(cmd) + ": the flash model has no DRAM to write");
  const Unit* found = unit(cmd.pua);
  check_programmed_read(cmd, found);
  if (erase_failed(cmd.pua >> 10)) {
    pending.status = kFlashUncorrectable;
    return;
  }
  if (found == nullptr) {
    const Pb* block = pb(cmd.pua >> 10);
    pending.status = block != nullptr && block->garbled ? kFlashUncorrectable : kFlashErased;
    return;
  }
  switch (found->state) {
    case UnitState::kProgrammed:
      if (found->unreadable) {
        pending.status = kFlashUncorrectable;
      } else {
        pending.read_oob = found->oob;
      }
      break;
    case UnitState::kPending:
      error(where(cmd) + ": read of a unit whose program is in flight");
      break;
    default:
      pending.status = kFlashUncorrectable;
      break;
  }
}

void FlashModel::accept_erase(const FlashCmd& cmd, Pending& pending) {
  ++stats_.erases;
  const uint64_t pbn = cmd.pua >> 10;
  Pb& block = pbs_[pbn];
  if ((cmd.pua & 1023) != 0) error(where(cmd) + ": erase with a nonzero unit");
  if (block.erase_pending) error(where(cmd) + ": erase of a PB whose erase is in flight");
  for (const auto& [index, unit] : block.units) {
    if (unit.state == UnitState::kPending) {
      error(where(cmd) + ": erase while unit " + std::to_string(index) + " is being programmed");
      break;
    }
  }
  block.erase_pending = true;
  ++erase_log_[pbn];
  if (fail_erase_pbs_.erase(pbn) != 0 || chance(config_.erase_fail)) {
    pending.status = kFlashEraseFail;
  }
}

// The write path, GC and scrub read only units they programmed: never an
// erased unit, and never a PB while its erase is in flight. A unit whose
// program a reset cut counts as programmed, and GC reads it when later units
// of the PB completed. Recovery (the checkpoint client) reads past the
// programmed units by design.
void FlashModel::check_programmed_read(const FlashCmd& cmd, const Unit* found) {
  if ((cmd.id >> 6) == kFlashClientCkpt) return;
  const Pb* block = pb(cmd.pua >> 10);
  const bool cut = block != nullptr && block->cut.count(static_cast<unsigned>(cmd.pua & 1023)) != 0;
  if (block != nullptr && block->erase_pending) {
    error(where(cmd) + ": read of a PB whose erase is in flight");
  } else if (found == nullptr && !cut) {
    error(where(cmd) + ": read of a unit with no program since its PB's erase");
  }
}

// Every unit of a PB whose last erase failed reads uncorrectable
bool FlashModel::erase_failed(uint64_t pbn) const {
  auto block = pbs_.find(pbn);
  return block != pbs_.end() && block->second.bad && !block->second.erase_pending;
}

void FlashModel::accept_read(const FlashCmd& cmd, Pending& pending) {
  ++stats_.reads;
  const Unit* found = unit(cmd.pua);
  check_programmed_read(cmd, found);
  if (erase_failed(cmd.pua >> 10)) {
    pending.status = kFlashUncorrectable;
    return;
  }
  if (found == nullptr) {
    const Pb* block = pb(cmd.pua >> 10);
    pending.status = block != nullptr && block->garbled ? kFlashUncorrectable : kFlashErased;
    return;
  }
  switch (found->state) {
    case UnitState::kProgrammed:
      if (found->unreadable) {
        pending.status = kFlashUncorrectable;
      } else {
        pending.read_oob = found->oob;
      }
      break;
    case UnitState::kPending:
      error(where(cmd) + ": read of a unit whose program is in flight");
      break;
    default:
      pending.status = kFlashUncorrectable;
      break;
  }
}

void FlashModel::complete(const Pending& pending) {
  ++stats_.completions;
  const FlashCmd& cmd = pending.cmd;
  const uint64_t pbn = cmd.pua >> 10;
  if (cmd.op == kFlashProgram || cmd.op == kFlashProgramDram) {
    Pb& block = pbs_[pbn];
    auto found = block.units.find(static_cast<unsigned>(cmd.pua & 1023));
    if (found == block.units.end()) return;
    if (cmd.op == kFlashProgramDram) {
      const std::vector<uint32_t> now = read_pu(cmd.dram_addr);
      for (unsigned i = 0; i < now.size(); ++i) {
        if (now[i] != found->second.data[i]) {
          error(where(cmd) + ": DRAM at " + hex(cmd.dram_addr + 4 * uint64_t{i}) +
                " changed while its program was in flight");
          break;
        }
      }
    }
    if (pending.status == kFlashOk) {
      found->second.state = UnitState::kProgrammed;
      found->second.programmed_at = now_;
      block.lus += cmd.op == kFlashProgram ? found->second.oob.count : 0;
    } else {
      found->second.state = UnitState::kFailed;
      ++stats_.program_fails;
    }
  } else if (cmd.op == kFlashReadDram) {
    // A PU programmed from the host or a copy has no bytes in the model: it
    // reads as a pattern of its address
    const Unit* found = unit(cmd.pua);
    if (pending.status != kFlashOk || found == nullptr || !dram_write_) return;
    for (unsigned i = 0; i < kPuBytes / 4; ++i) {
      const uint32_t word = found->from_dram ? found->data[i]
                                             : static_cast<uint32_t>(cmd.pua * 0x9e3779b1u + i);
      dram_write_(cmd.dram_addr + 4 * uint64_t{i}, word);
    }
  } else if (cmd.op == kFlashErase) {
    Pb& block = pbs_[pbn];
    block.erase_pending = false;
    ++block.erases;
    block.units.clear();
    block.cut.clear();
    block.last_unit = -1;
    block.has_serial = false;
    block.lus = 0;
    block.garbled = false;
    block.bad = pending.status != kFlashOk;
    if (block.bad) ++stats_.erase_fails;
  }
}

void FlashModel::reset() {
  for (const auto& [id, pending] : outstanding_) {
    ++stats_.forgotten;
    const FlashCmd& cmd = pending.cmd;
    auto block = pbs_.find(cmd.pua >> 10);
    if (block == pbs_.end()) continue;
    if (cmd.op == kFlashErase) {
      block->second.erase_pending = false;
      if ((cmd.pua >> 10) >= config_.garble_cut_from) garble(cmd.pua >> 10);
    }
    if (cmd.op != kFlashProgram && cmd.op != kFlashProgramDram) continue;
    Pb& pb = block->second;
    pb.units.erase(static_cast<unsigned>(cmd.pua & 1023));
    pb.cut.insert(static_cast<unsigned>(cmd.pua & 1023));
    pb.last_unit = pb.units.empty() ? -1 : static_cast<int>(pb.units.rbegin()->first);
    if (pb.units.empty()) pb.has_serial = false;
  }
  outstanding_.clear();
  offered_ = false;
  offered_unknown_ = false;
  unknown_due_ = false;
  cmd_waiting_ = false;
  restart_order();
}

void FlashModel::restart_order() {
  have_seq_ = false;
  have_serial_ = false;
  last_timestamp_ = 0;
}

void FlashModel::drive(bool& cmd_ready, bool& cpl_valid, uint32_t* cpl_words) {
  cmd_ready_ = chance(config_.cmd_ready);
  if (!offered_ && chance(config_.cpl_valid)) {
    if (unknown_due_) {
      const unsigned start = static_cast<unsigned>(random() & 255);
      for (unsigned i = 0; i < 256; ++i) {
        const unsigned id = (start + i) & 255;
        if (outstanding_.count(id) == 0) {
          offered_id_ = id;
          offered_ = true;
          offered_unknown_ = true;
          unknown_due_ = false;
          offered_words_.fill(0);
          put_field(offered_words_.data(), 0, 8, id);
          break;
        }
      }
    } else {
      std::vector<unsigned> due;
      const Pending* oldest = nullptr;
      for (const auto& [id, pending] : outstanding_) {
        if (hold_ && hold_(pending.cmd)) continue;
        if (pending.due <= now_) due.push_back(id);
        if (oldest == nullptr || pending.serial < oldest->serial) oldest = &pending;
      }
      if (config_.in_order) {
        due.clear();
        if (oldest != nullptr && oldest->due <= now_) due.push_back(oldest->cmd.id);
      }
      if (!due.empty()) {
        const unsigned id = due[random() % due.size()];
        const Pending& pending = outstanding_[id];
        offered_id_ = id;
        offered_ = true;
        offered_unknown_ = false;
        offered_words_.fill(0);
        put_field(offered_words_.data(), 0, 8, id);
        put_field(offered_words_.data(), 8, 3, pending.status);
        const bool read = pending.cmd.op == kFlashReadOob || pending.cmd.op == kFlashReadDram;
        if (read && pending.status == kFlashOk) {
          pack_oob(pending.read_oob, offered_words_.data(), kCplOobBase);
        }
      }
    }
  }
  cmd_ready = cmd_ready_;
  cpl_valid = offered_;
  for (unsigned i = 0; i < kFlashCplWords; ++i) {
    cpl_words[i] = offered_ ? offered_words_[i] : static_cast<uint32_t>(random());
  }
  if (!offered_) cpl_words[kFlashCplWords - 1] &= (1u << (kFlashCplBits % 32)) - 1;
}

void FlashModel::sample(bool cmd_valid, const uint32_t* cmd_words, bool cpl_ready, uint64_t now) {
  now_ = now;

  // A command once offered holds valid and payload until it is taken
  if (cmd_waiting_) {
    bool same = cmd_valid;
    for (unsigned i = 0; same && i < kFlashCmdWords; ++i) same = cmd_words[i] == waiting_words_[i];
    if (!same) error("flash command dropped or changed before its transfer");
  }
  cmd_waiting_ = cmd_valid && !cmd_ready_;
  if (cmd_waiting_) {
    ++stats_.cmd_backpressure;
    for (unsigned i = 0; i < kFlashCmdWords; ++i) waiting_words_[i] = cmd_words[i];
  }
  if (cmd_valid && cmd_ready_) accept(unpack_cmd(cmd_words), now);
  if (offered_ && cpl_ready) {
    offered_ = false;
    if (offered_unknown_) {
      ++stats_.unknown_sent;
    } else {
      auto found = outstanding_.find(offered_id_);
      complete(found->second);
      outstanding_.erase(found);
    }
  }
}

}  // namespace thb
