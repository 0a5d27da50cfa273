// Descriptor cache testbench core
#include "cache_bench.h"

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <stdexcept>

#include "Vtb_cache_top.h"
#include "Vtb_cache_top__Dpi.h"
#include "svdpi.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace thb {

namespace {

constexpr unsigned kMaxPrinted = 25;
constexpr unsigned kSettleCycles = 8;

// Field writers for flat client ports, whatever type Verilator gave them
template <typename T>
void put_bits(T& target, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const T mask = static_cast<T>(T{1} << (lsb + bit));
    if ((value >> bit) & 1) {
      target |= mask;
    } else {
      target &= static_cast<T>(~mask);
    }
  }
}

template <std::size_t N>
void put_bits(VlWide<N>& target, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    const unsigned index = lsb + bit;
    const uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      target[index / 32] |= mask;
    } else {
      target[index / 32] &= ~mask;
    }
  }
}

template <typename T>
bool get_bit(const T& source, unsigned index) {
  return (source >> index) & 1;
}

template <std::size_t N>
bool get_bit(const VlWide<N>& source, unsigned index) {
  return (source[index / 32] >> (index % 32)) & 1;
}

}  // namespace

const char* op_name(unsigned op) {
  static const char* const names[] = {"read", "write-mask", "write-full", "cas", "flush-all", "inval-all"};
  return op < 6 ? names[op] : "bad-op";
}

uint32_t LineData::word(unsigned index) const {
  uint32_t value;
  std::memcpy(&value, &bytes[index * 4], 4);
  return value;
}

void LineData::set_word(unsigned index, uint32_t value) { std::memcpy(&bytes[index * 4], &value, 4); }

std::string LineData::text() const {
  std::string out;
  char part[12];
  for (int word = 15; word >= 0; --word) {
    std::snprintf(part, sizeof(part), "%08x", this->word(static_cast<unsigned>(word)));
    out += part;
    if (word == 8) out += "_";
  }
  return out;
}

// Reference model

LineData MemoryModel::get(uint64_t line) const {
  auto found = lines_.find(line);
  if (found != lines_.end()) return found->second;
  LineData value;
  for (unsigned byte = 0; byte < kLineBytes; ++byte) value.bytes[byte] = dram_.fill_byte(line * kLineBytes + byte);
  return value;
}

void MemoryModel::revert(uint64_t line) {
  LineData value;
  dram_.read_bytes(line * kLineBytes, value.bytes.data(), kLineBytes);
  lines_[line] = value;
}

void MemoryModel::revert_all() {
  for (auto& entry : lines_) dram_.read_bytes(entry.first * kLineBytes, entry.second.bytes.data(), kLineBytes);
}

void MemoryModel::apply(const Request& request, LineData& data, bool& cas_ok) {
  LineData value = get(request.line);
  data = LineData();
  cas_ok = false;
  switch (request.op) {
    case kRead:
      data = value;
      break;
    case kWriteMask:
      for (unsigned byte = 0; byte < kLineBytes; ++byte) {
        if ((request.byte_en >> byte) & 1) value.bytes[byte] = request.data.bytes[byte];
      }
      set(request.line, value);
      break;
    case kWriteFull:
      set(request.line, request.data);
      break;
    case kCas:
      data = value;
      if (value.word(request.cas_word) == request.cas_expect) {
        value.set_word(request.cas_word, request.cas_new);
        cas_ok = true;
      }
      set(request.line, value);
      break;
    default:
      break;
  }
}

// Bench

Bench::Bench(const std::string& name, const Options& options, int argc, char** argv)
    : name_(name),
      options_(options),
      context_(new VerilatedContext),
      dram_(options.dram),
      model_(dram_),
      random_state_(options.seed * 0x2545f4914f6cdd1dull + 1) {
  context_->commandArgs(argc, argv);
  trace_ = std::getenv("THB_TRACE") != nullptr;
  context_->fatalOnError(false);
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed));
  top_.reset(new Vtb_cache_top(context_.get()));
  const svScope scope = svGetScopeFromName("TOP.tb_cache_top");
  if (scope == nullptr) {
    fail("no DPI scope TOP.tb_cache_top");
    throw BenchAbort();
  }
  svSetScope(scope);
  for (unsigned client = 0; client < kClients; ++client) next_id_[client] = static_cast<unsigned>(random() & 0xff);

  // Reset falls after time 0, so the asynchronous reset sees an edge
  top_->clk_i = 0;
  top_->rst_ni = 1;
  top_->eval();
  context_->timeInc(1);
  reset(8);
}

Bench::~Bench() {
  top_->final();
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
}

uint64_t Bench::random() {
  random_state_ ^= random_state_ << 13;
  random_state_ ^= random_state_ >> 7;
  random_state_ ^= random_state_ << 17;
  return random_state_;
}

bool Bench::chance(double probability) {
  if (probability >= 1.0) return true;
  return static_cast<double>(random() >> 11) * (1.0 / 9007199254740992.0) < probability;
}

LineData Bench::random_line() {
  LineData line;
  for (unsigned word = 0; word < 16; ++word) line.set_word(word, static_cast<uint32_t>(random()));
  return line;
}

void Bench::fail(const std::string& text) {
  if (failures_ < static_cast<int>(kMaxPrinted)) {
    std::printf("  [%s] cycle %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(cycle_), text.c_str());
  }
  ++failures_;
}

void Bench::preload(uint64_t line, const LineData& data) {
  dram_.write_bytes(line * kLineBytes, data.bytes.data(), kLineBytes);
  model_.set(line, data);
}

bool Bench::clients_idle() const {
  for (unsigned client = 0; client < kClients; ++client) {
    if (presenting_[client] || !queues_[client].empty()) return false;
  }
  return true;
}

// Inputs for this cycle: reset, DRAM outputs and client requests
void Bench::drive_inputs() {
  Vtb_cache_top& top = *top_;
  top.rst_ni = in_reset_ ? 0 : 1;
  axi_drive(top, slave_);

  for (unsigned client = 0; client < kClients; ++client) {
    if (!presenting_[client]) {
      if (queues_[client].empty() && source_) {
        Request request;
        if (source_(client, request)) queues_[client].push_back(request);
      }
      if (!queues_[client].empty() && chance(valid_rate_)) {
        unsigned tries = 0;
        while (open_ids_[client].count(next_id_[client] & 0xff) && tries++ < 256) ++next_id_[client];
        if (tries < 256) {
          presenting_[client] = true;
          presented_[client] = queues_[client].front();
          queues_[client].pop_front();
          presented_id_[client] = next_id_[client]++ & 0xff;

          // Fields the operation ignores carry junk
          Request& request = presented_[client];
          if (request.op != kWriteMask) request.byte_en = random();
          if (request.op != kWriteMask && request.op != kWriteFull) request.data = random_line();
          if (request.op != kCas) {
            request.cas_word = random() & 15;
            request.cas_expect = static_cast<uint32_t>(random());
            request.cas_new = static_cast<uint32_t>(random());
          }
          if (request.op == kFlushAll || request.op == kInvalAll) request.line = random() & ((1ull << 34) - 1);
          waiting_grants_[client] = 0;
        }
      }
    }

    const Request& request = presented_[client];
    put_bits(top.req_valid_i, client, 1, false);
    put_bits(top.req_op_i, client * 3, 3, request.op);
    put_bits(top.req_id_i, client * 8, 8, presented_id_[client]);
    put_bits(top.req_line_i, client * 34, 34, request.line);
    put_bits(top.req_byte_en_i, client * 64, 64, request.byte_en);
    for (unsigned word = 0; word < 16; ++word) {
      put_bits(top.req_data_i, client * 512 + word * 32, 32, request.data.word(word));
    }
    put_bits(top.req_cas_word_i, client * 4, 4, request.cas_word);
    put_bits(top.req_cas_expect_i, client * 32, 32, request.cas_expect);
    put_bits(top.req_cas_new_i, client * 32, 32, request.cas_new);
  }

  // Ready is sampled once with every valid low, since it must not depend on
  // them, and once more with every op turned into another, since it must not
  // depend on the request either
  top.eval();
  idle_ready_ = top.req_ready_o;
  for (unsigned client = 0; client < kClients; ++client) {
    const unsigned other = presented_[client].op == kFlushAll ? kRead : kFlushAll;
    put_bits(top.req_op_i, client * 3, 3, presenting_[client] ? other : kInvalAll);
  }
  top.eval();
  if (top.req_ready_o != idle_ready_) fail("req_ready_o depends on the op of a request");
  for (unsigned client = 0; client < kClients; ++client) {
    put_bits(top.req_op_i, client * 3, 3, presented_[client].op);
    put_bits(top.req_valid_i, client, 1, presenting_[client]);
  }
}

void Bench::accept(unsigned client) {
  Pending pending;
  pending.request = presented_[client];
  pending.client = client;
  pending.id = presented_id_[client];
  pending.seq = seq_++;
  pending.accept_cycle = cycle_;

  if (trace_) {
    std::printf("%llu accept client %u id %u %s line 0x%llx\n", static_cast<unsigned long long>(cycle_), client,
                pending.id, op_name(pending.request.op), static_cast<unsigned long long>(pending.request.line));
  }
  if (barrier_open_) fail(std::string("request accepted while a barrier is open: ") + op_name(pending.request.op));
  if (pending.request.op == kFlushAll || pending.request.op == kInvalAll) {
    barrier_open_ = true;
    barrier_seq_ = pending.seq;
    barrier_write_errors_ = 0;
    stall_in_barrier_ = stall_model_;
    if (pending.request.op == kInvalAll) {
      for (unsigned slot = 0; slot < kWbSlots; ++slot) {
        if (writes_.count(slot)) inval_released_[slot] = true;
        else refused_[slot] = false;
      }
    }
    ++barrier_requests;
  } else {
    ++line_requests;
    for (const auto& read : reads_) merges_seen += read.second.line == pending.request.line;
    for (const auto& write : writes_) buffer_hits_seen += write.second == pending.request.line;
    line_order_[pending.request.line].push_back(pending.seq);
  }
  pending_[pending.seq] = pending;
  open_ids_[client][pending.id] = pending.seq;
  presenting_[client] = false;
  last_progress_ = cycle_;
  if (record) accepted.push_back(pending);
}

bool Bench::error_allowed(const Pending& pending, Status status, uint64_t when) {
  const uint64_t line = pending.request.line;
  if (status == kErrAxi) {
    auto& failures = failed_fills_[line];
    while (!failures.empty() && failures.front() <= pending.accept_cycle && !error_block_[line]) {
      fail("fill of line " + std::to_string(line) + " failed at cycle " + std::to_string(failures.front()) +
           " but no request on it was answered with an AXI error");
      failures.pop_front();
    }
    if (!failures.empty() && failures.front() > pending.accept_cycle && failures.front() <= when) {
      failures.pop_front();
      error_block_[line] = true;
      return true;
    }
    // A request of any client but the block table that needs a write-back
    // slot during the stall. The stall follows the last refusal by a few
    // cycles, and the request may reach S2 a few cycles after it ends.
    if (stall_ever_ && last_stall_cycle_ + 4 >= pending.accept_cycle &&
        pending.client != kClientBlock) {
      return true;
    }
    return error_block_[line];
  }
  if (status == kErrEcc) {
    if (poisoned_.count(line)) {
      poisoned_.erase(line);
      model_.revert(line);
      ecc_grace_[line] = pending.accept_cycle + 3;
      return true;
    }
    auto grace = ecc_grace_.find(line);
    return grace != ecc_grace_.end() && pending.accept_cycle < grace->second;
  }
  return false;
}

void Bench::respond(const Response& response) {
  auto open = open_ids_[response.client].find(response.id);
  if (open == open_ids_[response.client].end()) {
    fail("response to client " + std::to_string(response.client) + " id " + std::to_string(response.id) +
         " with no such request open");
    return;
  }
  const Pending pending = pending_[open->second];
  if (trace_) {
    std::printf("%llu response client %u id %u status %u (%s line 0x%llx)\n", static_cast<unsigned long long>(cycle_),
                response.client, response.id, response.status, op_name(pending.request.op),
                static_cast<unsigned long long>(pending.request.line));
  }
  pending_.erase(open->second);
  open_ids_[response.client].erase(open);
  last_progress_ = cycle_;
  if (record) responses.push_back(response);

  const Request& request = pending.request;
  const std::string what = std::string(op_name(request.op)) + " of line 0x" + [&] {
    char text[20];
    std::snprintf(text, sizeof(text), "%llx", static_cast<unsigned long long>(request.line));
    return std::string(text);
  }() + " (client " + std::to_string(pending.client) + ", accepted at " + std::to_string(pending.accept_cycle) + ")";

  if (response.status != kOk) {
    ++error_responses_;
    if (response.data != LineData() || response.cas_ok) fail("error response with data or cas_ok set: " + what);
  }

  if (request.op == kFlushAll || request.op == kInvalAll) {
    // In the write-back stall a barrier goes ahead of block-table requests
    // that wait for a slot
    for (const auto& entry : pending_) {
      if (entry.first < pending.seq && !(stall_in_barrier_ && entry.second.client == kClientBlock)) {
        fail(what + " answered before a request accepted ahead of it");
      }
    }
    barrier_open_ = false;
    if (request.op == kInvalAll) {
      if (response.status != kOk) fail(what + " answered with status " + std::to_string(response.status));
      model_.revert_all();
      return;
    }
    if (response.status == kErrAxi && barrier_write_errors_ == 0 && !stall_in_barrier_) {
      fail(what + " answered AXI error with no write error and no write-back stall");
    }
    if (response.status == kOk && barrier_write_errors_ != 0) fail(what + " answered OK after a write-back error");
    if (response.status == kErrEcc) {
      if (poisoned_.empty()) fail(what + " answered ECC error with no error injected");
      for (uint64_t line : poisoned_) model_.revert(line);
      poisoned_.clear();
    }
    if (response.data != LineData() || response.cas_ok) fail(what + " answered with data");
    return;
  }

  auto& order = line_order_[request.line];
  if (order.empty() || order.front() != pending.seq) {
    fail(what + " answered ahead of an earlier request to the same line");
    for (auto position = order.begin(); position != order.end(); ++position) {
      if (*position == pending.seq) {
        order.erase(position);
        break;
      }
    }
  } else {
    order.pop_front();
  }
  if (order.empty()) line_order_.erase(request.line);

  if (response.status != kOk) {
    if (!error_allowed(pending, response.status, cycle_)) {
      fail(what + " answered with unexpected status " + std::to_string(response.status));
    }
    return;
  }

  error_block_[request.line] = false;
  if (poisoned_.count(request.line)) {
    if (request.op != kWriteFull) fail(what + " answered OK from a line with a double-bit error");
    poisoned_.erase(request.line);
  }

  LineData expected;
  bool cas_ok = false;
  model_.apply(request, expected, cas_ok);
  if (response.data != expected) {
    fail(what + " returned wrong data\n      got      " + response.data.text() + "\n      expected " +
         expected.text());
  }
  if (response.cas_ok != cas_ok) fail(what + " cas_ok " + std::to_string(response.cas_ok));
}

// Fills, write-backs and AXI rules the DRAM model does not know
void Bench::watch_axi(const AxiDram::MasterOut& master) {
  Vtb_cache_top& top = *top_;
  if (in_reset_) {
    if (master.rready || master.bready) fail("RREADY or BREADY high in reset");
    return;
  }
  if (cycle_ > reset_end_ && (!master.rready || !master.bready)) fail("RREADY or BREADY low after reset");

  if (master.arvalid && (top.m_axi_arlock_o || top.m_axi_arcache_o || top.m_axi_arprot_o)) {
    fail("ARLOCK, ARCACHE or ARPROT not 0");
  }
  if (master.awvalid && (top.m_axi_awlock_o || top.m_axi_awcache_o || top.m_axi_awprot_o)) {
    fail("AWLOCK, AWCACHE or AWPROT not 0");
  }

  if (trace_) {
    if (master.arvalid && slave_.arready) std::printf("%llu AR id %u line 0x%llx\n", static_cast<unsigned long long>(cycle_), master.arid, static_cast<unsigned long long>(master.araddr / kLineBytes));
    if (master.awvalid && slave_.awready) std::printf("%llu AW id %u line 0x%llx\n", static_cast<unsigned long long>(cycle_), master.awid, static_cast<unsigned long long>(master.awaddr / kLineBytes));
    if (slave_.rvalid && master.rready) std::printf("%llu R id %u resp %u last %u\n", static_cast<unsigned long long>(cycle_), slave_.rid, slave_.rresp, slave_.rlast);
    if (slave_.bvalid && master.bready) std::printf("%llu B id %u resp %u\n", static_cast<unsigned long long>(cycle_), slave_.bid, slave_.bresp);
  }
  if (master.arvalid && slave_.arready) {
    const uint64_t line = master.araddr / kLineBytes;
    if (master.arid >= kMshrs) fail("ARID " + std::to_string(master.arid) + " above the MSHR range");
    if (reads_.count(master.arid)) fail("ARID " + std::to_string(master.arid) + " reused while in flight");
    for (const auto& entry : reads_) {
      if (entry.second.line == line) fail("two fills in flight for line " + std::to_string(line));
    }
    reads_[master.arid] = ReadInFlight{line, 0};
  }
  if (master.awvalid && slave_.awready) {
    if (master.awid >= kWbSlots) fail("AWID " + std::to_string(master.awid) + " above the write-back slots");
    if (writes_.count(master.awid)) fail("AWID " + std::to_string(master.awid) + " reused while in flight");
    writes_[master.awid] = master.awaddr / kLineBytes;
    if (master.awid < kWbSlots && slot_line_[master.awid] != master.awaddr / kLineBytes) {
      refused_[master.awid] = false;
      slot_line_[master.awid] = master.awaddr / kLineBytes;
    }
  }
  if (master.wvalid && slave_.wready && master.wstrb != 0xffffffffu) fail("WSTRB not all ones");

  if (slave_.rvalid && master.rready) {
    auto found = reads_.find(slave_.rid);
    if (found == reads_.end()) {
      fail("R beat for ARID " + std::to_string(slave_.rid) + " not in flight");
    } else {
      found->second.resp |= slave_.rresp;
      if (slave_.rlast) {
        if (found->second.resp != 0) {
          failed_fills_[found->second.line].push_back(cycle_);
          ++axi_errors_seen_;
        }
        reads_.erase(found);
      }
    }
  }
  if (slave_.bvalid && master.bready) {
    auto found = writes_.find(slave_.bid);
    if (found == writes_.end()) {
      fail("B for AWID " + std::to_string(slave_.bid) + " not in flight");
    } else {
      if (slave_.bresp != 0) {
        ++axi_errors_seen_;
        if (barrier_open_) ++barrier_write_errors_;
      }
      if (slave_.bid < kWbSlots) {
        refused_[slave_.bid] = slave_.bresp != 0 && !inval_released_[slave_.bid];
        inval_released_[slave_.bid] = false;
      }
      writes_.erase(found);
    }
  }
}

void Bench::sample_outputs() {
  Vtb_cache_top& top = *top_;

  // Responses first: a barrier that answers in the cycle another request is
  // accepted was done before that request
  const unsigned valid = top.rsp_valid_o;
  if (valid != 0) {
    if (valid & (valid - 1)) fail("response valid not one-hot");
    Response response;
    response.client = static_cast<unsigned>(__builtin_ctz(valid));
    response.id = top.rsp_id_o;
    response.status = static_cast<Status>(top.rsp_status_o);
    response.cas_ok = top.rsp_cas_ok_o;
    for (unsigned word = 0; word < 16; ++word) response.data.set_word(word, top.rsp_data_o[word]);
    response.cycle = cycle_;
    if (response.status > kErrAxi) fail("response status 3");
    respond(response);
  }

  // Acceptance and arbiter fairness
  unsigned taken = 0;
  int taken_client = -1;
  for (unsigned client = 0; client < kClients; ++client) {
    if (presenting_[client] && get_bit(top.req_ready_o, client)) {
      ++taken;
      taken_client = static_cast<int>(client);
    }
  }
  if (in_reset_ && (top.req_ready_o != 0 || top.rsp_valid_o != 0)) fail("ready or response valid during reset");
  if (!in_reset_ && cycle_ == reset_end_ && top.req_ready_o != 0) fail("ready in the first cycle after reset");
  if (top.req_ready_o != idle_ready_) fail("req_ready_o depends on req_valid_i");
  if (taken > 1) fail("more than one request accepted in one cycle");
  for (unsigned client = 0; client < kClients; ++client) {
    if (!presenting_[client]) continue;
    if (static_cast<int>(client) == taken_client) continue;
    // During a write-back stall the block table waits for a slot
    if (stall_model_ && client == kClientBlock) {
      waiting_grants_[client] = 0;
      continue;
    }
    if (taken_client >= 0 && ++waiting_grants_[client] > kClients - 1) {
      fail("client " + std::to_string(client) + " waited more than five grants");
    }
  }
  if (taken_client >= 0) accept(static_cast<unsigned>(taken_client));

  // Events
  events_.hit += top.event_hit_o;
  events_.miss += top.event_miss_o;
  events_.ecc_corrected += top.event_ecc_corrected_o;
  events_.ecc_uncorrected += top.event_ecc_uncorrected_o;
  events_.dirty_loss += top.event_dirty_loss_o;
  events_.axi_err += top.event_axi_err_o;
  events_.mem_err += top.event_mem_err_o;
  if (top.event_other_o) fail("event outside the cache's own fields");
  cache_enable_cycles += top.cache_clk_en_o;
  stall_model_ = !in_reset_;
  for (bool slot : refused_) stall_model_ = stall_model_ && slot;
  if (stall_model_) {
    last_stall_cycle_ = cycle_;
    stall_ever_ = true;
    ++stall_cycles_;
    if (barrier_open_) stall_in_barrier_ = true;
  }
  axi_enable_cycles += top.axi_clk_en_o;

  // DRAM, whose transfers also count as progress for the watchdog
  axi_sample(top, master_);
  watch_axi(master_);
  if ((master_.arvalid && slave_.arready) || (master_.awvalid && slave_.awready) ||
      (master_.wvalid && slave_.wready) || (slave_.rvalid && master_.rready) || (slave_.bvalid && master_.bready)) {
    last_progress_ = cycle_;
  }
  const size_t errors_before = dram_.errors().size();
  dram_.step(master_, slave_, in_reset_);
  for (size_t index = errors_before; index < dram_.errors().size(); ++index) fail("DRAM: " + dram_.errors()[index]);
}

void Bench::cycle() {
  drive_inputs();
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
  sample_outputs();
  if (per_cycle) per_cycle();
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;

  if (context_->gotError()) {
    fail("assertion failed in the design or the wrapper");
    context_->gotError(false);
  }
  const bool open = !pending_.empty() || !clients_idle() || !reads_.empty() || !writes_.empty();
  if (!open) last_progress_ = cycle_;
  if (open && cycle_ - last_progress_ > options_.watchdog) {
    fail("watchdog: no request accepted or answered and no AXI transfer for " + std::to_string(options_.watchdog) +
         " cycles, " + std::to_string(pending_.size()) + " requests open, " + std::to_string(reads_.size()) +
         " fills and " + std::to_string(writes_.size()) + " write-backs on AXI");
    throw BenchAbort();
  }
  if (cycle_ > options_.max_cycles) {
    fail("cycle limit reached");
    throw BenchAbort();
  }
  if (failures_ >= 200) throw BenchAbort();
}

void Bench::run(uint64_t cycles) {
  for (uint64_t count = 0; count < cycles; ++count) cycle();
}

bool Bench::run_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t count = 0; count < limit; ++count) {
    if (done()) return true;
    cycle();
  }
  if (done()) return true;
  fail("condition not reached within " + std::to_string(limit) + " cycles");
  return false;
}

// Ends a few cycles after the last transfer, so late event pulses are counted
void Bench::drain(uint64_t limit) {
  run_until([&] { return pending_.empty() && clients_idle() && dram_.idle() && writes_.empty() && reads_.empty(); },
            limit);
  run(kSettleCycles);
}

void Bench::wait_responses(uint64_t limit) {
  run_until([&] { return pending_.empty() && clients_idle(); }, limit);
}

void Bench::reset(unsigned cycles) {
  if (trace_) std::printf("%llu reset for %u cycles\n", static_cast<unsigned long long>(cycle_), cycles);
  in_reset_ = true;
  run(cycles);

  // Work in flight is lost, DRAM keeps what it had taken
  pending_.clear();
  line_order_.clear();
  for (auto& ids : open_ids_) ids.clear();
  barrier_open_ = false;
  reads_.clear();
  writes_.clear();
  refused_.fill(false);
  inval_released_.fill(false);
  failed_fills_.clear();
  error_block_.clear();
  poisoned_.clear();
  ecc_grace_.clear();
  model_.revert_all();
  in_reset_ = false;
  reset_end_ = cycle_;
  waiting_grants_.fill(0);
  last_progress_ = cycle_;
}

bool Bench::find_way(uint64_t line, unsigned& way) {
  const int set = static_cast<int>(line % kSets);
  const uint64_t tag = line / kSets;
  uint64_t row[4];
  for (int word = 0; word < 4; ++word) row[word] = tb_tag_word(set, word);
  for (unsigned candidate = 0; candidate < kWays; ++candidate) {
    uint64_t value = 0;
    for (unsigned bit = 0; bit < kTagBits; ++bit) {
      const unsigned index = candidate * kTagBits + bit;
      value |= ((row[index / 64] >> (index % 64)) & 1) << bit;
    }
    if (tb_line_valid(set, static_cast<int>(candidate)) && value == tag) {
      way = candidate;
      return true;
    }
  }
  return false;
}

bool Bench::flip(uint64_t line, unsigned bit) {
  unsigned way;
  if (!find_way(line, way)) return false;
  const unsigned set = static_cast<unsigned>(line % kSets);
  tb_flip_bit(static_cast<int>(2 * way + set / 256), static_cast<int>(set % 256), static_cast<int>(bit));
  return true;
}

int Bench::finish() {
  for (const auto& entry : failed_fills_) {
    if (!entry.second.empty()) {
      fail("fill of line " + std::to_string(entry.first) + " failed with no AXI error response");
    }
  }
  std::printf("%s %s\n", failures_ == 0 ? "PASS" : "FAIL", name_.c_str());
  std::fflush(stdout);
  return failures_ == 0 ? 0 : 1;
}

}  // namespace thb
