// AXI4 slave DRAM model
#include "axi_dram.h"

#include <cstdio>

namespace thb {

namespace {

constexpr unsigned kBoundary = 4096;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

}  // namespace

AxiDram::AxiDram() : AxiDram(Config()) {}

AxiDram::AxiDram(const Config& config) : config_(config), random_state_(config.seed) {}

// splitmix64, so a seed gives the same run with any standard library
uint64_t AxiDram::next_random() {
  random_state_ += 0x9e3779b97f4a7c15ull;
  uint64_t value = random_state_;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

bool AxiDram::chance(double probability) {
  if (probability >= 1.0) return true;
  if (probability <= 0.0) return false;
  return static_cast<double>(next_random() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

unsigned AxiDram::uniform(unsigned low, unsigned high) {
  if (high <= low) return low;
  return low + static_cast<unsigned>(next_random() % (uint64_t{high} - low + 1));
}

void AxiDram::error(const std::string& text) {
  errors_.push_back("cycle " + std::to_string(stats_.cycles) + ": " + text);
}

void AxiDram::set_fixed_latency(unsigned cycles) { set_variable_latency(cycles, cycles); }

void AxiDram::set_variable_latency(unsigned min_cycles, unsigned max_cycles) {
  config_.read_latency_min = min_cycles;
  config_.read_latency_max = max_cycles;
  config_.write_latency_min = min_cycles;
  config_.write_latency_max = max_cycles;
}

void AxiDram::set_backpressure(double ready, double valid) {
  config_.ar_ready = ready;
  config_.aw_ready = ready;
  config_.w_ready = ready;
  config_.r_valid = valid;
  config_.b_valid = valid;
}

void AxiDram::clear_stats() {
  const unsigned reads = stats_.outstanding_reads;
  const unsigned writes = stats_.outstanding_writes;
  const uint64_t cycles = stats_.cycles;
  stats_ = Stats();
  stats_.cycles = cycles;
  stats_.outstanding_reads = reads;
  stats_.outstanding_writes = writes;
  stats_.max_outstanding_reads = reads;
  stats_.max_outstanding_writes = writes;
}

// Backing store

uint8_t AxiDram::fill_byte(uint64_t addr) const {
  if (config_.fill == kFillZero) return 0;
  uint64_t value = (addr & kAddrMask) * 0x9e3779b97f4a7c15ull;
  value ^= value >> 29;
  value *= 0xbf58476d1ce4e5b9ull;
  return static_cast<uint8_t>(value >> 56);
}

uint8_t AxiDram::read_byte(uint64_t addr) const {
  addr &= kAddrMask;
  auto found = lines_.find(addr / kLineBytes);
  if (found == lines_.end()) return fill_byte(addr);
  return found->second[addr % kLineBytes];
}

void AxiDram::write_byte(uint64_t addr, uint8_t value) {
  addr &= kAddrMask;
  const uint64_t line = addr / kLineBytes;
  auto found = lines_.find(line);
  if (found == lines_.end()) {
    Line fresh;
    for (unsigned offset = 0; offset < kLineBytes; ++offset) {
      fresh[offset] = fill_byte(line * kLineBytes + offset);
    }
    found = lines_.emplace(line, fresh).first;
  }
  found->second[addr % kLineBytes] = value;
}

void AxiDram::read_bytes(uint64_t addr, uint8_t* data, size_t count) const {
  for (size_t index = 0; index < count; ++index) data[index] = read_byte(addr + index);
}

void AxiDram::write_bytes(uint64_t addr, const uint8_t* data, size_t count) {
  for (size_t index = 0; index < count; ++index) write_byte(addr + index, data[index]);
}

uint32_t AxiDram::read_word(uint64_t addr) const {
  uint32_t value = 0;
  for (unsigned byte = 0; byte < 4; ++byte) value |= uint32_t{read_byte(addr + byte)} << (8 * byte);
  return value;
}

void AxiDram::write_word(uint64_t addr, uint32_t value) {
  for (unsigned byte = 0; byte < 4; ++byte) write_byte(addr + byte, static_cast<uint8_t>(value >> (8 * byte)));
}

bool AxiDram::line_present(uint64_t addr) const {
  return lines_.count((addr & kAddrMask) / kLineBytes) != 0;
}

std::vector<uint64_t> AxiDram::lines_present() const {
  std::vector<uint64_t> present;
  for (const auto& entry : lines_) present.push_back(entry.first);
  return present;
}

// Error injection

void AxiDram::inject_error(uint64_t addr, Resp resp, Dir dir, int count) {
  injected_[(addr & kAddrMask) / kLineBytes] = Injected{resp, dir, count};
}

uint8_t AxiDram::pick_error(uint64_t addr, Dir dir) {
  std::vector<uint64_t> lines;
  span_lines(addr, 0, 0, lines);
  auto found = injected_.find(lines.front());
  if (found != injected_.end() && (found->second.dir & dir) && found->second.count != 0) {
    const uint8_t resp = found->second.resp;
    if (found->second.count > 0 && --found->second.count == 0) injected_.erase(found);
    return resp;
  }
  const double probability = dir == kRead ? config_.read_error : config_.write_error;
  if (!chance(probability)) return kOkay;
  if (config_.error_resp != kOkay) return config_.error_resp;
  return (next_random() & 1) ? kSlvErr : kDecErr;
}

// Burst geometry

uint64_t AxiDram::beat_address(uint64_t addr, unsigned size, unsigned beat) const {
  if (beat == 0) return addr;
  const uint64_t bytes = uint64_t{1} << size;
  return (addr & ~(bytes - 1)) + beat * bytes;
}

void AxiDram::span_lines(uint64_t addr, unsigned len, unsigned size,
                         std::vector<uint64_t>& lines) const {
  const uint64_t bytes = uint64_t{1} << size;
  const uint64_t last = (addr & ~(bytes - 1)) + (uint64_t{len} + 1) * bytes - 1;
  lines.clear();
  for (uint64_t line = addr / kLineBytes; line <= last / kLineBytes; ++line) lines.push_back(line);
}

void AxiDram::check_address(const char* channel, uint64_t addr, unsigned len, unsigned size,
                            unsigned burst) {
  const std::string name(channel);
  if (config_.expect_len >= 0 && len != static_cast<unsigned>(config_.expect_len)) {
    error(name + "LEN " + std::to_string(len) + " at " + hex(addr) + ", expected " +
          std::to_string(config_.expect_len));
  }
  if (config_.expect_size >= 0 && size != static_cast<unsigned>(config_.expect_size)) {
    error(name + "SIZE " + std::to_string(size) + " at " + hex(addr) + ", expected " +
          std::to_string(config_.expect_size));
  }
  if (config_.expect_burst >= 0 && burst != static_cast<unsigned>(config_.expect_burst)) {
    error(name + "BURST " + std::to_string(burst) + " at " + hex(addr) + ", expected " +
          std::to_string(config_.expect_burst));
  }
  if ((1u << size) > kDataBytes) error(name + "SIZE " + std::to_string(size) + " wider than the bus");
  if (burst != 1) return;

  const uint64_t bytes = uint64_t{1} << size;
  const uint64_t total = (uint64_t{len} + 1) * bytes;
  const uint64_t first = addr & ~(bytes - 1);
  if ((first / kBoundary) != ((first + total - 1) / kBoundary)) {
    error(name + " burst at " + hex(addr) + " of " + std::to_string(total) + " bytes crosses 4 KiB");
  }
  if (config_.expect_aligned) {
    const bool power_of_two = (total & (total - 1)) == 0;
    const uint64_t align = power_of_two ? total : bytes;
    if (addr % align != 0) error(name + "ADDR " + hex(addr) + " not aligned to the burst");
  }
}

bool AxiDram::read_in_flight(uint64_t line) const {
  std::vector<uint64_t> lines;
  for (const ReadBurst& burst : reads_) {
    span_lines(burst.addr, burst.len, burst.size, lines);
    for (uint64_t other : lines) {
      if (other == line) return true;
    }
  }
  return false;
}

bool AxiDram::write_in_flight(uint64_t line, bool any_id, uint32_t id) const {
  std::vector<uint64_t> lines;
  auto overlaps = [&](const WriteBurst& burst) {
    if (!burst.have_aw || (!any_id && burst.id == id)) return false;
    span_lines(burst.addr, burst.len, burst.size, lines);
    for (uint64_t other : lines) {
      if (other == line) return true;
    }
    return false;
  };
  for (const WriteBurst& burst : writes_) {
    if (overlaps(burst)) return true;
  }
  for (const WriteBurst& burst : responses_) {
    if (overlaps(burst)) return true;
  }
  return false;
}

// Master-side rules held across cycles

void AxiDram::check_hold(const MasterOut& master) {
  if (!last_valid_) return;
  if (last_.arvalid && !last_out_.arready) {
    if (!master.arvalid) {
      error("ARVALID dropped before the handshake");
    } else if (master.arid != last_.arid || master.araddr != last_.araddr ||
               master.arlen != last_.arlen || master.arsize != last_.arsize ||
               master.arburst != last_.arburst) {
      error("AR payload changed while ARVALID waited");
    }
  }
  if (last_.awvalid && !last_out_.awready) {
    if (!master.awvalid) {
      error("AWVALID dropped before the handshake");
    } else if (master.awid != last_.awid || master.awaddr != last_.awaddr ||
               master.awlen != last_.awlen || master.awsize != last_.awsize ||
               master.awburst != last_.awburst) {
      error("AW payload changed while AWVALID waited");
    }
  }
  if (last_.wvalid && !last_out_.wready) {
    bool same = master.wstrb == last_.wstrb && master.wlast == last_.wlast;
    for (unsigned word = 0; word < kDataWords; ++word) same = same && master.wdata[word] == last_.wdata[word];
    if (!master.wvalid) {
      error("WVALID dropped before the handshake");
    } else if (!same) {
      error("W payload changed while WVALID waited");
    }
  }
}

// Address and data channels

void AxiDram::take_ar(const MasterOut& master) {
  const uint64_t addr = master.araddr & kAddrMask;

  std::vector<uint64_t> lines;
  span_lines(addr, master.arlen, master.arsize, lines);
  if (config_.check_hazards) {
    for (uint64_t line : lines) {
      if (write_in_flight(line, true, 0)) {
        error("AR to line " + hex(line * kLineBytes) + " while a write to it is in flight");
      }
    }
  }

  ReadBurst burst;
  burst.id = master.arid;
  burst.addr = addr;
  burst.len = master.arlen;
  burst.size = master.arsize > 5 ? 5 : master.arsize;
  burst.start = stats_.cycles;
  burst.due = stats_.cycles + uniform(config_.read_latency_min < 1 ? 1 : config_.read_latency_min,
                                      config_.read_latency_max);
  burst.beat = 0;
  burst.serial = next_serial_++;

  uint8_t resp = pick_error(addr, kRead);
  if (resp == kOkay && lines.size() > 1) {
    for (size_t index = 1; index < lines.size() && resp == kOkay; ++index) {
      resp = pick_error(lines[index] * kLineBytes, kRead);
    }
  }
  const unsigned error_beat =
      config_.error_one_beat ? static_cast<unsigned>(next_random() % (burst.len + 1)) : 0;
  if (resp != kOkay) ++stats_.read_errors;

  const uint64_t bytes = uint64_t{1} << burst.size;
  for (unsigned beat = 0; beat <= burst.len; ++beat) {
    std::array<uint32_t, kDataWords> data;
    for (unsigned word = 0; word < kDataWords; ++word) data[word] = static_cast<uint32_t>(next_random());
    const uint64_t start = beat_address(addr, burst.size, beat);
    const uint64_t end = (start & ~(bytes - 1)) + bytes;
    for (uint64_t byte = start; byte < end; ++byte) {
      const unsigned lane = byte % kDataBytes;
      uint32_t& word = data[lane / 4];
      const unsigned shift = 8 * (lane % 4);
      word = (word & ~(0xffu << shift)) | (uint32_t{read_byte(byte)} << shift);
    }
    burst.data.push_back(data);
    const bool error_here = !config_.error_one_beat || beat == error_beat;
    burst.resp.push_back(error_here ? resp : uint8_t{kOkay});
  }

  reads_.push_back(burst);
  ++stats_.reads;
}

void AxiDram::take_aw(const MasterOut& master) {
  const uint64_t addr = master.awaddr & kAddrMask;

  if (config_.check_hazards) {
    std::vector<uint64_t> lines;
    span_lines(addr, master.awlen, master.awsize, lines);
    for (uint64_t line : lines) {
      if (read_in_flight(line)) {
        error("AW to line " + hex(line * kLineBytes) + " while a read of it is in flight");
      }
      if (write_in_flight(line, false, master.awid)) {
        error("AW to line " + hex(line * kLineBytes) +
              " while a write to it with another ID is in flight");
      }
    }
  }

  // W data may have come first
  WriteBurst* target = nullptr;
  for (WriteBurst& burst : writes_) {
    if (!burst.have_aw) {
      target = &burst;
      break;
    }
  }
  if (target == nullptr) {
    writes_.push_back(WriteBurst());
    target = &writes_.back();
    target->complete = false;
  }
  target->have_aw = true;
  target->id = master.awid;
  target->addr = addr;
  target->len = master.awlen;
  target->size = master.awsize > 5 ? 5 : master.awsize;
  target->due = 0;
  target->resp = kOkay;

  const size_t beats = target->data.size();
  if (beats > target->len + 1 || (target->complete && beats != target->len + 1)) {
    error("write burst at " + hex(addr) + " had " + std::to_string(beats) +
          " beats before its AW, AWLEN " + std::to_string(target->len));
  }
  ++stats_.writes;
}

void AxiDram::take_w(const MasterOut& master) {
  WriteBurst* target = nullptr;
  for (WriteBurst& burst : writes_) {
    if (!burst.complete) {
      target = &burst;
      break;
    }
  }
  if (target == nullptr) {
    writes_.push_back(WriteBurst());
    target = &writes_.back();
    target->have_aw = false;
    target->complete = false;
  }

  std::array<uint32_t, kDataWords> data;
  for (unsigned word = 0; word < kDataWords; ++word) data[word] = master.wdata[word];
  target->data.push_back(data);
  target->strb.push_back(master.wstrb);
  target->complete = master.wlast;
  ++stats_.write_beats;

  if (target->have_aw) {
    const unsigned beat = static_cast<unsigned>(target->data.size()) - 1;
    if (master.wlast != (beat == target->len)) {
      error("WLAST " + std::to_string(master.wlast) + " on beat " + std::to_string(beat) +
            " of a burst with AWLEN " + std::to_string(target->len) + " at " + hex(target->addr));
      if (beat >= target->len) target->complete = true;
    }
  }
}

// Data written into the store once AW and every beat are in
void AxiDram::finish_write(WriteBurst& burst) {
  burst.resp = pick_error(burst.addr, kWrite);
  burst.due = stats_.cycles + uniform(config_.write_latency_min < 1 ? 1 : config_.write_latency_min,
                                      config_.write_latency_max);
  if (burst.resp != kOkay) {
    ++stats_.write_errors;
    return;
  }
  const uint64_t bytes = uint64_t{1} << burst.size;
  for (unsigned beat = 0; beat < burst.data.size() && beat <= burst.len; ++beat) {
    const uint64_t start = beat_address(burst.addr, burst.size, beat);
    const uint64_t end = (start & ~(bytes - 1)) + bytes;
    uint32_t lanes = 0;
    for (uint64_t byte = start; byte < end; ++byte) {
      const unsigned lane = byte % kDataBytes;
      lanes |= 1u << lane;
      if (burst.strb[beat] & (1u << lane)) {
        write_byte(byte, static_cast<uint8_t>(burst.data[beat][lane / 4] >> (8 * (lane % 4))));
      }
    }
    if (burst.strb[beat] & ~lanes) error("WSTRB outside the lanes of beat at " + hex(start));
  }
}

// Response selection

void AxiDram::choose_read(SlaveOut& slave) {
  const uint64_t next_cycle = stats_.cycles + 1;
  int pick = -1;
  if (read_active_ >= 0 && !config_.interleave) {
    for (size_t index = 0; index < reads_.size(); ++index) {
      if (reads_[index].serial == static_cast<uint64_t>(read_active_)) pick = static_cast<int>(index);
    }
  } else if (!config_.reorder) {
    if (!reads_.empty() && reads_.front().due <= next_cycle) pick = 0;
  } else {
    std::vector<int> eligible;
    std::vector<uint32_t> seen;
    for (size_t index = 0; index < reads_.size(); ++index) {
      const ReadBurst& burst = reads_[index];
      bool earlier = false;
      for (uint32_t id : seen) earlier = earlier || id == burst.id;
      seen.push_back(burst.id);
      if (!earlier && burst.due <= next_cycle) eligible.push_back(static_cast<int>(index));
    }
    if (!eligible.empty()) pick = eligible[next_random() % eligible.size()];
  }

  slave.rvalid = false;
  if (pick < 0 || !chance(config_.r_valid)) return;
  const ReadBurst& burst = reads_[pick];
  slave.rvalid = true;
  slave.rid = burst.id;
  for (unsigned word = 0; word < kDataWords; ++word) slave.rdata[word] = burst.data[burst.beat][word];
  slave.rresp = burst.resp[burst.beat];
  slave.rlast = burst.beat == burst.len;
  read_offered_ = static_cast<int64_t>(burst.serial);
}

void AxiDram::choose_write_response(SlaveOut& slave) {
  const uint64_t next_cycle = stats_.cycles + 1;
  int pick = -1;
  if (!config_.reorder) {
    if (!responses_.empty() && responses_.front().due <= next_cycle) pick = 0;
  } else {
    std::vector<int> eligible;
    std::vector<uint32_t> seen;
    for (size_t index = 0; index < responses_.size(); ++index) {
      const WriteBurst& burst = responses_[index];
      bool earlier = false;
      for (uint32_t id : seen) earlier = earlier || id == burst.id;
      seen.push_back(burst.id);
      if (!earlier && burst.due <= next_cycle) eligible.push_back(static_cast<int>(index));
    }
    if (!eligible.empty()) pick = eligible[next_random() % eligible.size()];
  }

  slave.bvalid = false;
  if (pick < 0 || !chance(config_.b_valid)) return;
  slave.bvalid = true;
  slave.bid = responses_[pick].id;
  slave.bresp = responses_[pick].resp;
  write_offered_ = pick;
}

void AxiDram::drop_all() {
  reads_.clear();
  writes_.clear();
  responses_.clear();
  read_active_ = -1;
  read_offered_ = -1;
  write_offered_ = -1;
  stats_.outstanding_reads = 0;
  stats_.outstanding_writes = 0;
}

bool AxiDram::idle() const {
  return reads_.empty() && writes_.empty() && responses_.empty() && !out_.rvalid && !out_.bvalid;
}

// One clock cycle

void AxiDram::step(const MasterOut& master, SlaveOut& slave, bool in_reset) {
  if (in_reset) {
    if (master.arvalid || master.awvalid || master.wvalid) error("AR, AW or W valid during reset");
    drop_all();
    out_ = SlaveOut();
    slave = out_;
    last_valid_ = false;
    ++stats_.cycles;
    return;
  }

  check_hold(master);

  // Burst shape, once per new request
  const bool ar_held = last_valid_ && last_.arvalid && !last_out_.arready;
  const bool aw_held = last_valid_ && last_.awvalid && !last_out_.awready;
  if (master.arvalid && !ar_held) {
    check_address("AR", master.araddr & kAddrMask, master.arlen, master.arsize, master.arburst);
  }
  if (master.awvalid && !aw_held) {
    check_address("AW", master.awaddr & kAddrMask, master.awlen, master.awsize, master.awburst);
  }

  // Handshakes at the coming edge
  const bool ar_fire = master.arvalid && out_.arready;
  const bool aw_fire = master.awvalid && out_.awready;
  const bool w_fire = master.wvalid && out_.wready;
  const bool r_fire = out_.rvalid && master.rready;
  const bool b_fire = out_.bvalid && master.bready;

  if (r_fire) {
    ++stats_.read_beats;
    for (size_t index = 0; index < reads_.size(); ++index) {
      ReadBurst& burst = reads_[index];
      if (burst.serial != static_cast<uint64_t>(read_offered_)) continue;
      ++burst.beat;
      if (burst.beat > burst.len) {
        stats_.read_latency_sum += stats_.cycles - burst.start;
        reads_.erase(reads_.begin() + static_cast<long>(index));
        read_active_ = -1;
      } else {
        read_active_ = static_cast<int64_t>(burst.serial);
      }
      break;
    }
  }
  if (b_fire) responses_.erase(responses_.begin() + write_offered_);

  if (ar_fire) take_ar(master);
  if (aw_fire) take_aw(master);
  if (w_fire) take_w(master);

  // Whole writes leave for the response queue in AW order
  while (!writes_.empty() && writes_.front().have_aw && writes_.front().complete) {
    finish_write(writes_.front());
    responses_.push_back(writes_.front());
    writes_.pop_front();
  }

  unsigned writes_open = static_cast<unsigned>(responses_.size());
  for (const WriteBurst& burst : writes_) writes_open += burst.have_aw ? 1 : 0;
  stats_.outstanding_reads = static_cast<unsigned>(reads_.size());
  stats_.outstanding_writes = writes_open;
  if (stats_.outstanding_reads > stats_.max_outstanding_reads) {
    stats_.max_outstanding_reads = stats_.outstanding_reads;
  }
  if (writes_open > stats_.max_outstanding_writes) stats_.max_outstanding_writes = writes_open;

  last_ = master;
  last_out_ = out_;
  last_valid_ = true;

  // Outputs for the next cycle; a valid not yet taken stays as it is
  SlaveOut next = out_;
  next.arready = chance(config_.ar_ready) &&
                 (config_.max_reads == 0 || reads_.size() < config_.max_reads);
  next.awready = chance(config_.aw_ready) &&
                 (config_.max_writes == 0 || writes_open < config_.max_writes);
  next.wready = chance(config_.w_ready);
  if (!out_.rvalid || r_fire) choose_read(next);
  if (!out_.bvalid || b_fire) choose_write_response(next);

  ++stats_.cycles;
  out_ = next;
  slave = out_;
}

}  // namespace thb
