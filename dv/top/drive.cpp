// Formatted drive: bring-up, the map model of host writes and the end checks
#include <algorithm>
#include <cstdio>
#include <map>
#include <set>

#include "Vthb_top.h"
#include "env.h"
#include "thb_regs.h"

namespace thb::top {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

std::string location_text(const ref::Location& location) {
  if (!location.mapped) return "unmapped";
  return "PB " + std::to_string(location.pua >> 10) + " unit " +
         std::to_string(location.pua & 1023) + " slot " + std::to_string(location.slot);
}

uint32_t low(uint64_t value) { return static_cast<uint32_t>(value); }
uint32_t high(uint64_t value) { return static_cast<uint32_t>(value >> 32); }

}  // namespace

// ---------------------------------------------------------------------------
// Bring-up
// ---------------------------------------------------------------------------

void Env::format(bool enable) {
  const ref::Regions& regions = options_.regions;
  const DriveConfig& drive = options_.drive;
  write_mode_ = false;
  write_reg(THB_REG_CTRL, 0);
  write_reg(THB_REG_DIR_BASE_LO, low(regions.dir_base));
  write_reg(THB_REG_DIR_BASE_HI, high(regions.dir_base));
  write_reg(THB_REG_HEAP_BASE_LO, low(regions.heap_base));
  write_reg(THB_REG_HEAP_BASE_HI, high(regions.heap_base));
  write_reg(THB_REG_HEAP_SIZE_LO, low(regions.heap_size));
  write_reg(THB_REG_HEAP_SIZE_HI, high(regions.heap_size));
  write_reg(THB_REG_HEAP_META_BASE_LO, low(drive.heap_meta_base));
  write_reg(THB_REG_HEAP_META_BASE_HI, high(drive.heap_meta_base));
  write_reg(THB_REG_BLOCK_BASE_LO, low(drive.block_base));
  write_reg(THB_REG_BLOCK_BASE_HI, high(drive.block_base));
  write_reg(THB_REG_CKPT_BASE_LO, low(drive.ckpt_base));
  write_reg(THB_REG_CKPT_BASE_HI, high(drive.ckpt_base));
  write_reg(THB_REG_LB_COUNT, regions.lb_count);
  write_reg(THB_REG_PB_COUNT, drive.pb_count);
  write_reg(THB_REG_GC_THRESHOLD, drive.gc_threshold);
  write_reg(THB_REG_RESERVE, drive.reserve);
  write_reg(THB_REG_BATCH_TIMEOUT, drive.batch_timeout);
  write_reg(THB_REG_TS_PRESCALE, drive.ts_prescale);
  write_reg(THB_REG_IRQ_ENABLE, THB_IRQ_ALL_MASK);
  write_reg(THB_REG_IRQ_STATUS, THB_IRQ_FORMAT_DONE_MASK);

  const uint32_t formats = read_reg(THB_REG_FORMATS);
  const uint32_t bad_blocks = read_reg(THB_REG_BAD_BLOCKS);
  const uint64_t erase_fails = flash_.stats().erase_fails;
  flash_.take_erase_log();
  flash_.restart_order();

  // Format: every PB erased once, the directory cleared, the pool built
  write_reg(THB_REG_CMD, THB_CMD_FORMAT_MASK);
  const uint64_t start = cycle_;
  check(read_reg(THB_REG_STATUS) & THB_STATUS_FORMAT_BUSY_MASK,
        "STATUS.FORMAT_BUSY not set after CMD.FORMAT");
  const uint64_t limit = 50000 + 400 * uint64_t{drive.pb_count} + 4 * uint64_t{regions.lb_count};
  const uint64_t watchdog = options_.watchdog;
  options_.watchdog = limit;
  bool busy = true;
  while (busy && cycle_ - start < limit) {
    tick(64);
    busy = read_reg(THB_REG_STATUS) & THB_STATUS_FORMAT_BUSY_MASK;
  }
  options_.watchdog = watchdog;
  if (busy) {
    fail("format still busy after " + std::to_string(limit) + " cycles");
    throw TestAbort{};
  }
  note("format took " + std::to_string(cycle_ - start) + " cycles for " +
       std::to_string(drive.pb_count) + " PBs");
  run_until([this] { return flash_.idle(); }, 10000);
  check(flash_.idle(), "flash commands still open after the format");

  const std::map<uint64_t, unsigned> erased = flash_.take_erase_log();
  for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
    auto found = erased.find(pb);
    const unsigned count = found == erased.end() ? 0 : found->second;
    if (count != 1) {
      fail("format erased PB " + std::to_string(pb) + " " + std::to_string(count) + " times");
      throw TestAbort{};
    }
  }
  for (const auto& [pb, count] : erased) {
    if (pb >= drive.pb_count) {
      fail("format erased PB " + std::to_string(pb) + " beyond PB_COUNT");
      break;
    }
  }
  const uint64_t failed = flash_.stats().erase_fails - erase_fails;
  const uint32_t free_pbs = read_reg(THB_REG_FREE_PBS);
  if (free_pbs != drive.pb_count - failed) {
    fail("FREE_PBS " + std::to_string(free_pbs) + " after format, want " +
         std::to_string(drive.pb_count - failed));
    tick(5000);
    note("FREE_PBS " + std::to_string(read_reg(THB_REG_FREE_PBS)) + " 5,000 cycles later");
    std::string states;
    for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
      const uint32_t word1 = coherent_word(drive.block_base + 32 * pb + 4);
      states += " " + std::to_string((word1 >> 16) & 7);
    }
    note("block table states after the format:" + states);
  }
  check(read_reg(THB_REG_FORMATS) == formats + 1, "FORMATS did not count the format");
  const uint32_t bad = read_reg(THB_REG_BAD_BLOCKS) - bad_blocks;
  check(bad == failed, "BAD_BLOCKS moved by " + std::to_string(bad) + " in the format, want " +
                           std::to_string(failed));
  check(read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_FORMAT_DONE_MASK,
        "IRQ_STATUS.FORMAT_DONE not set after the format");
  write_reg(THB_REG_IRQ_STATUS, THB_IRQ_FORMAT_DONE_MASK);
  const std::vector<uint32_t> entries = directory();
  for (uint32_t lbn = 0; lbn < regions.lb_count; ++lbn) {
    if (entries[lbn] != 0) {
      fail("directory entry of LB " + std::to_string(lbn) + " is " + hex(entries[lbn]) +
           " after the format");
      break;
    }
  }

  // A fresh map model
  versions_.clear();
  pending_lookups_.clear();
  wave_.clear();
  predicted_.clear();
  write_mode_ = true;
  if (enable) write_reg(THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
}

// ---------------------------------------------------------------------------
// Map model
// ---------------------------------------------------------------------------

uint64_t Env::write_accepted(uint64_t lpn, uint64_t order) {
  Version version;
  version.order = order;
  version.token = ++tokens_;
  versions_[lpn].push_back(version);
  return version.token;
}

void Env::model_response(const Request& request, uint64_t order, uint64_t token,
                         unsigned allowed, const Response& response) {
  const uint64_t lpn = request.lpn;
  const std::string what = std::string(request.op == kWrite ? "write" : "lookup") + " tag " +
                           std::to_string(response.tag) + " lpn " + hex(lpn) + " (LB " +
                           std::to_string(lpn >> ref::kPosBits) + " p " +
                           std::to_string(lpn & (ref::kLusPerLb - 1)) + ")";
  if (!((allowed >> response.status) & 1)) {
    fail(what + ": got " + rsp_name(response.status));
    const uint32_t lbn = static_cast<uint32_t>(lpn >> ref::kPosBits);
    if (described_.size() < 4 && described_.insert(lbn).second) {
      uint64_t addr = 0;
      const std::vector<uint32_t> words = coherent_descriptor(lbn, &addr);
      note("LB " + std::to_string(lbn) + " descriptor at " + hex(addr) + ": " +
           ref::to_hex(words));

      // Neighbours in the heap, for overlaps
      const std::vector<uint32_t> entries = directory();
      const uint32_t entry = entries[lbn];
      for (uint32_t other = 0; other < entries.size(); ++other) {
        if (other == lbn || entries[other] == 0) continue;
        if (entries[other] + 64 < entry || entries[other] > entry + 64) continue;
        const std::vector<uint32_t> near = descriptor_at(entries[other]);
        note("  LB " + std::to_string(other) + " at " +
             hex(options_.regions.heap_base + 16 * uint64_t{entries[other]}) + ", " +
             std::to_string(near.size()) + " words: " + ref::to_hex(near));
      }
    }
  }
  if (response.status != kRspOk && (response.pua != 0 || response.slot != 0)) {
    fail(what + ": " + std::string(rsp_name(response.status)) + " with nonzero slot or PUA");
  }

  if (request.op == kLookup) {
    PendingLookup lookup;
    lookup.lpn = lpn;
    lookup.order = order;
    lookup.allowed = allowed;
    lookup.response = response;
    lookup.what = what;
    pending_lookups_.push_back(lookup);
    check_lookup(pending_lookups_.size() - 1);
    return;
  }

  std::vector<Version>& chain = versions_[lpn];
  Version* version = nullptr;
  for (Version& candidate : chain) {
    if (candidate.order == order) version = &candidate;
  }
  if (version == nullptr || version->token != token) {
    fail(what + ": the model has no such write");
    return;
  }
  if (response.status == kRspOk) {
    // The location must hold this write's data, programmed and completed
    const FlashModel::Unit* unit = flash_.unit(response.pua);
    const ref::Location location{true, response.pua, response.slot};
    if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed) {
      fail(what + ": answered with " + location_text(location) +
           ", which is not a completed program");
    } else if (response.slot >= unit->oob.count || unit->oob.slots[response.slot].lpn != lpn ||
               unit->tokens[response.slot] != token) {
      fail(what + ": answered with " + location_text(location) +
           ", which does not hold this write's data");
    }
    version->state = 1;
    version->location = location;
    wave_.push_back({lpn, order});
  } else {
    version->state = 2;
  }
  for (size_t i = pending_lookups_.size(); i-- > 0;) {
    if (pending_lookups_[i].lpn == lpn) check_lookup(i);
  }
}

// A lookup sees the last write to its LPN accepted before it that committed;
// it is judged once every such write has been answered
void Env::check_lookup(size_t index) {
  const PendingLookup lookup = pending_lookups_[index];
  ref::Location expected;
  auto found = versions_.find(lookup.lpn);
  if (found != versions_.end()) {
    for (const Version& version : found->second) {
      if (version.order > lookup.order) break;
      if (version.state == 0) return;
      if (version.state == 1) expected = version.location;
    }
  }
  pending_lookups_.erase(pending_lookups_.begin() + static_cast<long>(index));
  const Response& response = lookup.response;
  if (response.status != kRspOk && response.status != kRspUnmapped) return;
  const ref::Location seen{response.status == kRspOk, response.pua, response.slot};
  if (seen != expected) {
    fail(lookup.what + ": got " + location_text(seen) + ", want " + location_text(expected));
  }
}

ref::Location Env::current(uint64_t lpn) const {
  ref::Location location;
  auto found = versions_.find(lpn);
  if (found == versions_.end()) return location;
  for (const Version& version : found->second) {
    if (version.state == 1) location = version.location;
  }
  return location;
}

uint64_t Env::kept_mappings() const {
  uint64_t count = 0;
  for (const auto& [lpn, chain] : versions_) {
    bool committed = false;
    bool kept = false;
    for (const Version& version : chain) {
      kept = kept || (committed && version.state == 2);
      committed = committed || version.state == 1;
    }
    count += kept;
  }
  return count;
}

std::vector<uint64_t> Env::written_lpns() const {
  std::vector<uint64_t> lpns;
  for (const auto& [lpn, chain] : versions_) {
    for (const Version& version : chain) {
      if (version.state == 1) {
        lpns.push_back(lpn);
        break;
      }
    }
  }
  std::sort(lpns.begin(), lpns.end());
  return lpns;
}

// The writes answered since the last wave, applied as one group per LB; a
// second write to one LPN starts a new group, since it went in a later batch
void Env::apply_wave() {
  std::map<uint32_t, std::vector<ref::WrittenLu>> groups;
  std::map<uint32_t, std::set<unsigned>> positions;
  std::sort(wave_.begin(), wave_.end(),
            [](const auto& a, const auto& b) { return a.second < b.second; });
  auto flush = [this, &groups, &positions](uint32_t lbn) {
    if (groups[lbn].empty()) return;
    predicted_[lbn] = ref::apply_writes(predicted_[lbn], lbn, groups[lbn], 0);
    groups[lbn].clear();
    positions[lbn].clear();
  };
  for (const auto& [lpn, order] : wave_) {
    const uint32_t lbn = static_cast<uint32_t>(lpn >> ref::kPosBits);
    const unsigned pos = static_cast<unsigned>(lpn & (ref::kLusPerLb - 1));
    ref::Location location;
    for (const Version& version : versions_[lpn]) {
      if (version.order == order) location = version.location;
    }
    if (positions[lbn].count(pos) != 0) flush(lbn);
    groups[lbn].push_back({pos, location.pua, location.slot});
    positions[lbn].insert(pos);
  }
  for (auto& [lbn, group] : groups) flush(lbn);
  wave_.clear();
}

// ---------------------------------------------------------------------------
// DRAM as the design sees it
// ---------------------------------------------------------------------------

uint32_t Env::coherent_word(uint64_t addr) {
  uint32_t line[16];
  if (cache_line(addr & ~uint64_t{63}, line)) return line[(addr & 63) / 4];
  return dram_.read_word(addr);
}

std::vector<uint32_t> Env::directory() {
  const ref::Regions& regions = options_.regions;
  std::vector<uint32_t> entries(regions.lb_count, 0);
  for (uint32_t first = 0; first < regions.lb_count; first += 16) {
    const uint64_t line = regions.dir_base + 4 * uint64_t{first};
    uint32_t words[16];
    if (!cache_line(line, words)) {
      for (unsigned i = 0; i < 16; ++i) words[i] = dram_.read_word(line + 4 * i);
    }
    for (unsigned i = 0; i < 16 && first + i < regions.lb_count; ++i) entries[first + i] = words[i];
  }
  return entries;
}

std::vector<uint32_t> Env::coherent_descriptor(uint32_t lbn, uint64_t* addr) {
  const ref::Regions& regions = options_.regions;
  const uint32_t entry = coherent_word(regions.dir_base + 4 * uint64_t{lbn});
  if (addr != nullptr) *addr = entry == 0 ? 0 : regions.heap_base + 16 * uint64_t{entry};
  return descriptor_at(entry);
}

std::vector<uint32_t> Env::descriptor_at(uint32_t entry) {
  const ref::Regions& regions = options_.regions;
  if (entry == 0) return {};
  const uint64_t start = regions.heap_base + 16 * uint64_t{entry};

  // Header first for the length, then the whole descriptor a line at a time
  std::map<uint64_t, std::array<uint32_t, 16>> lines;
  auto word = [this, &lines, start](uint64_t index) {
    const uint64_t at = start + 4 * index;
    const uint64_t line = at & ~uint64_t{63};
    auto found = lines.find(line);
    if (found == lines.end()) {
      std::array<uint32_t, 16> data{};
      if (!cache_line(line, data.data())) {
        for (unsigned i = 0; i < 16; ++i) data[i] = dram_.read_word(line + 4 * i);
      }
      found = lines.emplace(line, data).first;
    }
    return found->second[(at & 63) / 4];
  };
  const ref::Parsed parsed = ref::parse_descriptor(word);
  std::vector<uint32_t> words;
  const unsigned total = std::min<unsigned>(std::max<unsigned>(parsed.total_words, 4), 2048);
  for (unsigned i = 0; i < total; ++i) words.push_back(word(i));
  return words;
}

// ---------------------------------------------------------------------------
// End checks of a formatted drive
// ---------------------------------------------------------------------------

void Env::check_drive(const DriveCheck& what) {
  const ref::Regions& regions = options_.regions;
  const DriveConfig& drive = options_.drive;
  check(write_mode_, "drive checks on a drive that was not formatted");
  drain(2000000);
  check(pending_lookups_.empty(), std::to_string(pending_lookups_.size()) +
                                      " lookups still wait for the writes ahead of them");
  if (!wave_.empty() && what.exact) apply_wave();

  // Invariant 1: every written LPN resolves to its latest committed version
  std::vector<uint64_t> lpns = written_lpns();
  std::vector<uint64_t> sample = lpns;
  if (sample.size() > what.max_lookups) {
    for (size_t i = 0; i < what.max_lookups; ++i) {
      std::swap(sample[i], sample[i + random() % (sample.size() - i)]);
    }
    sample.resize(what.max_lookups);
    note("looking up " + std::to_string(sample.size()) + " of " + std::to_string(lpns.size()) +
         " written LPNs, chosen at random");
  }
  const unsigned errors = lookup_errors_;
  lookup_errors_ = 0;
  for (uint64_t lpn : sample) {
    Request request;
    request.lpn = lpn;
    cmd_.push(request);
  }
  drain(2000000);
  lookup_errors_ = errors;
  check(pending_lookups_.empty(), "lookups of written LPNs left unresolved");

  // Write-backs in flight reach DRAM before it is read
  run_until([this] { return dram_.idle(); }, 20000);

  // Expected flat map per LB
  std::map<uint32_t, ref::FlatLb> flats;
  std::map<std::pair<uint64_t, unsigned>, uint64_t> owners;
  std::map<uint64_t, uint64_t> referenced;  // LUs per PB
  for (uint64_t lpn : lpns) {
    const uint32_t lbn = static_cast<uint32_t>(lpn >> ref::kPosBits);
    const ref::Location location = current(lpn);
    flats[lbn][lpn & (ref::kLusPerLb - 1)] = location;

    // Invariant 2: each valid unit is referenced by exactly one LPN
    const auto key = std::make_pair(location.pua, location.slot);
    auto [owner, fresh] = owners.emplace(key, lpn);
    if (!fresh) {
      fail("LPNs " + hex(owner->second) + " and " + hex(lpn) + " both map to " +
           location_text(location));
    }
    ++referenced[location.pua >> 10];

    // The data in flash is the write's own
    const FlashModel::Unit* unit = flash_.unit(location.pua);
    uint64_t token = 0;
    for (const Version& version : versions_[lpn]) {
      if (version.state == 1) token = version.token;
    }
    if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed ||
        location.slot >= unit->oob.count || unit->oob.slots[location.slot].lpn != lpn ||
        unit->tokens[location.slot] != token) {
      fail("LPN " + hex(lpn) + ": flash at " + location_text(location) +
           " does not hold its latest data");
    }
  }

  // Invariant 3: decoding every descriptor reproduces the flat map
  struct Block {
    uint64_t start;
    uint64_t end;
    uint32_t lbn;
  };
  std::vector<Block> blocks;
  uint64_t descriptors = 0;
  uint64_t header_only = 0;
  uint64_t bits = 0;
  unsigned reported = 0;
  const std::vector<uint32_t> entries = directory();
  for (uint32_t lbn = 0; lbn < regions.lb_count; ++lbn) {
    const uint64_t addr = regions.heap_base + 16 * uint64_t{entries[lbn]};
    const std::vector<uint32_t> words = descriptor_at(entries[lbn]);
    auto flat = flats.find(lbn);
    if (words.empty()) {
      if (flat != flats.end()) {
        fail("LB " + std::to_string(lbn) + " has written LUs but directory entry 0");
      }
      continue;
    }
    const std::string where = "LB " + std::to_string(lbn) + " descriptor at " + hex(addr);
    const ref::StoredDescriptor stored = ref::read_stored(ref::vector_reader(words), lbn);
    for (const std::string& fault : stored.faults) fail(where + ": " + fault);
    if (!stored.faults.empty()) {
      if (reported++ < 4) note(where + ": " + ref::to_hex(words));
      continue;
    }
    const ref::Parsed& parsed = stored.parsed;
    ++descriptors;
    bits += 32 * uint64_t{parsed.total_words};
    if (parsed.total_words == ref::kHeaderWords) ++header_only;
    const uint64_t size = uint64_t{16} << parsed.header.size_class;
    blocks.push_back({addr, addr + size, lbn});
    check(addr >= regions.heap_base && addr + size <= regions.heap_base + regions.heap_size,
          where + ": class " + std::to_string(parsed.header.size_class) +
              " block lies outside the heap");
    check((addr - regions.heap_base) % size == 0,
          where + ": not aligned to its size class of " + std::to_string(size) + " bytes");

    const ref::FlatLb got = ref::flat_of(parsed.state);
    const ref::FlatLb want = flat == flats.end() ? ref::FlatLb{} : flat->second;
    for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
      if (got[p] != want[p]) {
        fail(where + ": p " + std::to_string(p) + " decodes to " + location_text(got[p]) +
             ", the model has " + location_text(want[p]));
        if (reported++ < 4) note(where + ": " + ref::to_hex(words));
        break;
      }
    }

    if (what.exact) {
      const std::optional<ref::LbState>& predicted = predicted_[lbn];
      if (!predicted) {
        fail(where + ": the wave model has no state for this LB");
        continue;
      }
      ref::LbState expected = *predicted;
      expected.timestamp = parsed.state.timestamp;
      const std::string difference = ref::compare_states(expected, parsed.state, false);
      const std::vector<uint32_t> encoded = ref::encode(expected);
      if (!difference.empty() || encoded != words) {
        fail(where + ": differs from the wave model, " +
             (difference.empty() ? std::string("words") : difference));
        if (reported++ < 4) {
          note(where + ": " + ref::to_hex(words));
          note("expected " + ref::to_hex(encoded));
        }
      }
    }
  }
  std::sort(blocks.begin(), blocks.end(),
            [](const Block& a, const Block& b) { return a.start < b.start; });
  for (size_t i = 1; i < blocks.size(); ++i) {
    if (blocks[i].start < blocks[i - 1].end) {
      fail("heap blocks of LB " + std::to_string(blocks[i - 1].lbn) + " and LB " +
           std::to_string(blocks[i].lbn) + " overlap");
    }
  }
  char text[200];
  std::snprintf(text, sizeof(text),
                "%llu descriptors, %llu of them 128 bits, %.1f bits per descriptor on average",
                static_cast<unsigned long long>(descriptors),
                static_cast<unsigned long long>(header_only),
                descriptors ? static_cast<double>(bits) / descriptors : 0.0);
  note(text);

  // Invariant 2, block table side
  uint32_t free_entries = 0;
  for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
    const uint64_t entry = drive.block_base + 32 * pb;
    const uint32_t word0 = coherent_word(entry);
    const uint32_t word1 = coherent_word(entry + 4);
    const uint32_t serial = coherent_word(entry + 8);
    const unsigned curpgs = word0 & 0x3fff;
    const unsigned maxpgs = (word0 >> 16) & 0x3fff;
    const unsigned pending = word1 & 0x3fff;
    const unsigned state = (word1 >> 16) & 7;
    const FlashModel::Pb* flash = flash_.pb(pb);
    const std::string at = "block table entry of PB " + std::to_string(pb);
    const bool bad = flash != nullptr && flash->bad;
    bool program_failed = false;
    if (flash != nullptr) {
      for (const auto& [index, unit] : flash->units) {
        program_failed = program_failed || unit.state == FlashModel::UnitState::kFailed;
      }
    }
    if (bad || program_failed) {
      check(state == 5, at + ": state " + std::to_string(state) + ", want 5 (bad)");
      continue;
    }
    const uint64_t lus = flash == nullptr ? 0 : flash->lus;
    const uint64_t want_cur = referenced.count(pb) ? referenced[pb] : 0;
    check(curpgs == want_cur, at + ": curpgs " + std::to_string(curpgs) + ", want " +
                                  std::to_string(want_cur));
    check(maxpgs == lus,
          at + ": maxpgs " + std::to_string(maxpgs) + ", want " + std::to_string(lus));
    check(pending == 0, at + ": pending " + std::to_string(pending) + " at idle");
    if (lus == 0) {
      check(state == 0 || state == 1, at + ": unprogrammed PB in state " + std::to_string(state));
    } else {
      check(state >= 1 && state <= 3, at + ": programmed PB in state " + std::to_string(state));
      check(flash == nullptr || !flash->has_serial || serial == flash->serial,
            at + ": serial " + std::to_string(serial) + ", its programs carry " +
                std::to_string(flash ? flash->serial : 0));
      const bool full = flash != nullptr && flash->last_unit == static_cast<int>(kUnitsPerPb) - 1;
      if (full) check(state == 3, at + ": full PB with nothing pending in state " +
                                      std::to_string(state) + ", want 3 (listed)");
    }
    free_entries += state == 0;
  }
  const uint32_t free_pbs = read_reg(THB_REG_FREE_PBS);
  check(free_pbs == free_entries, "FREE_PBS " + std::to_string(free_pbs) + ", " +
                                      std::to_string(free_entries) +
                                      " block table entries are free");

  // Counters
  const CommandEngine::Stats& stats = cmd_.stats();
  const uint32_t writes = read_reg(THB_REG_WRITES);
  check(writes == stats.writes_ok, "WRITES " + std::to_string(writes) + ", want " +
                                       std::to_string(stats.writes_ok) + " committed writes");
  const uint32_t lookups = read_reg(THB_REG_LOOKUPS);
  check(lookups == stats.lookup_responses, "LOOKUPS " + std::to_string(lookups) + ", want " +
                                               std::to_string(stats.lookup_responses));
}

}  // namespace thb::top
