// Self-test of the AXI4 DRAM model against a scripted C++ master
#include <cstdio>
#include <cstring>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "axi_dram.h"

using thb::AxiDram;

namespace {

int failures = 0;

void expect(bool condition, const std::string& what) {
  if (!condition) {
    std::printf("  check failed: %s\n", what.c_str());
    ++failures;
  }
}

uint64_t random_state = 12345;
uint64_t random_next() {
  random_state ^= random_state << 13;
  random_state ^= random_state >> 7;
  random_state ^= random_state << 17;
  return random_state;
}

struct Line {
  uint8_t bytes[64];
};

struct Request {
  bool write;
  uint32_t id;
  uint64_t addr;
  Line data;
};

struct ReadResult {
  uint32_t id;
  uint64_t addr;
  Line data;
  unsigned resp;
};

// Well-behaved master: one line per burst, random W-before-AW order, random
// RREADY and BREADY
class Master {
 public:
  std::deque<Request> reads;
  std::deque<Request> writes;
  std::deque<Request> write_data;
  std::map<uint32_t, std::deque<uint64_t>> read_order;
  std::vector<ReadResult> results;
  std::vector<std::pair<uint32_t, unsigned>> write_responses;
  std::vector<uint32_t> read_completion_ids;
  unsigned beat = 0;
  Line partial{};
  double ready = 1.0;
  AxiDram::SlaveOut slave;  // model outputs of the current cycle

  AxiDram::MasterOut drive() {
    AxiDram::MasterOut master;
    if (!reads.empty()) {
      master.arvalid = true;
      master.arid = reads.front().id;
      master.araddr = reads.front().addr;
      master.arlen = 1;
      master.arsize = 5;
      master.arburst = 1;
    }
    if (!writes.empty()) {
      master.awvalid = true;
      master.awid = writes.front().id;
      master.awaddr = writes.front().addr;
      master.awlen = 1;
      master.awsize = 5;
      master.awburst = 1;
    }
    if (!write_data.empty()) {
      master.wvalid = true;
      for (unsigned word = 0; word < 8; ++word) {
        std::memcpy(&master.wdata[word], &write_data.front().data.bytes[beat * 32 + word * 4], 4);
      }
      master.wstrb = 0xffffffffu;
      master.wlast = beat == 1;
    }
    master.rready = (random_next() % 1000) < ready * 1000;
    master.bready = (random_next() % 1000) < ready * 1000;
    return master;
  }

  void update(const AxiDram::MasterOut& master, const AxiDram::SlaveOut& slave) {
    if (master.arvalid && slave.arready) {
      read_order[reads.front().id].push_back(reads.front().addr);
      reads.pop_front();
    }
    if (master.awvalid && slave.awready) writes.pop_front();
    if (master.wvalid && slave.wready) {
      if (beat == 1) write_data.pop_front();
      beat ^= 1;
    }
    if (slave.rvalid && master.rready) {
      std::memcpy(&partial.bytes[rbeat * 32], slave.rdata, 32);
      rresp |= slave.rresp;
      expect(slave.rlast == (rbeat == 1), "RLAST on the second beat");
      if (rbeat == 0) rid = slave.rid;
      expect(slave.rid == rid, "R beats of one burst keep their ID");
      if (rbeat == 1) {
        auto& order = read_order[slave.rid];
        expect(!order.empty(), "R for an ID with nothing outstanding");
        if (!order.empty()) {
          results.push_back(ReadResult{slave.rid, order.front(), partial, rresp});
          order.pop_front();
        }
        read_completion_ids.push_back(slave.rid);
        rresp = 0;
      }
      rbeat ^= 1;
    }
    if (slave.bvalid && master.bready) write_responses.emplace_back(slave.bid, slave.bresp);
  }

 private:
  unsigned rbeat = 0;
  uint32_t rid = 0;
  unsigned rresp = 0;
};

void run(AxiDram& dram, Master& master, unsigned cycles) {
  for (unsigned cycle = 0; cycle < cycles; ++cycle) {
    const AxiDram::MasterOut out = master.drive();
    AxiDram::SlaveOut next;
    dram.step(out, next);
    master.update(out, master.slave);
    master.slave = next;
  }
}

Line random_line() {
  Line line;
  for (auto& byte : line.bytes) byte = static_cast<uint8_t>(random_next());
  return line;
}

// Writes then reads back under backpressure, variable latency and reordering
void test_data() {
  AxiDram::Config config;
  config.seed = 7;
  config.read_latency_min = 5;
  config.read_latency_max = 60;
  config.write_latency_min = 3;
  config.write_latency_max = 40;
  config.ar_ready = config.aw_ready = config.w_ready = 0.6;
  config.r_valid = config.b_valid = 0.7;
  AxiDram dram(config);
  Master master;
  master.ready = 0.7;

  std::map<uint64_t, Line> expected;
  for (unsigned index = 0; index < 200; ++index) {
    const uint64_t addr = (random_next() % (1ull << 34)) * 64;
    Request request{true, index % 8, addr, random_line()};
    expected[addr] = request.data;
    master.writes.push_back(request);
    master.write_data.push_back(request);
  }
  run(dram, master, 4000);
  expect(master.write_responses.size() == 200, "every write answered");
  for (auto& response : master.write_responses) expect(response.second == 0, "write OKAY");

  // Preload through the byte helpers as well
  const uint64_t preload = 0x12'3456'7800ull;
  Line helper_line = random_line();
  dram.write_bytes(preload, helper_line.bytes, 64);
  expected[preload] = helper_line;

  unsigned index = 0;
  for (auto& entry : expected) {
    master.reads.push_back(Request{false, index++ % 32, entry.first, Line{}});
  }
  run(dram, master, 6000);
  expect(master.results.size() == expected.size(), "every read answered");
  for (auto& result : master.results) {
    expect(std::memcmp(result.data.bytes, expected[result.addr].bytes, 64) == 0,
           "read data of line at " + std::to_string(result.addr));
    expect(result.resp == 0, "read OKAY");
  }

  // Out of order across IDs happened at least once
  bool reordered = false;
  for (size_t position = 0; position < master.read_completion_ids.size(); ++position) {
    reordered = reordered || master.read_completion_ids[position] != position % 32;
  }
  expect(reordered, "reads returned out of AR order");
  expect(dram.ok(), "no protocol error from a clean master");
  expect(dram.stats().max_outstanding_reads > 8, "many reads outstanding");
  expect(dram.stats().reads == expected.size() && dram.stats().writes == 200, "statistics");
  for (const std::string& text : dram.errors()) std::printf("  %s\n", text.c_str());
}

// Injected and random errors
void test_errors() {
  AxiDram dram;
  Master master;
  const uint64_t bad = 0x4000;
  dram.inject_error(bad + 8, AxiDram::kSlvErr, AxiDram::kRead, 1);
  dram.inject_error(0x8000, AxiDram::kDecErr, AxiDram::kWrite);
  master.reads.push_back(Request{false, 1, bad, Line{}});
  master.reads.push_back(Request{false, 1, bad, Line{}});
  Request write{true, 2, 0x8000, random_line()};
  master.writes.push_back(write);
  master.write_data.push_back(write);
  run(dram, master, 200);
  expect(master.results.size() == 2, "both reads answered");
  if (master.results.size() == 2) {
    expect(master.results[0].resp == AxiDram::kSlvErr, "first read SLVERR");
    expect(master.results[1].resp == AxiDram::kOkay, "injected count of one used up");
  }
  expect(master.write_responses.size() == 1 && master.write_responses[0].second == AxiDram::kDecErr,
         "write DECERR");
  expect(!dram.line_present(0x8000), "failed write left the store alone");
  expect(dram.stats().read_errors == 1 && dram.stats().write_errors == 1, "error statistics");

  AxiDram::Config config;
  config.read_error = 0.5;
  config.error_one_beat = true;
  AxiDram random_dram(config);
  Master random_master;
  for (unsigned index = 0; index < 64; ++index) {
    random_master.reads.push_back(Request{false, index % 32, index * 64ull, Line{}});
  }
  run(random_dram, random_master, 1000);
  unsigned errors = 0;
  for (auto& result : random_master.results) errors += result.resp != 0;
  expect(random_master.results.size() == 64, "random error reads answered");
  expect(errors > 16 && errors < 48, "about half the reads failed");
  expect(errors == random_dram.stats().read_errors, "random error count");
}

// Each broken rule must be reported
void expect_error(const char* name, const std::vector<AxiDram::MasterOut>& script,
                  const char* text, bool reset_first = false) {
  AxiDram::Config config;
  config.ar_ready = config.aw_ready = config.w_ready = 0.0;
  AxiDram dram(config);
  AxiDram::SlaveOut slave;
  if (reset_first) dram.step(script.front(), slave, true);
  for (const auto& master : script) dram.step(master, slave);
  bool found = false;
  for (const std::string& error : dram.errors()) found = found || error.find(text) != std::string::npos;
  expect(found, std::string(name) + " reported");
}

void test_protocol() {
  AxiDram::MasterOut read;
  read.arvalid = true;
  read.arid = 3;
  read.araddr = 0x1000;
  read.arlen = 1;
  read.arsize = 5;
  read.arburst = 1;
  AxiDram::MasterOut idle;

  expect_error("ARVALID dropped", {read, idle}, "ARVALID dropped");
  AxiDram::MasterOut moved = read;
  moved.araddr = 0x1040;
  expect_error("AR payload change", {read, moved}, "AR payload changed");
  AxiDram::MasterOut wrong_len = read;
  wrong_len.arlen = 3;
  expect_error("ARLEN", {wrong_len}, "ARLEN");
  AxiDram::MasterOut wrong_size = read;
  wrong_size.arsize = 4;
  expect_error("ARSIZE", {wrong_size}, "ARSIZE");
  AxiDram::MasterOut crossing = read;
  crossing.araddr = 0xfe0;
  expect_error("4 KiB crossing", {crossing}, "crosses 4 KiB");
  AxiDram::MasterOut unaligned = read;
  unaligned.araddr = 0x1020;
  expect_error("alignment", {unaligned}, "not aligned");
  expect_error("valid in reset", {read}, "during reset", true);

  AxiDram::MasterOut data;
  data.wvalid = true;
  data.wstrb = 0xffffffffu;
  AxiDram::MasterOut changed = data;
  changed.wdata[3] = 1;
  expect_error("W payload change", {data, changed}, "W payload changed");
  expect_error("WVALID dropped", {data, idle}, "WVALID dropped");

  // WLAST on the first beat, ready always high
  AxiDram dram;
  AxiDram::SlaveOut slave;
  AxiDram::MasterOut write;
  write.awvalid = true;
  write.awid = 1;
  write.awaddr = 0x2000;
  write.awlen = 1;
  write.awsize = 5;
  write.awburst = 1;
  write.wvalid = true;
  write.wstrb = 0xffffffffu;
  write.wlast = true;
  dram.step(idle, slave);
  dram.step(write, slave);
  bool found = false;
  for (const std::string& error : dram.errors()) found = found || error.find("WLAST") != std::string::npos;
  expect(found, "early WLAST reported");

  // Read of a line whose write is still unanswered
  AxiDram hazard;
  AxiDram::MasterOut both = write;
  both.wlast = false;
  hazard.step(idle, slave);
  hazard.step(both, slave);
  AxiDram::MasterOut second;
  second.wvalid = true;
  second.wstrb = 0xffffffffu;
  second.wlast = true;
  second.arvalid = true;
  second.araddr = 0x2000;
  second.arlen = 1;
  second.arsize = 5;
  second.arburst = 1;
  hazard.step(second, slave);
  found = false;
  for (const std::string& error : hazard.errors()) found = found || error.find("in flight") != std::string::npos;
  expect(found, "read after unanswered write reported");
}

}  // namespace

int main() {
  test_data();
  test_errors();
  test_protocol();
  std::printf("%s axi_dram_test\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
