// Descriptor cache and AXI4 master tests
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vtb_cache_top.h"
#include "cache_bench.h"
#include "verilated.h"

using namespace thb;

namespace {

int g_argc;
char** g_argv;
std::string g_command;
uint64_t g_seed = 0;  // from the command line, else each test's own

uint64_t seed_or(uint64_t own) { return g_seed ? g_seed : own; }

uint64_t line_in_set(unsigned set, uint64_t tag) { return tag * kSets + set; }

Request make(Op op, uint64_t line) {
  Request request;
  request.op = op;
  request.line = line;
  return request;
}

Request write_full(uint64_t line, const LineData& data) {
  Request request = make(kWriteFull, line);
  request.data = data;
  return request;
}

Request write_mask(uint64_t line, uint64_t byte_en, const LineData& data) {
  Request request = make(kWriteMask, line);
  request.byte_en = byte_en;
  request.data = data;
  return request;
}

Request cas(uint64_t line, unsigned word, uint32_t expect, uint32_t value) {
  Request request = make(kCas, line);
  request.cas_word = word;
  request.cas_expect = expect;
  request.cas_new = value;
  return request;
}

// Flush everything, then DRAM must hold exactly the model's lines
void flush_and_compare(Bench& bench, unsigned client = 0) {
  bench.drain();
  bench.push(client, make(kFlushAll, 0));
  bench.drain();
  unsigned mismatches = 0;
  for (const auto& entry : bench.model().lines()) {
    LineData stored;
    bench.dram().read_bytes(entry.first * kLineBytes, stored.bytes.data(), kLineBytes);
    if (stored != entry.second && mismatches++ < 5) {
      char text[24];
      std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(entry.first));
      bench.fail(std::string("after flush, DRAM line ") + text + " differs from the model\n      dram  " +
                 stored.text() + "\n      model " + entry.second.text());
    }
  }
  for (uint64_t line : bench.dram().lines_present()) {
    LineData stored;
    bench.dram().read_bytes(line * kLineBytes, stored.bytes.data(), kLineBytes);
    if (stored != bench.model().get(line) && mismatches++ < 5) {
      bench.fail("after flush, DRAM line " + std::to_string(line) + " was written with data the model never had");
    }
  }
  bench.check(mismatches == 0, std::to_string(mismatches) + " lines differ after flush");

  // Nothing to do, so both clock enables stay low
  uint64_t enabled = 0;
  for (unsigned count = 0; count < 32; ++count) {
    bench.cycle();
    enabled += bench.top().cache_clk_en_o + bench.top().axi_clk_en_o;
  }
  bench.check(enabled == 0, "clock enables high on " + std::to_string(enabled) + " idle cycles");
}

// mem_err counts error responses and axi_err counts failed bursts; with no
// reset in between, every line request is exactly one hit or one miss
void check_event_totals(Bench& bench, bool lookups) {
  const EventCounts& events = bench.events();
  bench.check(events.mem_err == bench.error_responses(),
              "mem_err pulses " + std::to_string(events.mem_err) + ", error responses " +
                  std::to_string(bench.error_responses()));
  bench.check(events.axi_err == bench.axi_errors_seen(),
              "axi_err pulses " + std::to_string(events.axi_err) + ", AXI error responses seen " +
                  std::to_string(bench.axi_errors_seen()));
  if (!lookups) return;
  const uint64_t total = events.hit + events.miss;
  bench.check(total >= bench.line_requests && total <= bench.line_requests + bench.barrier_requests,
              "hit + miss " + std::to_string(total) + " for " + std::to_string(bench.line_requests) +
                  " line requests");
}

// Random traffic over a pool of lines

struct TrafficMix {
  unsigned read = 40;
  unsigned mask = 25;
  unsigned full = 15;
  unsigned cas = 20;
  double flush = 0.0;  // chance per request of a flush-all
};

class Traffic {
 public:
  Traffic(Bench& bench, std::vector<uint64_t> lines, TrafficMix mix) : bench_(bench), lines_(std::move(lines)), mix_(mix) {}

  bool next(unsigned client, Request& request) {
    (void)client;
    if (!enabled) return false;
    if (mix_.flush > 0 && bench_.chance(mix_.flush)) {
      request = make(kFlushAll, 0);
      ++barriers;
      return true;
    }
    const uint64_t line = lines_[bench_.random() % lines_.size()];
    const unsigned total = mix_.read + mix_.mask + mix_.full + mix_.cas;
    unsigned pick = static_cast<unsigned>(bench_.random() % total);
    ++requests;
    if (pick < mix_.read) {
      request = make(kRead, line);
      return true;
    }
    pick -= mix_.read;
    if (pick < mix_.mask) {
      uint64_t byte_en;
      switch (bench_.random() % 4) {
        case 0:
          byte_en = bench_.random();
          break;
        case 1:
          byte_en = 0xffffull << (16 * (bench_.random() % 4));
          break;
        case 2:
          byte_en = 0xffffffffull << (32 * (bench_.random() % 2));
          break;
        default:
          byte_en = 0xfull << (4 * (bench_.random() % 16));
          break;
      }
      request = write_mask(line, byte_en, bench_.random_line());
      return true;
    }
    pick -= mix_.mask;
    if (pick < mix_.full) {
      request = write_full(line, bench_.random_line());
      return true;
    }
    const unsigned word = static_cast<unsigned>(bench_.random() % 16);
    const uint32_t current = bench_.model().get(line).word(word);
    const uint32_t expect = bench_.chance(0.6) ? current : static_cast<uint32_t>(bench_.random());
    request = cas(line, word, expect, static_cast<uint32_t>(bench_.random()));
    return true;
  }

  bool enabled = true;
  uint64_t requests = 0;
  uint64_t barriers = 0;

 private:
  Bench& bench_;
  std::vector<uint64_t> lines_;
  TrafficMix mix_;
};

// Pool with crowded sets (evictions, merges, write-back buffer hits) and
// lines spread over the whole cache
std::vector<uint64_t> line_pool(Bench& bench, unsigned crowded_sets, unsigned per_set, unsigned spread) {
  std::vector<uint64_t> lines;
  std::set<uint64_t> seen;
  for (unsigned index = 0; index < crowded_sets; ++index) {
    const unsigned set = static_cast<unsigned>(bench.random() % kSets);
    for (unsigned tag = 0; tag < per_set; ++tag) {
      const uint64_t line = line_in_set(set, bench.random() % (1u << 25));
      if (seen.insert(line).second) lines.push_back(line);
    }
  }
  while (lines.size() < crowded_sets * per_set + spread) {
    const uint64_t line = bench.random() % (1ull << 34);
    if (seen.insert(line).second) lines.push_back(line);
  }
  return lines;
}

// Stop traffic, corrupt one cached line, send one request to it and check
// the outcome and the events
void ecc_probe(Bench& bench, Traffic& traffic, unsigned round) {
  traffic.enabled = false;
  bench.drain();

  std::vector<uint64_t> cached;
  for (const auto& entry : bench.model().lines()) {
    unsigned way;
    if (bench.find_way(entry.first, way)) cached.push_back(entry.first);
  }
  if (cached.empty()) {
    traffic.enabled = true;
    return;
  }
  std::sort(cached.begin(), cached.end());
  const uint64_t line = cached[bench.random() % cached.size()];
  LineData stored;
  bench.dram().read_bytes(line * kLineBytes, stored.bytes.data(), kLineBytes);
  const bool known_dirty = stored != bench.model().get(line);
  const bool double_error = round % 2 == 1;
  const EventCounts before = bench.events();

  const unsigned first = static_cast<unsigned>(bench.random() % kStoredBits);
  bench.flip(line, first);
  if (double_error) {
    unsigned second;
    do {
      second = static_cast<unsigned>(bench.random() % kStoredBits);
    } while (second == first);
    bench.flip(line, second);
    bench.poison(line);
  }

  const unsigned client = static_cast<unsigned>(bench.random() % kClients);
  const unsigned kind = static_cast<unsigned>(bench.random() % 3);
  if (kind == 0) bench.push(client, make(kRead, line));
  if (kind == 1) bench.push(client, write_mask(line, bench.random(), bench.random_line()));
  if (kind == 2) bench.push(client, cas(line, 3, bench.model().get(line).word(3), 0x5a5a0000u + round));
  bench.drain();

  const EventCounts& after = bench.events();
  const std::string what = std::string(double_error ? "double" : "single") + " error at bits " +
                           std::to_string(first) + " of line " + std::to_string(line);
  if (double_error) {
    bench.check(after.ecc_uncorrected == before.ecc_uncorrected + 1, what + ": ecc_uncorrected not raised once");
    bench.check(after.ecc_corrected == before.ecc_corrected, what + ": ecc_corrected raised");
    if (known_dirty) {
      bench.check(after.dirty_loss == before.dirty_loss + 1, what + ": dirty_loss not raised once for a dirty line");
    } else {
      bench.check(after.dirty_loss <= before.dirty_loss + 1, what + ": dirty_loss raised twice");
    }
  } else {
    bench.check(after.ecc_corrected == before.ecc_corrected + 1, what + ": ecc_corrected not raised once");
    bench.check(after.ecc_uncorrected == before.ecc_uncorrected, what + ": ecc_uncorrected raised");

    // The corrected line went back into the array
    bench.push(client, make(kRead, line));
    bench.drain();
    bench.check(bench.events().ecc_corrected == before.ecc_corrected + 1, what + ": corrected line not written back");
  }
  traffic.enabled = true;
}

int random_test(const std::string& name, uint64_t seed, const AxiDram::Config& dram, uint64_t cycles,
                unsigned crowded_sets, unsigned per_set, unsigned spread, TrafficMix mix, double valid_rate,
                unsigned ecc_period, unsigned bad_lines) {
  Bench::Options options;
  options.seed = seed_or(seed);
  options.dram = dram;
  options.dram.seed = options.seed * 7 + 3;
  Bench bench(name, options, g_argc, g_argv);
  try {
    std::vector<uint64_t> lines = line_pool(bench, crowded_sets, per_set, spread);
    for (unsigned index = 0; index < bad_lines && index < lines.size(); ++index) {
      bench.dram().inject_error(lines[index] * kLineBytes, index % 2 ? AxiDram::kDecErr : AxiDram::kSlvErr,
                                AxiDram::kRead);
    }
    Traffic traffic(bench, lines, mix);
    bench.set_source([&](unsigned client, Request& request) { return traffic.next(client, request); });
    bench.set_valid_rate(valid_rate);

    // Every fourth pause drops the whole cache instead of corrupting a line
    unsigned round = 0;
    const uint64_t end = bench.now() + cycles;
    while (bench.now() < end) {
      bench.run(ecc_period ? ecc_period : cycles);
      if (ecc_period == 0) continue;
      if (++round % 4 == 0) {
        traffic.enabled = false;
        bench.drain();
        bench.push(static_cast<unsigned>(bench.random() % kClients), make(kInvalAll, 0));
        bench.drain();
        traffic.enabled = true;
      } else {
        ecc_probe(bench, traffic, round);
      }
    }
    traffic.enabled = false;
    bench.drain();
    bench.dram().clear_injected_errors();
    bench.dram().config().read_error = 0;
    bench.dram().config().write_error = 0;
    flush_and_compare(bench);
    check_event_totals(bench, true);
    std::printf("  %llu requests, %llu error responses, %llu reads and %llu writes on AXI, %u reads outstanding at most\n",
                static_cast<unsigned long long>(traffic.requests),
                static_cast<unsigned long long>(bench.error_responses()),
                static_cast<unsigned long long>(bench.dram().stats().reads),
                static_cast<unsigned long long>(bench.dram().stats().writes), bench.dram().stats().max_outstanding_reads);
    std::printf("  %llu requests met a fill in flight, %llu met a write-back in flight\n",
                static_cast<unsigned long long>(bench.merges_seen),
                static_cast<unsigned long long>(bench.buffer_hits_seen));
    bench.check(bench.merges_seen > 0, "no request met a fill in flight");
    bench.check(bench.buffer_hits_seen > 0, "no request met a write-back in flight");
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

AxiDram::Config busy_dram(unsigned min_latency, unsigned max_latency, double ready, double valid) {
  AxiDram::Config config;
  config.read_latency_min = config.write_latency_min = min_latency;
  config.read_latency_max = config.write_latency_max = max_latency;
  config.ar_ready = config.aw_ready = config.w_ready = ready;
  config.r_valid = config.b_valid = valid;
  config.fill = AxiDram::kFillPattern;
  return config;
}

// Tests

int test_random() {
  AxiDram::Config dram = busy_dram(1, 150, 0.7, 0.7);
  dram.read_error = 0.01;
  dram.error_one_beat = true;
  return random_test("cache_random", 1, dram, 60000, 6, 14, 600, TrafficMix{40, 25, 15, 20, 0.0005}, 0.8, 5000, 4);
}

int test_fixed80() {
  AxiDram::Config dram = busy_dram(80, 80, 0.8, 0.8);
  return random_test("cache_fixed80", 2, dram, 40000, 4, 12, 6000, TrafficMix{55, 15, 15, 15, 0.0}, 1.0, 0, 0);
}

int test_hot() {
  AxiDram::Config dram = busy_dram(1, 40, 0.5, 0.5);
  dram.read_error = 0.005;
  return random_test("cache_hot", 3, dram, 40000, 3, 13, 0, TrafficMix{30, 30, 10, 30, 0.0}, 1.0, 8000, 1);
}

// Random write-back errors: failed slots are taken back by misses, sent again
// by flushes and by a full buffer, and no write is lost
int test_wb_err_random() {
  AxiDram::Config dram = busy_dram(1, 120, 0.7, 0.7);
  dram.write_error = 0.1;
  dram.read_error = 0.005;
  return random_test("cache_wb_err_random", 6, dram, 60000, 6, 14, 400, TrafficMix{35, 25, 20, 20, 0.001}, 0.9, 6000, 0);
}

// Slow, stalling DRAM: MSHRs, park entries and write-back slots run full
int test_starved() {
  AxiDram::Config dram = busy_dram(50, 400, 0.3, 0.3);
  dram.read_error = 0.01;
  return random_test("cache_starved", 4, dram, 40000, 8, 12, 300, TrafficMix{35, 25, 20, 20, 0.0002}, 1.0, 10000, 2);
}

// A dirty line is evicted and requested again while its write-back is out
int test_dirty_evict() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(150, 150, 1.0, 1.0);
  options.dram.write_latency_min = options.dram.write_latency_max = 300;
  Bench bench("cache_dirty_evict", options, g_argc, g_argv);
  try {
    for (unsigned gap = 0; gap < 6; ++gap) {
      const unsigned set = 17 + 40 * gap;
      std::vector<uint64_t> resident;
      for (unsigned tag = 0; tag < kWays; ++tag) {
        resident.push_back(line_in_set(set, 100 + tag));
        bench.push(tag % kClients, write_full(resident.back(), bench.random_line()));
      }
      bench.drain();

      // One miss evicts a dirty way, then every resident line is hit again
      // from other clients, so the victim is asked for while its write-back
      // sits in the buffer
      bench.push(0, make(kRead, line_in_set(set, 200)));
      bench.run(gap);
      for (unsigned index = 0; index < kWays; ++index) {
        const unsigned client = 1 + index % (kClients - 1);
        if (index % 2) {
          bench.push(client, write_mask(resident[index], 0xff00ull << (8 * (gap % 6)), bench.random_line()));
        } else {
          bench.push(client, make(kRead, resident[index]));
        }
      }
      bench.drain();

      // Evict again once the first write-back is answered
      bench.push(0, make(kRead, line_in_set(set, 201)));
      bench.push(1, make(kRead, line_in_set(set, 202)));
      bench.drain();
      for (uint64_t line : resident) bench.push(2, make(kRead, line));
      bench.drain();
    }

    // A miss to the line already in flight while it is being evicted again
    const unsigned set = 300;
    for (unsigned tag = 0; tag < kWays + 4; ++tag) {
      bench.push(tag % kClients, write_full(line_in_set(set, tag), bench.random_line()));
      bench.push((tag + 1) % kClients, make(kRead, line_in_set(set, (tag + 3) % (kWays + 4))));
    }
    bench.drain();
    flush_and_compare(bench);
    bench.check(bench.dram().stats().writes > 6, "no write-backs happened");
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// CAS from every client racing masked and full writes on one line
int test_cas_race() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(20, 60, 0.8, 0.8);
  Bench bench("cache_cas_race", options, g_argc, g_argv);
  try {
    uint64_t successes = 0;
    uint64_t attempts = 0;
    bench.record = true;
    for (unsigned round = 0; round < 60; ++round) {
      const uint64_t line = line_in_set(round % 7, 500 + round % 3);
      if (round % 3 == 0) {
        bench.push(0, make(kInvalAll, 0));  // next round starts with a miss
        bench.drain();
      }
      const uint32_t current = bench.model().get(line).word(5);
      for (unsigned client = 0; client < kClients; ++client) {
        bench.push(client, cas(line, 5, current, 0x1000u * (round + 1) + client));
        if (client == round % kClients) bench.push(client, write_mask(line, 0xf0ull << 16, bench.random_line()));
        if (client == (round + 2) % kClients && round % 4 == 0) {
          bench.push(client, write_full(line, bench.random_line()));
        }
        bench.push(client, cas(line, (round + client) % 16, bench.model().get(line).word((round + client) % 16),
                               static_cast<uint32_t>(bench.random())));
      }
      bench.drain();
    }
    for (const Response& response : bench.responses) {
      if (response.status != kOk) continue;
      attempts += 1;
      successes += response.cas_ok;
    }
    bench.check(successes > 30, "few CAS succeeded (" + std::to_string(successes) + ")");
    std::printf("  %llu CAS succeeded among %llu responses\n", static_cast<unsigned long long>(successes),
                static_cast<unsigned long long>(attempts));
    flush_and_compare(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// 16 and 32 byte descriptors sharing a line; one is rewritten, all are read
int test_dr2_neighbours() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(10, 40, 0.9, 0.9);
  Bench bench("cache_dr2_neighbours", options, g_argc, g_argv);
  try {
    const uint64_t mask16[4] = {0xffffull, 0xffffull << 16, 0xffffull << 32, 0xffffull << 48};
    const uint64_t mask32[2] = {0xffffffffull, 0xffffffffull << 32};
    for (unsigned round = 0; round < 24; ++round) {
      const uint64_t line = line_in_set(round * 19 % kSets, 900 + round);

      // Layout: 16 B at 0 and 16, 32 B at 32, or 32 B at 0 and 16 B at 32 and 48
      bench.preload(line, bench.random_line());
      if (round % 2) bench.push(0, make(kRead, line));  // hit case
      bench.drain();

      const bool small = round % 4 < 2;
      const uint64_t byte_en = small ? mask16[(round / 4) % 4] : mask32[(round / 4) % 2];
      bench.push(1 + round % 5, write_mask(line, byte_en, bench.random_line()));
      for (unsigned client = 0; client < kClients; ++client) bench.push(client, make(kRead, line));
      bench.drain();
    }
    flush_and_compare(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// More misses than MSHRs, and a park buffer filled on one line
int test_mshr_full() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(300, 300, 1.0, 1.0);
  Bench bench("cache_mshr_full", options, g_argc, g_argv);
  try {
    uint64_t last_ar = 0;
    uint64_t first_r = 0;
    bool quiet_window = true;
    uint64_t enable_in_window = 0;
    bench.per_cycle = [&] {
      Vtb_cache_top& top = bench.top();
      if (top.m_axi_arvalid_o && top.m_axi_arready_i) last_ar = bench.now();
      if (top.m_axi_rvalid_i && first_r == 0) first_r = bench.now();
      if (quiet_window && first_r == 0 && last_ar != 0 && bench.now() > last_ar + 10) {
        enable_in_window += top.cache_clk_en_o + top.axi_clk_en_o;
      }
    };

    // Exactly 32 misses: then nothing but DRAM is busy
    for (unsigned index = 0; index < kMshrs; ++index) {
      bench.push(index % kClients, make(kRead, line_in_set(index * 11 % kSets, 7 + index)));
    }
    bench.drain();
    bench.check(enable_in_window == 0, "clock enables high on " + std::to_string(enable_in_window) +
                                           " cycles while only waiting for DRAM");
    quiet_window = false;

    // More misses than MSHRs
    for (unsigned index = 0; index < 40; ++index) {
      bench.push(index % kClients, make(kRead, line_in_set(index * 13 % kSets, 2000 + index)));
    }
    bench.run(250);
    bench.check(bench.dram().stats().outstanding_reads == kMshrs,
                "outstanding reads " + std::to_string(bench.dram().stats().outstanding_reads) + ", expected 32");
    bench.check(!bench.clients_idle(), "all 40 misses accepted with 32 MSHRs");
    bench.drain();
    bench.check(bench.dram().stats().max_outstanding_reads == kMshrs,
                "at most " + std::to_string(bench.dram().stats().max_outstanding_reads) + " reads outstanding");

    // 32 fills in flight, then hits, merges and new misses pile up behind them
    bench.dram().set_fixed_latency(120);
    for (unsigned index = 0; index < 32; ++index) bench.push(index % kClients, make(kRead, line_in_set(index, 3000 + index)));
    for (unsigned index = 0; index < 48; ++index) {
      const unsigned client = index % kClients;
      switch (index % 4) {
        case 0:
          bench.push(client, make(kRead, line_in_set(index * 11 % kSets, 7 + index % 40)));
          break;
        case 1:
          bench.push(client, write_mask(line_in_set(index % 32, 3000 + index % 32), 0xffull << index, bench.random_line()));
          break;
        case 2:
          bench.push(client, make(kRead, line_in_set(100 + index, 4000 + index)));
          break;
        default:
          bench.push(client, cas(line_in_set(index % 32, 3000 + index % 32), 0, 0, index));
          break;
      }
    }
    bench.drain();

    // Forty requests parked on one line
    const uint64_t line = line_in_set(400, 5000);
    for (unsigned index = 0; index < 40; ++index) {
      if (index % 3 == 0) {
        bench.push(index % kClients, write_mask(line, 1ull << index, bench.random_line()));
      } else {
        bench.push(index % kClients, make(kRead, line));
      }
    }
    bench.drain();
    flush_and_compare(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Flush-all writes back every dirty line and leaves them clean and valid
int test_flush() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(5, 60, 0.7, 0.7);
  Bench bench("cache_flush", options, g_argc, g_argv);
  try {
    std::vector<uint64_t> lines;
    for (unsigned index = 0; index < 300; ++index) lines.push_back(line_in_set(bench.random() % 64, bench.random() % 12));
    for (unsigned index = 0; index < 600; ++index) {
      const uint64_t line = lines[bench.random() % lines.size()];
      if (index % 3) {
        bench.push(index % kClients, write_full(line, bench.random_line()));
      } else {
        bench.push(index % kClients, write_mask(line, bench.random(), bench.random_line()));
      }
    }
    bench.drain();
    const uint64_t writes_before = bench.dram().stats().writes;
    flush_and_compare(bench, 3);
    const uint64_t flushed = bench.dram().stats().writes - writes_before;
    bench.check(flushed > 0, "flush wrote nothing back");

    // Clean now: a second flush writes nothing and the lines still hit
    const uint64_t reads_before = bench.dram().stats().reads;
    const uint64_t writes_after = bench.dram().stats().writes;
    bench.push(5, make(kFlushAll, 0));
    bench.drain();
    bench.check(bench.dram().stats().writes == writes_after, "second flush wrote lines back");
    std::vector<uint64_t> resident;
    for (const auto& entry : bench.model().lines()) {
      unsigned way;
      if (bench.find_way(entry.first, way)) resident.push_back(entry.first);
    }
    const uint64_t hits_before = bench.events().hit;
    for (uint64_t line : resident) bench.push(resident.size() % kClients, make(kRead, line));
    bench.drain();
    bench.check(bench.dram().stats().reads == reads_before, "reads after flush went to DRAM");
    bench.check(bench.events().hit - hits_before == resident.size(), "reads after flush did not all hit");
    std::printf("  flush wrote back %llu lines, %zu lines resident after it\n",
                static_cast<unsigned long long>(flushed), resident.size());

    // A CAS that fails still leaves the line dirty
    if (!resident.empty()) {
      const uint64_t line = resident.front();
      const uint32_t wrong = ~bench.model().get(line).word(2);
      bench.push(0, cas(line, 2, wrong, 0));
      bench.drain();
      const uint64_t writes_cas = bench.dram().stats().writes;
      bench.push(1, make(kFlushAll, 0));
      bench.drain();
      bench.check(bench.dram().stats().writes == writes_cas + 1, "flush after a failed CAS did not write the line");
    }

    // Flush racing other clients' traffic
    for (unsigned round = 0; round < 20; ++round) {
      for (unsigned index = 0; index < 20; ++index) {
        bench.push(index % kClients, write_full(lines[bench.random() % lines.size()], bench.random_line()));
      }
      bench.push(round % kClients, make(kFlushAll, 0));
      for (unsigned index = 0; index < 10; ++index) {
        bench.push(index % kClients, make(kRead, lines[bench.random() % lines.size()]));
      }
      bench.run(bench.random() % 40);
    }
    flush_and_compare(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Invalidate-all drops dirty data; write-backs already queued still land
int test_inval() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(5, 30, 0.8, 0.8);
  Bench bench("cache_inval", options, g_argc, g_argv);
  try {
    std::vector<uint64_t> lines;
    for (unsigned index = 0; index < 64; ++index) lines.push_back(line_in_set(index * 5, 77));
    for (uint64_t line : lines) bench.push(line % kClients, write_full(line, bench.random_line()));
    flush_and_compare(bench);

    for (uint64_t line : lines) bench.push(line % kClients, write_mask(line, bench.random(), bench.random_line()));
    bench.drain();
    const uint64_t writes_before = bench.dram().stats().writes;
    bench.record = true;
    bench.accepted.clear();
    bench.responses.clear();
    bench.push(2, make(kInvalAll, 0));
    bench.drain();
    bench.check(bench.dram().stats().writes == writes_before, "invalidate-all wrote lines back");
    if (bench.accepted.size() == 1 && bench.responses.size() == 1) {
      const uint64_t latency = bench.responses[0].cycle - bench.accepted[0].accept_cycle;
      bench.check(latency == 2, "invalidate-all answered after " + std::to_string(latency) + " cycles, expected 2");
    }
    const uint64_t misses_before = bench.events().miss;
    for (uint64_t line : lines) bench.push(line % kClients, make(kRead, line));
    bench.drain();
    bench.check(bench.events().miss - misses_before == lines.size(), "reads after invalidate-all hit");

    // Evictions with slow write responses, then invalidate-all at once
    bench.dram().config().write_latency_min = bench.dram().config().write_latency_max = 400;
    const unsigned set = 33;
    std::map<uint64_t, LineData> written;
    for (unsigned tag = 0; tag < kWays + 6; ++tag) {
      const uint64_t line = line_in_set(set, 1000 + tag);
      bench.push(tag % kClients, write_full(line, bench.random_line()));
    }
    bench.wait_responses();
    std::map<uint64_t, LineData> expected;
    for (unsigned tag = 0; tag < kWays + 6; ++tag) {
      const uint64_t line = line_in_set(set, 1000 + tag);
      expected[line] = bench.model().get(line);
    }
    bench.record = true;
    bench.push(4, make(kInvalAll, 0));
    bench.drain();
    bench.model().revert_all();
    unsigned landed = 0;
    for (const auto& entry : expected) {
      LineData stored;
      bench.dram().read_bytes(entry.first * kLineBytes, stored.bytes.data(), kLineBytes);
      if (stored == entry.second) ++landed;
    }
    bench.check(landed == 6, std::to_string(landed) + " evicted lines reached DRAM, expected 6");
    for (const auto& entry : expected) bench.push(entry.first % kClients, make(kRead, entry.first));
    bench.drain();
    flush_and_compare(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Reset in mid-traffic, with requests held through it
int test_reset() {
  Bench::Options options;
  options.seed = seed_or(5);
  options.dram = busy_dram(1, 100, 0.7, 0.7);
  Bench bench("cache_reset", options, g_argc, g_argv);
  try {
    std::vector<uint64_t> lines = line_pool(bench, 4, 12, 200);
    Traffic traffic(bench, lines, TrafficMix{40, 25, 15, 20, 0.001});
    bench.set_source([&](unsigned client, Request& request) { return traffic.next(client, request); });
    bench.record = true;
    uint64_t worst_first_accept = 0;
    for (unsigned round = 0; round < 25; ++round) {
      bench.run(200 + bench.random() % 1500);
      bench.reset(1 + static_cast<unsigned>(bench.random() % 6));
      const uint64_t reset_end = bench.now();
      const size_t accepted_before = bench.accepted.size();
      bench.run(20);
      bench.check(bench.accepted.size() > accepted_before, "nothing accepted in 20 cycles after reset");
      if (bench.accepted.size() > accepted_before) {
        worst_first_accept = std::max(worst_first_accept, bench.accepted[accepted_before].accept_cycle - reset_end);
      }
    }
    traffic.enabled = false;
    bench.drain();
    flush_and_compare(bench);
    std::printf("  first request accepted at most %llu cycles after reset ended\n",
                static_cast<unsigned long long>(worst_first_accept));
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Directed ECC cases
int test_ecc() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(10, 30, 1.0, 1.0);
  Bench bench("cache_ecc", options, g_argc, g_argv);
  try {
    auto expect_events = [&](const EventCounts& before, uint64_t corrected, uint64_t uncorrected, uint64_t lost,
                             const std::string& what) {
      const EventCounts& after = bench.events();
      bench.check(after.ecc_corrected - before.ecc_corrected == corrected,
                  what + ": ecc_corrected " + std::to_string(after.ecc_corrected - before.ecc_corrected));
      bench.check(after.ecc_uncorrected - before.ecc_uncorrected == uncorrected,
                  what + ": ecc_uncorrected " + std::to_string(after.ecc_uncorrected - before.ecc_uncorrected));
      bench.check(after.dirty_loss - before.dirty_loss == lost,
                  what + ": dirty_loss " + std::to_string(after.dirty_loss - before.dirty_loss));
    };
    auto dirty_line = [&](uint64_t line) {
      bench.push(0, write_full(line, bench.random_line()));
      bench.drain();
    };
    auto clean_line = [&](uint64_t line) {
      bench.push(0, make(kRead, line));
      bench.drain();
    };
    auto flip = [&](uint64_t line, unsigned bit) {
      bench.check(bench.flip(line, bit), "line " + std::to_string(line) + " not cached for injection");
    };

    // Single-bit errors on every kind of access, in data and check bits
    const unsigned positions[] = {0, 1, 255, 256, 300, 511, 512, 517, 522};
    unsigned case_index = 0;
    for (unsigned bit : positions) {
      for (unsigned op = 0; op < 4; ++op) {
        const uint64_t line = line_in_set(case_index % kSets, 40 + case_index);
        ++case_index;
        if (op % 2) {
          dirty_line(line);
        } else {
          clean_line(line);
        }
        flip(line, bit);
        EventCounts before = bench.events();
        switch (op) {
          case 0:
            bench.push(1, make(kRead, line));
            break;
          case 1:
            bench.push(2, write_mask(line, 0xff00ff00ull, bench.random_line()));
            break;
          case 2:
            bench.push(3, cas(line, 7, bench.model().get(line).word(7), 0xabcd));
            break;
          default:
            bench.push(4, make(kFlushAll, 0));
            break;
        }
        bench.drain();
        const char* const probes[] = {"read", "masked write", "cas", "flush-all"};
        expect_events(before, 1, 0, 0, "single error at bit " + std::to_string(bit) + " under " + probes[op]);
        before = bench.events();
        bench.push(5, make(kRead, line));
        bench.drain();
        expect_events(before, 0, 0, 0, "read after a corrected error at bit " + std::to_string(bit));
      }
    }

    // Double-bit errors
    for (unsigned op = 0; op < 6; ++op) {
      for (unsigned dirty = 0; dirty < 2; ++dirty) {
        const uint64_t line = line_in_set(200 + case_index % 200, 60 + case_index);
        ++case_index;
        if (dirty) {
          dirty_line(line);
        } else {
          dirty_line(line);
          bench.push(0, make(kFlushAll, 0));
          bench.drain();
        }
        const unsigned first = static_cast<unsigned>(bench.random() % kStoredBits);
        const unsigned second = (first + 1 + static_cast<unsigned>(bench.random() % (kStoredBits - 1))) % kStoredBits;
        flip(line, first);
        flip(line, second);
        bench.poison(line);
        const EventCounts before = bench.events();
        const std::string what = std::string("double error on a ") + (dirty ? "dirty" : "clean") + " line under ";
        switch (op) {
          case 0:
            bench.push(1, make(kRead, line));
            bench.drain();
            expect_events(before, 0, 1, dirty, what + "read");
            break;
          case 1:
            bench.push(2, write_mask(line, ~0ull, bench.random_line()));
            bench.drain();
            expect_events(before, 0, 1, dirty, what + "masked write");
            break;
          case 2:
            bench.push(3, cas(line, 0, bench.model().get(line).word(0), 1));
            bench.drain();
            expect_events(before, 0, 1, dirty, what + "cas");
            break;
          case 3:
            // Overwritten without being read: no error at all
            bench.push(4, write_full(line, bench.random_line()));
            bench.drain();
            expect_events(before, 0, 0, 0, what + "full-line write");
            break;
          case 4:
            bench.push(5, make(kFlushAll, 0));
            bench.drain();
            expect_events(before, 0, dirty, dirty, what + "flush-all");
            if (!dirty) {
              bench.push(5, make(kRead, line));
              bench.drain();
            }
            break;
          default: {
            // Two reads back to back: the second may see the error too
            bench.push(0, make(kRead, line));
            bench.push(1, make(kRead, line));
            bench.drain();
            const uint64_t found = bench.events().ecc_uncorrected - before.ecc_uncorrected;
            bench.check(found >= 1 && found <= 2, what + "two reads: ecc_uncorrected " + std::to_string(found));
            bench.check(bench.events().dirty_loss - before.dirty_loss == dirty, what + "two reads: dirty_loss");
            break;
          }
        }
        // The next access sees DRAM's copy (or the full-line write)
        bench.push(2, make(kRead, line));
        bench.drain();
      }
    }

    // Double-bit errors in every way of a set, then a miss evicts one of them
    const unsigned set = 450;
    std::vector<uint64_t> ways;
    for (unsigned tag = 0; tag < kWays; ++tag) {
      ways.push_back(line_in_set(set, 70 + tag));
      dirty_line(ways.back());
    }
    for (uint64_t line : ways) {
      flip(line, 10);
      flip(line, 400);
      bench.poison(line);
    }
    const EventCounts before = bench.events();
    const uint64_t writes_before = bench.dram().stats().writes;
    bench.push(3, make(kRead, line_in_set(set, 90)));
    bench.drain();
    bench.check(bench.dram().stats().writes == writes_before, "corrupt dirty victim was written back");
    expect_events(before, 0, 1, 1, "double error on a dirty victim");
    unsigned dropped = 0;
    std::vector<uint64_t> order;
    for (uint64_t line : ways) {
      unsigned way;
      if (bench.find_way(line, way)) {
        order.insert(order.begin(), line);
      } else {
        // The victim went without a response, DRAM still has the old copy
        bench.model().revert(line);
        bench.unpoison(line);
        order.push_back(line);
        ++dropped;
      }
    }
    bench.check(dropped == 1, std::to_string(dropped) + " lines left the set, expected 1");

    // Corrupt lines first, so the victim's refill takes a freed way
    for (uint64_t line : order) {
      bench.push(4, make(kRead, line));
      bench.drain();
    }
    flush_and_compare(bench);
    std::printf("  %llu corrected, %llu uncorrectable, %llu dirty lines lost\n",
                static_cast<unsigned long long>(bench.events().ecc_corrected),
                static_cast<unsigned long long>(bench.events().ecc_uncorrected),
                static_cast<unsigned long long>(bench.events().dirty_loss));
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// SLVERR and DECERR on fills and write-backs
int test_axi_errors() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(10, 60, 0.8, 0.8);
  Bench bench("cache_axi_errors", options, g_argc, g_argv);
  try {
    auto delta = [&](const EventCounts& before, uint64_t axi, uint64_t lost, const std::string& what) {
      const EventCounts& after = bench.events();
      bench.check(after.axi_err - before.axi_err == axi, what + ": axi_err " + std::to_string(after.axi_err - before.axi_err));
      bench.check(after.dirty_loss - before.dirty_loss == lost,
                  what + ": dirty_loss " + std::to_string(after.dirty_loss - before.dirty_loss));
    };

    // Persistent read error: every access fails, nothing is written
    const uint64_t bad = line_in_set(12, 300);
    bench.dram().inject_error(bad * kLineBytes, AxiDram::kSlvErr, AxiDram::kRead);
    EventCounts before = bench.events();
    bench.push(0, make(kRead, bad));
    bench.drain();
    bench.push(1, write_mask(bad, ~0ull, bench.random_line()));
    bench.drain();
    bench.push(2, cas(bad, 0, bench.model().get(bad).word(0), 7));
    bench.drain();
    delta(before, 3, 0, "three accesses to a line whose fill fails");
    bench.check(bench.error_responses() == 3, "expected three error responses");
    bench.dram().clear_injected_errors();
    bench.push(3, make(kRead, bad));
    bench.drain();

    // One failed fill answers every request merged on it
    const uint64_t once = line_in_set(13, 301);
    bench.dram().inject_error(once * kLineBytes, AxiDram::kDecErr, AxiDram::kRead, 1);
    before = bench.events();
    const uint64_t errors_before = bench.error_responses();
    for (unsigned client = 0; client < kClients; ++client) {
      if (client % 2) {
        bench.push(client, make(kRead, once));
      } else {
        bench.push(client, write_mask(once, 0xffull << (8 * client), bench.random_line()));
      }
    }
    bench.drain();
    delta(before, 1, 0, "six requests merged on one failed fill");
    bench.check(bench.error_responses() - errors_before >= 1, "no error response for the failed fill");
    bench.push(0, make(kRead, once));
    bench.drain();

    // Random read errors on one beat of a burst
    bench.dram().config().read_error = 0.3;
    bench.dram().config().error_one_beat = true;
    for (unsigned index = 0; index < 120; ++index) {
      bench.push(index % kClients, make(index % 3 ? kRead : kCas, line_in_set(100 + index, 310 + index % 4)));
    }
    bench.drain();
    bench.dram().config().read_error = 0;

    // Write-back errors under flush-all
    std::vector<uint64_t> lines;
    for (unsigned index = 0; index < 6; ++index) {
      lines.push_back(line_in_set(40 + index, 320));
      bench.push(index % kClients, write_full(lines.back(), bench.random_line()));
    }
    bench.drain();
    bench.dram().inject_error(lines[1] * kLineBytes, AxiDram::kSlvErr, AxiDram::kWrite, 1);
    bench.dram().inject_error(lines[4] * kLineBytes, AxiDram::kDecErr, AxiDram::kWrite, 1);
    before = bench.events();
    bench.record = true;
    bench.responses.clear();
    bench.push(2, make(kFlushAll, 0));
    bench.drain();
    bench.check(!bench.responses.empty() && bench.responses.back().status == kErrAxi,
                "flush-all with failed write-backs did not answer CacheErrAxi");
    delta(before, 2, 0, "two failed write-backs under flush-all");

    // The two lines stayed dirty, so the next flush writes exactly them
    const uint64_t writes_before = bench.dram().stats().writes;
    bench.responses.clear();
    bench.push(3, make(kFlushAll, 0));
    bench.drain();
    bench.check(!bench.responses.empty() && bench.responses.back().status == kOk, "second flush-all not OK");
    bench.check(bench.dram().stats().writes - writes_before == 2,
                "second flush-all wrote " + std::to_string(bench.dram().stats().writes - writes_before) +
                    " lines, expected the 2 that failed");
    bench.record = false;
    bench.push(2, make(kInvalAll, 0));
    bench.drain();
    for (uint64_t line : lines) bench.push(line % kClients, make(kRead, line));
    bench.drain();

    // Write-back error on an eviction
    const unsigned set = 77;
    std::vector<uint64_t> resident;
    for (unsigned tag = 0; tag < kWays; ++tag) {
      resident.push_back(line_in_set(set, 330 + tag));
      bench.push(tag % kClients, write_full(resident.back(), bench.random_line()));
    }
    bench.drain();
    for (uint64_t line : resident) bench.dram().inject_error(line * kLineBytes, AxiDram::kSlvErr, AxiDram::kWrite, 1);
    before = bench.events();
    uint64_t victim = ~0ull;
    bench.per_cycle = [&] {
      Vtb_cache_top& top = bench.top();
      if (top.m_axi_awvalid_o && top.m_axi_awready_i) victim = top.m_axi_awaddr_o / kLineBytes;
    };
    bench.push(0, make(kRead, line_in_set(set, 340)));
    bench.drain();
    delta(before, 1, 0, "failed write-back of an evicted line");
    bench.check(victim != ~0ull, "no write-back seen");
    bench.dram().clear_injected_errors();

    // The victim's data waits in its slot, and a read takes it from there
    const uint64_t reads_before = bench.dram().stats().reads;
    if (victim != ~0ull) bench.push(1, make(kRead, victim));
    bench.drain();
    bench.check(bench.dram().stats().reads == reads_before, "read of a line whose write-back failed went to DRAM");
    for (uint64_t line : resident) bench.push(1, make(kRead, line));
    bench.drain();

    // Write-back error on a line installed again from its slot: still dirty
    // in the cache, so nothing is lost
    const unsigned other = 78;
    resident.clear();
    for (unsigned tag = 0; tag < kWays; ++tag) {
      resident.push_back(line_in_set(other, 350 + tag));
      bench.push(tag % kClients, write_full(resident.back(), bench.random_line()));
    }
    bench.drain();
    for (uint64_t line : resident) bench.dram().inject_error(line * kLineBytes, AxiDram::kDecErr, AxiDram::kWrite, 1);
    bench.dram().config().write_latency_min = bench.dram().config().write_latency_max = 300;
    victim = ~0ull;
    before = bench.events();

    // Installing the victim again evicts a second line, whose write-back
    // must succeed: only the first write-back keeps its error
    bench.per_cycle = [&] {
      Vtb_cache_top& top = bench.top();
      if (victim == ~0ull && top.m_axi_awvalid_o && top.m_axi_awready_i) {
        victim = top.m_axi_awaddr_o / kLineBytes;
        for (uint64_t line : resident) {
          if (line != victim) bench.dram().clear_injected_error(line * kLineBytes);
        }
      }
    };
    bench.push(0, make(kRead, line_in_set(other, 360)));
    bench.run_until([&] { return victim != ~0ull; }, 2000);
    if (victim != ~0ull) bench.push(1, write_mask(victim, 0xff, bench.random_line()));
    bench.drain();
    delta(before, 1, 0, "failed write-back of a line installed again from its slot");
    bench.per_cycle = nullptr;
    bench.dram().clear_injected_errors();
    bench.dram().config().write_latency_min = bench.dram().config().write_latency_max = 30;
    for (uint64_t line : resident) bench.push(2, make(kRead, line));
    bench.drain();
    flush_and_compare(bench);
    check_event_totals(bench, true);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Error pulses that pile up. Eight failed write-backs are answered back to
// back while failed fills finish every other cycle, then failed write-backs
// are answered while S4 loses a corrupt dirty line on every cycle.
int test_err_bursts() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(20, 20, 1.0, 1.0);
  Bench bench("cache_err_bursts", options, g_argc, g_argv);
  try {
    std::set<uint64_t> victims;
    std::vector<uint64_t> failed_fills;   // cycles of the last beat
    std::vector<uint64_t> failed_writes;  // cycles of the B response
    std::vector<uint64_t> ecc_losses;     // cycles of CacheErrEcc responses
    bool release_on_loss = false;
    bench.per_cycle = [&] {
      Vtb_cache_top& top = bench.top();
      if (top.m_axi_awvalid_o && top.m_axi_awready_i) victims.insert(top.m_axi_awaddr_o / kLineBytes);
      if (top.m_axi_rvalid_i && top.m_axi_rready_o && top.m_axi_rlast_i && top.m_axi_rresp_i) {
        failed_fills.push_back(bench.now());
      }
      if (top.m_axi_bvalid_i && top.m_axi_bready_o && top.m_axi_bresp_i) failed_writes.push_back(bench.now());
      if (top.rsp_valid_o && top.rsp_status_o == kErrEcc) ecc_losses.push_back(bench.now());
      if (release_on_loss && top.event_dirty_loss_o) {
        bench.dram().config().b_valid = 1.0;
        release_on_loss = false;
      }
    };

    // Every set is full of dirty lines, and every victim's write-back fails
    auto dirty_sets = [&](unsigned first_set, unsigned count, uint64_t tag_base) {
      for (unsigned set = first_set; set < first_set + count; ++set) {
        for (unsigned tag = 0; tag < kWays; ++tag) {
          const uint64_t line = line_in_set(set, tag_base + tag);
          bench.push(tag % kClients, write_full(line, bench.random_line()));
          bench.dram().inject_error(line * kLineBytes, AxiDram::kSlvErr, AxiDram::kWrite, 1);
        }
      }
      bench.drain();
    };
    auto forget_victims = [&] {
      victims.clear();
      bench.dram().clear_injected_errors();
    };

    // 24 failing fills and 8 failing write-backs held, then let go together
    dirty_sets(200, kWbSlots, 600);
    bench.dram().config().r_valid = 0.0;
    bench.dram().config().b_valid = 0.0;
    std::vector<uint64_t> missing;
    for (unsigned index = 0; index < 16; ++index) missing.push_back(line_in_set(300 + index, 700));
    for (unsigned set = 0; set < kWbSlots; ++set) missing.push_back(line_in_set(200 + set, 700));
    for (unsigned index = 0; index < missing.size(); ++index) {
      bench.dram().inject_error(missing[index] * kLineBytes, AxiDram::kDecErr, AxiDram::kRead, 1);
      bench.push(index % kClients, make(kRead, missing[index]));
    }
    EventCounts before = bench.events();
    const bool held = bench.run_until(
        [&] {
          return bench.clients_idle() && bench.dram().stats().outstanding_reads == missing.size() &&
                 bench.dram().stats().outstanding_writes == kWbSlots;
        },
        3000);
    bench.check(held, "fills and write-backs never all in flight together");
    bench.run(40);
    bench.dram().config().r_valid = 1.0;
    bench.dram().config().b_valid = 1.0;
    bench.drain();
    bench.check(bench.events().axi_err - before.axi_err == missing.size() + kWbSlots,
                "axi_err " + std::to_string(bench.events().axi_err - before.axi_err) + " for " +
                    std::to_string(missing.size()) + " failed fills and " + std::to_string(kWbSlots) +
                    " failed write-backs");
    bench.check(bench.events().dirty_loss == before.dirty_loss,
                "dirty_loss " + std::to_string(bench.events().dirty_loss - before.dirty_loss) + " for " +
                    std::to_string(kWbSlots) + " failed write-backs, which keep their data");

    // Pulses owed at once when one leaves per cycle, which must exceed what
    // two bits hold
    std::map<uint64_t, unsigned> arrivals;
    for (uint64_t cycle : failed_fills) ++arrivals[cycle];
    for (uint64_t cycle : failed_writes) ++arrivals[cycle];
    unsigned owed = 0;
    unsigned peak = 0;
    uint64_t last = 0;
    for (const auto& arrival : arrivals) {
      const uint64_t gap = arrival.first - last;
      owed = gap >= owed ? 0 : owed - static_cast<unsigned>(gap);
      owed += arrival.second;
      peak = std::max(peak, owed);
      last = arrival.first;
    }
    std::printf("  %zu failed fills and %zu failed write-backs owed %u axi_err pulses at once\n",
                failed_fills.size(), failed_writes.size(), peak);
    bench.check(peak > 3, "the AXI burst owed only " + std::to_string(peak) + " pulses at once");
    forget_victims();
    for (uint64_t line : missing) bench.push(line % kClients, make(kRead, line));
    bench.drain();

    // Four failing write-backs held, which leaves clients every cycle, and 32
    // corrupt dirty lines in four banks
    dirty_sets(220, 4, 620);
    std::vector<uint64_t> corrupt;
    for (unsigned index = 0; index < 16; ++index) {
      const unsigned set = (index % 2) * 256 + 130 + index / 2;
      for (unsigned tag = 0; tag < 2; ++tag) {
        corrupt.push_back(line_in_set(set, 640 + tag));
        bench.push(tag, write_full(corrupt.back(), bench.random_line()));
      }
    }
    bench.drain();
    std::map<unsigned, std::vector<uint64_t>> by_bank;
    for (uint64_t line : corrupt) {
      unsigned way = 0;
      bench.check(bench.find_way(line, way), "line " + std::to_string(line) + " not cached for injection");
      bench.flip(line, 5);
      bench.flip(line, 300);
      bench.poison(line);
      by_bank[2 * way + static_cast<unsigned>(line % kSets) / 256].push_back(line);
    }
    bench.dram().config().b_valid = 0.0;
    for (unsigned set = 220; set < 224; ++set) bench.push(set % kClients, make(kRead, line_in_set(set, 710)));
    bench.check(bench.run_until(
                    [&] {
                      return bench.open_requests() == 0 && bench.clients_idle() &&
                             bench.dram().stats().outstanding_writes == 4;
                    },
                    3000),
                "four write-backs never held");

    // Reads take the banks in turn so that none waits on the one before
    before = bench.events();
    failed_writes.clear();
    ecc_losses.clear();
    release_on_loss = true;
    for (size_t round = 0; round < corrupt.size(); ++round) {
      for (auto& bank : by_bank) {
        if (round < bank.second.size()) bench.push(0, make(kRead, bank.second[round]));
      }
    }
    bench.drain();
    bench.check(bench.events().ecc_uncorrected - before.ecc_uncorrected == corrupt.size(),
                "ecc_uncorrected " + std::to_string(bench.events().ecc_uncorrected - before.ecc_uncorrected));
    bench.check(bench.events().dirty_loss - before.dirty_loss == corrupt.size(),
                "dirty_loss " + std::to_string(bench.events().dirty_loss - before.dirty_loss) + " for " +
                    std::to_string(corrupt.size()) + " corrupt dirty lines and 4 failed write-backs");
    bench.check(bench.events().axi_err - before.axi_err == 4,
                "axi_err " + std::to_string(bench.events().axi_err - before.axi_err) + " for 4 failed write-backs");
    unsigned inside = 0;
    for (uint64_t cycle : failed_writes) {
      inside += !ecc_losses.empty() && cycle > ecc_losses.front() && cycle + 4 < ecc_losses.back();
    }
    bench.check(inside == 4, std::to_string(inside) + " of 4 failed write-backs came while lines were being lost");
    forget_victims();
    flush_and_compare(bench);
    check_event_totals(bench, true);
  } catch (const BenchAbort&) {
  }
  bench.per_cycle = nullptr;
  return bench.finish();
}

// AXI transfers by line, for tests that time requests against them
struct AxiLog {
  struct Write {
    uint64_t line = 0;
    uint64_t aw_cycle = 0;
    uint64_t b_cycle = 0;  // 0 until answered
  };

  std::vector<Write> writes;
  std::map<uint64_t, std::vector<uint64_t>> reads;  // AR cycles by line
  std::map<unsigned, size_t> open;                 // AWID to its entry in writes
  uint64_t first_r = 0;

  void sample(Bench& bench) {
    Vtb_cache_top& top = bench.top();
    const uint64_t now = bench.now();
    if (top.m_axi_arvalid_o && top.m_axi_arready_i) reads[top.m_axi_araddr_o / kLineBytes].push_back(now);
    if (top.m_axi_awvalid_o && top.m_axi_awready_i) {
      open[top.m_axi_awid_o] = writes.size();
      writes.push_back(Write{top.m_axi_awaddr_o / kLineBytes, now, 0});
    }
    if (top.m_axi_bvalid_i && top.m_axi_bready_o) {
      auto found = open.find(top.m_axi_bid_i);
      if (found != open.end()) {
        writes[found->second].b_cycle = now;
        open.erase(found);
      }
    }
    if (top.m_axi_rvalid_i && top.m_axi_rready_o && first_r == 0) first_r = now;
  }

  void clear() {
    writes.clear();
    reads.clear();
    open.clear();
    first_r = 0;
  }

  // Write-backs of one line in AW order
  std::vector<Write> writes_of(uint64_t line) const {
    std::vector<Write> found;
    for (const Write& write : writes) {
      if (write.line == line) found.push_back(write);
    }
    return found;
  }

  size_t reads_of(uint64_t line) const {
    auto found = reads.find(line);
    return found == reads.end() ? 0 : found->second.size();
  }
};

const Pending* find_accepted(const Bench& bench, uint64_t line, Op op) {
  for (const Pending& pending : bench.accepted) {
    if (pending.request.op == op && (op == kFlushAll || pending.request.line == line)) return &pending;
  }
  return nullptr;
}

const Response* find_response(const Bench& bench, const Pending& pending) {
  for (const Response& response : bench.responses) {
    if (response.client == pending.client && response.id == pending.id && response.cycle > pending.accept_cycle) {
      return &response;
    }
  }
  return nullptr;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// A dirty line is evicted into a write-back slot and a request for it is
// accepted in every cycle around the write response that releases the slot.
// A miss that meets the slot in S2 installs the line from it, and the slot can
// be released before that install reaches S3.
int test_wb_release() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(200, 200, 1.0, 1.0);
  options.dram.write_latency_min = options.dram.write_latency_max = 40;
  Bench bench("cache_wb_release", options, g_argc, g_argv);
  try {
    AxiLog axi;
    bench.per_cycle = [&] { axi.sample(bench); };
    bench.record = true;

    const Op ops[] = {kCas, kWriteMask, kRead};
    std::map<unsigned, std::set<int>> deltas;  // B cycle minus acceptance, per op
    int gap = -1;                              // AW to B of an eviction, measured
    unsigned round = 0;

    // One round: fill a set with dirty lines, evict one by a read miss and
    // send a request for the victim push_after cycles after its AW
    auto race = [&](Op op, int push_after, bool timed) {
      const unsigned set = 20 + round * 7 % 480;
      const uint64_t tag_base = 700 + 40 * round;
      ++round;
      std::vector<uint64_t> resident;
      for (unsigned tag = 0; tag < kWays; ++tag) {
        resident.push_back(line_in_set(set, tag_base + tag));
        bench.push(tag % kClients, write_full(resident.back(), bench.random_line()));
      }
      bench.drain();
      axi.clear();
      bench.accepted.clear();
      bench.responses.clear();

      bench.push(0, make(kRead, line_in_set(set, tag_base + 20)));
      if (!bench.run_until([&] { return !axi.writes.empty(); }, 1000)) return;
      const AxiLog::Write eviction = axi.writes.front();
      const uint64_t victim = eviction.line;
      if (std::find(resident.begin(), resident.end(), victim) == resident.end()) {
        bench.fail("write-back of line " + hex(victim) + ", which was not in the set");
        return;
      }
      if (push_after < 0) {
        if (!bench.run_until([&] { return axi.writes.front().b_cycle != 0; }, 1000)) return;
        gap = static_cast<int>(axi.writes.front().b_cycle - eviction.aw_cycle);
        push_after = gap + 3;
      }
      const uint64_t target = eviction.aw_cycle + static_cast<uint64_t>(push_after);
      if (bench.now() < target) bench.run(target - bench.now());

      Request request = make(kRead, victim);
      if (op == kCas) request = cas(victim, 3, bench.model().get(victim).word(3), 0xc0000000u + round);
      if (op == kWriteMask) request = write_mask(victim, 0x00ff00ff00ff00ffull, bench.random_line());
      bench.push(1 + round % (kClients - 1), request);
      bench.drain();

      const Pending* pending = find_accepted(bench, victim, op);
      const uint64_t b_cycle = axi.writes.front().b_cycle;
      if (pending == nullptr || b_cycle == 0) {
        bench.fail("round " + std::to_string(round) + ": request or write response missing");
        return;
      }
      const int delta = static_cast<int>(b_cycle) - static_cast<int>(pending->accept_cycle);
      const std::string what = std::string(op_name(op)) + " of line " + hex(victim) + " accepted " +
                               std::to_string(delta) + " cycles before the write response of its slot";
      if (timed) deltas[op].insert(delta);

      // Well before the response the line comes from the slot, well after
      // it from DRAM
      const size_t fills = axi.reads_of(victim);
      if (delta >= 3) bench.check(fills == 0, what + ": line read from DRAM while in the buffer");
      if (delta <= -3) bench.check(fills == 1, what + ": " + std::to_string(fills) + " fills of the line");

      // The line is dirty again: read it back, then evict the whole set so
      // the new data goes to DRAM
      bench.push(2, make(kRead, victim));
      for (unsigned tag = 0; tag < kWays; ++tag) {
        bench.push(3 + tag % 3, make(kRead, line_in_set(set, tag_base + 21 + tag)));
      }
      bench.drain();
    };

    race(kRead, -1, true);
    for (const Op op : ops) {
      for (int offset = 10; offset >= -5; --offset) race(op, gap - offset, true);
    }
    for (const Op op : ops) {
      for (int delta = -2; delta <= 6; ++delta) {
        bench.check(deltas[op].count(delta) != 0, std::string(op_name(op)) + " never accepted " +
                                                      std::to_string(delta) + " cycles before the write response");
      }
    }
    std::printf("  eviction AW to B: %d cycles, %u rounds\n", gap, round);

    // The same with random write latency and backpressure
    bench.dram().config().write_latency_min = 10;
    bench.dram().config().write_latency_max = 60;
    bench.dram().set_backpressure(0.7, 0.7);
    for (unsigned index = 0; index < 30; ++index) {
      race(ops[index % 3], static_cast<int>(bench.random() % 70), false);
    }
    bench.per_cycle = nullptr;
    flush_and_compare(bench);
    check_event_totals(bench, true);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A failed write-back keeps its line dirty: in place after a flush, in its
// slot after an eviction. Later evictions, misses and flushes take it from
// there, and only invalidate-all drops it.
int test_wb_retry() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(10, 40, 1.0, 1.0);
  Bench bench("cache_wb_retry", options, g_argc, g_argv);
  try {
    AxiLog log;
    bench.per_cycle = [&] { log.sample(bench); };
    bench.record = true;
    auto last_status = [&]() { return bench.responses.empty() ? kOk : bench.responses.back().status; };
    auto fill_set = [&](unsigned set, uint64_t tag_base, int errors) {
      std::vector<uint64_t> lines;
      for (unsigned tag = 0; tag < kWays; ++tag) {
        lines.push_back(line_in_set(set, tag_base + tag));
        bench.push(tag % kClients, write_full(lines.back(), bench.random_line()));
      }
      bench.drain();
      for (uint64_t line : lines) bench.dram().inject_error(line * kLineBytes, AxiDram::kSlvErr, AxiDram::kWrite, errors);
      return lines;
    };
    // Evicts one line of the set and returns it
    auto evict_one = [&](unsigned set, uint64_t tag) {
      const size_t first = log.writes.size();
      bench.push(0, make(kRead, line_in_set(set, tag)));
      bench.drain();
      bench.check(log.writes.size() == first + 1, "a miss to a full set wrote back " +
                                                      std::to_string(log.writes.size() - first) + " lines");
      return log.writes.size() > first ? log.writes[first].line : ~0ull;
    };
    auto stored_matches = [&](uint64_t line) {
      LineData stored;
      bench.dram().read_bytes(line * kLineBytes, stored.bytes.data(), kLineBytes);
      return stored == bench.model().get(line);
    };
    const uint64_t loss_before = bench.events().dirty_loss;

    // Flush meets an error: the line stays dirty and its eviction writes it
    std::vector<uint64_t> flushed;
    for (unsigned tag = 0; tag < 3; ++tag) {
      flushed.push_back(line_in_set(90, 400 + tag));
      bench.push(tag, write_full(flushed.back(), bench.random_line()));
    }
    bench.drain();
    bench.dram().inject_error(flushed[0] * kLineBytes, AxiDram::kSlvErr, AxiDram::kWrite, 1);
    bench.push(1, make(kFlushAll, 0));
    bench.drain();
    bench.check(last_status() == kErrAxi, "flush with a failed write-back did not answer CacheErrAxi");
    bench.check(!stored_matches(flushed[0]), "DRAM took a write that failed");
    for (unsigned tag = 0; tag < kWays; ++tag) bench.push(tag % kClients, make(kRead, line_in_set(90, 410 + tag)));
    bench.drain();
    bench.check(log.writes_of(flushed[0]).size() == 2, "line whose flush failed written " +
                                                           std::to_string(log.writes_of(flushed[0]).size()) +
                                                           " times, expected 2");
    bench.check(log.writes_of(flushed[1]).size() == 1, "clean line written again on eviction");
    bench.check(stored_matches(flushed[0]), "eviction after a failed flush did not store the line");

    // Eviction meets an error: the data waits in the slot, and a read and a
    // write of the line take it from there without a fill
    fill_set(91, 420, 1);
    const uint64_t first_victim = evict_one(91, 430);
    bench.push(2, make(kRead, first_victim));
    bench.drain();
    bench.check(log.reads_of(first_victim) == 0, "read of a line in a failed slot went to DRAM");
    const uint64_t second_victim = log.writes.empty() ? ~0ull : log.writes.back().line;
    bench.check(second_victim != first_victim, "reading the first victim evicted nothing");
    bench.dram().clear_injected_errors();
    bench.push(3, write_mask(second_victim, 0x00ff00ff00ff00ffull, bench.random_line()));
    bench.push(4, make(kRead, second_victim));
    bench.drain();
    bench.check(log.reads_of(second_victim) == 0, "write to a line in a failed slot went to DRAM");

    // A flush sends a failed slot again, and answers with an error only if
    // that fails too
    fill_set(92, 440, 1);
    const uint64_t resent = evict_one(92, 450);
    bench.dram().clear_injected_errors();
    bench.push(5, make(kFlushAll, 0));
    bench.drain();
    bench.check(last_status() == kOk, "flush that resent a failed slot did not answer CacheOk");
    bench.check(log.writes_of(resent).size() == 2, "failed slot not sent again by the flush");
    bench.check(stored_matches(resent), "resent slot not stored");

    fill_set(93, 460, 1);
    const uint64_t twice = evict_one(93, 470);
    bench.dram().clear_injected_errors();
    bench.dram().inject_error(twice * kLineBytes, AxiDram::kDecErr, AxiDram::kWrite, 1);
    bench.push(0, make(kFlushAll, 0));
    bench.drain();
    bench.check(last_status() == kErrAxi, "flush whose resend failed did not answer CacheErrAxi");
    bench.push(1, make(kFlushAll, 0));
    bench.drain();
    bench.check(last_status() == kOk, "third try of a write-back not answered CacheOk");
    bench.check(log.writes_of(twice).size() == 3, "line written " + std::to_string(log.writes_of(twice).size()) +
                                                      " times, expected 3");
    bench.check(stored_matches(twice), "line stored after three tries differs from the model");

    // Every slot failed: they go out again on their own, and the cache keeps
    // taking misses to dirty sets
    std::vector<uint64_t> victims;
    for (unsigned set = 100; set < 100 + kWbSlots; ++set) fill_set(set, 480, 1);
    bench.dram().config().b_valid = 0.0;
    const size_t writes_first = log.writes.size();
    for (unsigned set = 100; set < 100 + kWbSlots; ++set) bench.push(set % kClients, make(kRead, line_in_set(set, 490)));
    bench.check(bench.run_until([&] { return bench.dram().stats().outstanding_writes == kWbSlots; }, 3000),
                "eight write-backs never in flight");
    bench.dram().config().b_valid = 1.0;
    for (unsigned set = 100; set < 100 + kWbSlots; ++set) bench.push(set % kClients, make(kRead, line_in_set(set, 491)));
    bench.drain();
    for (size_t index = writes_first; index < writes_first + kWbSlots && index < log.writes.size(); ++index) {
      victims.push_back(log.writes[index].line);
    }
    for (uint64_t line : victims) {
      bench.check(log.writes_of(line).size() == 2 && stored_matches(line),
                  "victim " + hex(line) + " of a full buffer of failed slots not stored on its second try");
    }

    // Invalidate-all drops a failed slot, so DRAM's old copy comes back
    fill_set(110, 500, 1);
    const uint64_t dropped = evict_one(110, 510);
    bench.dram().clear_injected_errors();
    bench.push(2, make(kInvalAll, 0));
    bench.drain();
    bench.push(3, make(kRead, dropped));
    bench.drain();
    bench.check(log.reads_of(dropped) == 1, "read after invalidate-all not fetched from DRAM");
    bench.check(log.writes_of(dropped).size() == 1, "dropped slot sent again");

    bench.check(bench.events().dirty_loss == loss_before, "a failed write-back raised dirty_loss");
    bench.per_cycle = nullptr;
    flush_and_compare(bench);
    check_event_totals(bench, true);
  } catch (const BenchAbort&) {
  }
  bench.per_cycle = nullptr;
  return bench.finish();
}

// DRAM refuses every write until all eight slots hold refused lines. The
// cache must then answer whatever needs a slot with an error, except for the
// block table, whose request waits for a slot and holds up its later ones, go
// on with everything else, and lose nothing once DRAM takes writes again.
int test_wb_stall() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(10, 40, 1.0, 1.0);
  Bench bench("cache_wb_stall", options, g_argc, g_argv);
  try {
    AxiLog log;
    uint64_t mismatch_cycles = 0;
    uint64_t stall_seen = 0;
    bench.per_cycle = [&] {
      log.sample(bench);
      stall_seen += bench.top().wb_stall_o;
      mismatch_cycles += bench.top().wb_stall_o != bench.stall_model();
    };
    bench.record = true;
    auto status_of = [&](size_t first, uint64_t line, Op op) {
      for (size_t index = first; index < bench.responses.size(); ++index) {
        const Response& response = bench.responses[index];
        for (const Pending& pending : bench.accepted) {
          // The bench gives a barrier a random line
          if (pending.client == response.client && pending.id == response.id &&
              (pending.request.line == line || op == kFlushAll) && pending.request.op == op &&
              pending.accept_cycle <= response.cycle) {
            return static_cast<int>(response.status);
          }
        }
      }
      return -1;
    };
    // Every request of the stall must be answered within this many cycles.
    // ask() waits for its own response only, since a block-table read stays
    // open through the stall.
    constexpr uint64_t kAnswerBound = 200;
    uint64_t slowest = 0;
    auto ask = [&](unsigned client, const Request& request) {
      const size_t first = bench.responses.size();
      const uint64_t start = bench.now();
      bench.push(client, request);
      int status = -1;
      bench.run_until([&] { return (status = status_of(first, request.line, request.op)) != -1; }, 5000);
      slowest = std::max(slowest, bench.now() - start);
      return status;
    };

    // Eight sets with every way dirty, so each miss there evicts a dirty line
    const unsigned first_set = 200;
    for (unsigned set = first_set; set < first_set + kWbSlots; ++set) {
      for (unsigned tag = 0; tag < kWays; ++tag) {
        bench.push(tag % kClients, write_full(line_in_set(set, 600 + tag), bench.random_line()));
      }
    }
    bench.drain();
    bench.check(!bench.top().wb_stall_o, "wb_stall_o high with no write refused");

    // Every write refused: the eight evictions fill the buffer
    bench.dram().config().write_error = 1.0;
    mismatch_cycles = 0;
    for (unsigned set = first_set; set < first_set + kWbSlots; ++set) {
      bench.push(set % kClients, make(kRead, line_in_set(set, 700)));
    }
    bench.wait_responses(5000);
    bench.check(bench.run_until([&] { return bench.stall_model(); }, 5000), "the slots were never all refused");
    bench.run(4);
    bench.check(bench.top().wb_stall_o, "wb_stall_o low with every slot refused");

    // The lines just read become dirty, so every way of those sets is dirty.
    // Every client but the block table is served in the stall.
    for (unsigned set = first_set; set < first_set + kWbSlots; ++set) {
      const unsigned client = set % kClients == kClientBlock ? kClientLookup : set % kClients;
      bench.check(ask(client, write_mask(line_in_set(set, 700), 0xffull, bench.random_line())) == kOk,
                  "masked write hit of client " + std::to_string(client) +
                      " during the stall not answered CacheOk");
    }

    // Hits, and misses with a free way, go on
    unsigned way = 0;
    uint64_t resident = 0;
    for (unsigned tag = 0; tag < kWays; ++tag) {
      if (bench.find_way(line_in_set(first_set, 600 + tag), way)) resident = line_in_set(first_set, 600 + tag);
    }
    bench.check(resident != 0, "no line of the first set resident");
    bench.check(ask(kClientScrub, make(kRead, resident)) == kOk, "read hit during the stall not answered CacheOk");
    bench.check(ask(1, cas(resident, 3, 0, 0x1234)) == kOk, "CAS hit during the stall not answered CacheOk");
    bench.check(ask(2, make(kRead, line_in_set(300, 1))) == kOk,
                "read miss into an empty set during the stall not answered CacheOk");
    bench.check(ask(5, write_full(line_in_set(301, 1), bench.random_line())) == kOk,
                "full-line write into an empty set during the stall not answered CacheOk");
    bench.check(ask(kClientBlock, write_mask(resident, 0xf00ull, bench.random_line())) == kOk,
                "block-table write hit during the stall not answered CacheOk");
    bench.check(ask(kClientBlock, make(kRead, line_in_set(302, 1))) == kOk,
                "block-table read miss into an empty set during the stall not answered CacheOk");

    // A block-table request that needs a slot waits for one, and the block
    // table's next request, a hit, waits behind it, while the others go on
    const size_t before_block = bench.responses.size();
    const uint64_t block_line = line_in_set(first_set + 4, 900);
    bench.push(kClientBlock, make(kRead, block_line));
    bench.run(50);
    bench.push(kClientBlock, make(kRead, resident));

    // Misses that would evict a dirty line answer an AXI error and fetch
    // nothing, for every other client and operation
    const uint64_t refused_read = line_in_set(first_set + 1, 800);
    bench.check(ask(kClientLookup, make(kRead, refused_read)) == kErrAxi, "lookup read that needs a slot not answered CacheErrAxi");
    bench.check(log.reads.count(refused_read) == 0, "read answered with an error still fetched its line");
    bench.check(ask(1, write_full(line_in_set(first_set + 2, 800), bench.random_line())) == kErrAxi,
                "full-line write that needs a slot not answered CacheErrAxi");
    bench.check(ask(2, write_mask(line_in_set(first_set + 3, 800), 1, bench.random_line())) == kErrAxi,
                "masked write that needs a slot not answered CacheErrAxi");
    bench.check(ask(5, cas(line_in_set(first_set + 5, 800), 0, 0, 7)) == kErrAxi,
                "CAS that needs a slot not answered CacheErrAxi");
    bench.check(ask(kClientScrub, make(kRead, line_in_set(first_set + 6, 800))) == kErrAxi,
                "scan read that needs a slot not answered CacheErrAxi");

    // A miss parked with no way, with a second client merged behind it: the
    // retry needs a slot once the ways it waited for are dirty, so both
    // answer an AXI error
    const unsigned no_way_set = 310;
    bench.dram().config().r_valid = 0.0;
    const size_t before_no_way = bench.responses.size();
    for (unsigned tag = 0; tag < kWays; ++tag) {
      const unsigned client = tag % kClients == kClientBlock ? kClientScrub : tag % kClients;
      bench.push(client, write_mask(line_in_set(no_way_set, tag), 0xf0ull, bench.random_line()));
    }
    const uint64_t no_way_line = line_in_set(no_way_set, kWays);
    bench.push(2, make(kRead, no_way_line));
    bench.push(1, write_mask(no_way_line, 0x3ull, bench.random_line()));
    bench.run(300);
    bench.dram().config().r_valid = 1.0;
    bench.run_until([&] { return status_of(before_no_way, no_way_line, kWriteMask) != -1; }, 5000);
    bench.check(status_of(before_no_way, no_way_line, kRead) == kErrAxi,
                "heap read parked with no way not answered CacheErrAxi during the stall");
    bench.check(status_of(before_no_way, no_way_line, kWriteMask) == kErrAxi,
                "masked write merged behind it not answered CacheErrAxi during the stall");
    for (unsigned tag = 0; tag < kWays; ++tag) {
      bench.check(status_of(before_no_way, line_in_set(no_way_set, tag), kWriteMask) == kOk,
                  "masked write miss during the stall not answered CacheOk");
    }

    bench.check(slowest <= kAnswerBound, "a request of the stall took " + std::to_string(slowest) +
                                             " cycles to be answered");

    // A flush cannot write anything and answers at once
    const uint64_t flush_start = bench.now();
    bench.check(ask(5, make(kFlushAll, 0)) == kErrAxi, "flush-all during the stall not answered CacheErrAxi");
    bench.check(bench.now() - flush_start < 500, "flush-all during the stall took " +
                                                     std::to_string(bench.now() - flush_start) + " cycles");
    bench.check(bench.top().wb_stall_o, "wb_stall_o fell while DRAM still refuses writes");

    bench.check(status_of(before_block, block_line, kRead) == -1, "block-table read answered during the stall");
    bench.check(status_of(before_block, resident, kRead) == -1,
                "block-table read taken behind a block-table read that waits for a slot");

    // DRAM takes writes again: the next resend ends the stall, the same
    // misses now evict their lines, and nothing is lost
    bench.dram().config().write_error = 0.0;
    bench.check(bench.run_until([&] { return !bench.top().wb_stall_o; }, 2000), "wb_stall_o did not fall");
    bench.wait_responses(5000);
    bench.check(status_of(before_block, block_line, kRead) == kOk, "block-table read not answered CacheOk after the stall");
    bench.check(status_of(before_block, resident, kRead) == kOk,
                "second block-table read not answered CacheOk after the stall");
    bench.check(ask(1, write_full(line_in_set(first_set + 2, 800), bench.random_line())) == kOk,
                "full-line write not answered CacheOk after the stall");
    bench.check(mismatch_cycles <= 4, "wb_stall_o differed from the slots refused on AXI on " +
                                          std::to_string(mismatch_cycles) + " cycles");
    bench.check(stall_seen > 0, "wb_stall_o never high");
    bench.per_cycle = nullptr;
    flush_and_compare(bench);
    check_event_totals(bench, true);
    std::printf("  wb_stall_o high on %llu cycles, %llu error responses\n",
                static_cast<unsigned long long>(stall_seen),
                static_cast<unsigned long long>(bench.error_responses()));
  } catch (const BenchAbort&) {
  }
  bench.per_cycle = nullptr;
  return bench.finish();
}

// Every way of a set pending or held while lines of the set wait in the
// write-back buffer: a read miss and a full-line write miss park with no way,
// the read is then installed from its slot rather than fetched, and a
// flush-all has to wait for the held ways
int test_no_way() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(150, 150, 1.0, 1.0);
  options.dram.write_latency_min = options.dram.write_latency_max = 600;
  Bench bench("cache_no_way", options, g_argc, g_argv);
  try {
    AxiLog axi;
    bench.per_cycle = [&] { axi.sample(bench); };
    bench.record = true;

    for (unsigned round = 0; round < 4; ++round) {
      const unsigned set = 60 + 101 * round;
      const uint64_t tag_base = 900 + 50 * round;

      // Four dirty and four clean lines; only dirty ones take a slot, so
      // slots stay free for the requests below
      std::vector<uint64_t> resident;
      for (unsigned tag = 0; tag < kWays; ++tag) {
        resident.push_back(line_in_set(set, tag_base + tag));
        if (tag < 4) {
          bench.push(tag, write_full(resident.back(), bench.random_line()));
        } else {
          bench.preload(resident.back(), bench.random_line());
          bench.push(tag % kClients, make(kRead, resident.back()));
        }
      }
      bench.drain();
      axi.clear();
      bench.accepted.clear();
      bench.responses.clear();

      // Seven misses leave one way, a miss to an evicted dirty line takes it
      // from the buffer, and the set has no way left to give
      for (unsigned index = 0; index < kWays - 1; ++index) {
        bench.push(index % kClients, make(kRead, line_in_set(set, tag_base + 10 + index)));
      }
      bench.run_until([&] { return axi.writes.size() >= 3; }, 300);
      if (axi.writes.size() < 3) continue;
      const uint64_t first = axi.writes[0].line;
      const uint64_t second = axi.writes[1].line;
      bench.push(round % kClients, make(kRead, first));
      bench.run_until([&] {
        const Pending* pending = find_accepted(bench, first, kRead);
        return pending != nullptr && find_response(bench, *pending) != nullptr;
      }, 100);
      const uint64_t full_line = line_in_set(set, tag_base + 30);
      bench.push((round + 1) % kClients, make(kRead, second));
      bench.push((round + 2) % kClients, write_full(full_line, bench.random_line()));
      bench.run_until([&] { return axi.first_r != 0; }, 400);
      const uint64_t first_fill = axi.first_r;

      // Flush while the reinstalled lines are still held
      bench.wait_responses();
      const uint64_t flush_push = bench.now();
      bench.push(5, make(kFlushAll, 0));
      bench.drain();

      const std::string where = "round " + std::to_string(round) + ": ";
      const Pending* read_first = find_accepted(bench, first, kRead);
      const Pending* read_second = find_accepted(bench, second, kRead);
      const Pending* write = find_accepted(bench, full_line, kWriteFull);
      const Pending* flush = find_accepted(bench, 0, kFlushAll);
      if (!read_first || !read_second || !write || !flush) {
        bench.fail(where + "a request was not accepted");
        continue;
      }
      const Response* first_answer = find_response(bench, *read_first);
      const Response* second_answer = find_response(bench, *read_second);
      const Response* write_answer = find_response(bench, *write);
      const Response* flush_answer = find_response(bench, *flush);
      const std::vector<AxiLog::Write> first_writes = axi.writes_of(first);
      const std::vector<AxiLog::Write> second_writes = axi.writes_of(second);
      if (!first_answer || !second_answer || !write_answer || !flush_answer || first_writes.empty() ||
          second_writes.empty()) {
        bench.fail(where + "a response or write-back is missing");
        continue;
      }

      // Both evicted lines come back from their slots before DRAM answers
      // their write-backs; the second only once a fill has freed a way
      bench.check(axi.reads_of(first) == 0 && axi.reads_of(second) == 0, where + "evicted line fetched from DRAM");
      bench.check(first_answer->cycle < first_writes[0].b_cycle, where + "first line not served from its slot");
      bench.check(second_answer->cycle < second_writes[0].b_cycle,
                  where + "no-way miss not served from its slot before the write response");
      bench.check(first_fill != 0 && second_answer->cycle > first_fill,
                  where + "no-way miss answered before any way could be freed");

      // The full-line write parks with no way and is fetched on its retry
      bench.check(first_fill != 0 && write_answer->cycle > first_fill,
                  where + "full-line write answered with every way pending or held");
      bench.check(axi.reads_of(full_line) == 1, where + "full-line write without a victim fetched " +
                                                    std::to_string(axi.reads_of(full_line)) + " times");

      // The flush writes each reinstalled line again after its first
      // write-back is answered, and answers after both
      bench.check(flush->accept_cycle >= flush_push && flush->accept_cycle < first_writes[0].b_cycle,
                  where + "flush not accepted while the reinstalled lines were held");
      for (const auto* writes : {&first_writes, &second_writes}) {
        bench.check(writes->size() == 2, where + std::to_string(writes->size()) + " write-backs of a reinstalled line");
        if (writes->size() == 2) {
          bench.check((*writes)[1].aw_cycle > (*writes)[0].b_cycle,
                      where + "held line written back while in the buffer");
          bench.check(flush_answer->cycle > (*writes)[1].b_cycle, where + "flush answered before its write-back");
        }
      }
      flush_and_compare(bench);
    }
    bench.per_cycle = nullptr;
    check_event_totals(bench, true);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Two requests to one line from one client in consecutive cycles, the second
// reading what the first writes: on a hit, on a miss (a full-line write
// installs at once, the others park), and parked behind a fill so that both
// replay back to back
int test_back_to_back() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(20, 20, 1.0, 1.0);
  Bench bench("cache_back_to_back", options, g_argc, g_argv);
  try {
    bench.record = true;
    const Op writers[] = {kWriteMask, kWriteFull, kCas};
    const Op readers[] = {kRead, kCas, kWriteMask};
    unsigned groups = 0;
    unsigned apart = 0;
    for (unsigned start = 0; start < 3; ++start) {
      for (const Op writer : writers) {
        for (const Op reader : readers) {
          const uint64_t line = line_in_set(groups * 13 % kSets, 3000 + groups);
          const unsigned client = groups % kClients;
          ++groups;
          bench.preload(line, bench.random_line());
          if (start == 0) bench.push(client, make(kRead, line));
          bench.drain();
          bench.accepted.clear();

          // The reader's CAS expects the word as the writer leaves it, so it
          // succeeds only if it sees the write
          LineData after = bench.model().get(line);
          Request first = cas(line, 2, after.word(2), 0xb0000000u + groups);
          if (writer == kWriteMask) first = write_mask(line, 0xf00ull, bench.random_line());
          if (writer == kWriteFull) first = write_full(line, bench.random_line());
          if (writer == kWriteFull) {
            after = first.data;
          } else {
            after.set_word(2, writer == kCas ? first.cas_new : first.data.word(2));
          }
          Request second = make(kRead, line);
          if (reader == kCas) second = cas(line, 2, after.word(2), 0xd0000000u + groups);
          if (reader == kWriteMask) second = write_mask(line, 0xff0ull, bench.random_line());

          if (start == 2) bench.push(client, make(kRead, line));
          bench.push(client, first);
          bench.push(client, second);
          bench.drain();

          const size_t expected = start == 2 ? 3 : 2;
          if (bench.accepted.size() != expected) {
            bench.fail("group " + std::to_string(groups) + ": " + std::to_string(bench.accepted.size()) +
                       " requests accepted");
            continue;
          }
          for (size_t index = 1; index < expected; ++index) {
            apart += bench.accepted[index].accept_cycle != bench.accepted[index - 1].accept_cycle + 1;
          }
        }
      }
    }
    bench.check(apart == 0, std::to_string(apart) + " requests not accepted in the cycle after the one before");
    flush_and_compare(bench);
    check_event_totals(bench, true);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Hit latency, hit throughput and miss throughput
int test_perf() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(80, 80, 1.0, 1.0);
  Bench bench("cache_perf", options, g_argc, g_argv);
  try {
    bench.record = true;

    // Latency of isolated hits
    const uint64_t line = line_in_set(5, 11);
    bench.push(0, make(kRead, line));
    bench.drain();
    unsigned worst = 0;
    unsigned best = ~0u;
    for (unsigned op = 0; op < 4; ++op) {
      bench.accepted.clear();
      bench.responses.clear();
      Request request = make(static_cast<Op>(op), line);
      if (op == kWriteMask) request = write_mask(line, 0xff, bench.random_line());
      if (op == kWriteFull) request = write_full(line, bench.random_line());
      if (op == kCas) request = cas(line, 0, 1, 2);
      bench.push(op, request);
      bench.drain();
      if (bench.accepted.size() == 1 && bench.responses.size() == 1) {
        const unsigned latency = static_cast<unsigned>(bench.responses[0].cycle - bench.accepted[0].accept_cycle);
        worst = std::max(worst, latency);
        best = std::min(best, latency);
        bench.check(latency == kHitLatency,
                    std::string(op_name(op)) + " hit answered after " + std::to_string(latency) + " cycles, expected " +
                        std::to_string(kHitLatency));
      }
    }

    // A full-line write that misses needs no fill
    bench.accepted.clear();
    bench.responses.clear();
    bench.push(1, write_full(line_in_set(6, 12), bench.random_line()));
    bench.drain();
    if (bench.accepted.size() == 1 && bench.responses.size() == 1) {
      const uint64_t latency = bench.responses[0].cycle - bench.accepted[0].accept_cycle;
      bench.check(latency == kHitLatency, "full-line write miss answered after " + std::to_string(latency) + " cycles");
    }

    // An isolated read miss, at the fixed 80-cycle read latency
    bench.accepted.clear();
    bench.responses.clear();
    bench.push(2, make(kRead, line_in_set(7, 13)));
    bench.drain();
    unsigned miss_latency = 0;
    if (bench.accepted.size() == 1 && bench.responses.size() == 1) {
      miss_latency = static_cast<unsigned>(bench.responses[0].cycle - bench.accepted[0].accept_cycle);
    }

    // Fill every way of every set, then reads back to back
    std::vector<uint64_t> lines;
    for (unsigned index = 0; index < kSets * kWays; ++index) lines.push_back(line_in_set(index % kSets, 20 + index / kSets));
    for (uint64_t resident : lines) bench.push(resident % kClients, make(kRead, resident));
    bench.drain();

    auto hit_rate = [&](unsigned clients, unsigned count, const std::function<uint64_t(unsigned)>& pick) {
      bench.accepted.clear();
      bench.responses.clear();
      const uint64_t hits_before = bench.events().hit;
      for (unsigned index = 0; index < count; ++index) bench.push(index % clients, make(kRead, pick(index)));
      bench.drain();
      bench.check(bench.events().hit - hits_before == count, "hit-rate run had misses");
      if (bench.responses.size() != count) return 0.0;
      const uint64_t first = bench.accepted.front().accept_cycle;
      const uint64_t last = bench.responses.back().cycle;
      return static_cast<double>(count) / static_cast<double>(last - first - kHitLatency + 1);
    };
    const double one_client = hit_rate(1, 4000, [&](unsigned) { return lines[bench.random() % lines.size()]; });
    const double six_clients = hit_rate(kClients, 4000, [&](unsigned) { return lines[bench.random() % lines.size()]; });
    const double bank_walk = hit_rate(1, 2000, [&](unsigned index) {
      return line_in_set((index % 2) * 256 + index / 16 % 256, 20 + index / 2 % kWays);
    });
    const double same_bank = hit_rate(1, 2000, [&](unsigned index) { return line_in_set(index % 256, 20); });
    const double same_line = hit_rate(1, 2000, [&](unsigned) { return lines[3]; });

    // Misses at a fixed 80-cycle read latency
    bench.dram().clear_stats();
    bench.accepted.clear();
    bench.responses.clear();
    uint64_t outstanding_sum = 0;
    uint64_t outstanding_cycles = 0;
    bench.per_cycle = [&] {
      outstanding_sum += bench.dram().stats().outstanding_reads;
      ++outstanding_cycles;
    };
    const unsigned misses = 3000;
    for (unsigned index = 0; index < misses; ++index) {
      bench.push(index % kClients, make(kRead, line_in_set(index % kSets, 100000 + index)));
    }
    bench.drain();
    bench.per_cycle = nullptr;
    double miss_rate = 0;
    if (bench.responses.size() == misses) {
      const uint64_t first = bench.accepted.front().accept_cycle;
      const uint64_t last = bench.responses.back().cycle;
      miss_rate = static_cast<double>(misses) / static_cast<double>(last - first);
    }
    const double average_outstanding =
        outstanding_cycles ? static_cast<double>(outstanding_sum) / static_cast<double>(outstanding_cycles) : 0.0;

    std::printf("  hit latency: %u cycles from acceptance to response (read, masked write, full write, CAS: %u to %u)\n",
                worst, best, worst);
    std::printf("  isolated read miss: %u cycles from acceptance to response at 80-cycle read latency\n", miss_latency);
    std::printf("  hit throughput: %.3f lines/cycle from one client, %.3f from six clients (random resident lines)\n",
                one_client, six_clients);
    std::printf("  hit throughput: %.3f lines/cycle walking the banks, %.3f on one bank, %.3f on one line\n", bank_walk,
                same_bank, same_line);
    std::printf("  miss throughput at 80-cycle latency: %.3f lines/cycle (%.2f cycles per line), "
                "%u reads outstanding at most, %.1f on average\n",
                miss_rate, miss_rate > 0 ? 1.0 / miss_rate : 0.0, bench.dram().stats().max_outstanding_reads,
                average_outstanding);
    std::printf("  measured by: %s\n", g_command.c_str());
    bench.check(bank_walk > 0.99, "hits on alternating banks below one line per cycle");
    bench.check(bench.dram().stats().max_outstanding_reads == kMshrs, "miss run did not keep 32 reads outstanding");

    // A lookup at the miss target takes about four dependent line misses every
    // 32 cycles
    bench.check(miss_rate >= 4.0 / 32.0, "miss throughput below 4 lines per 32 cycles");
    flush_and_compare(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Enabled cycles of the cache's clock per hit, alone and in a stream. A hit
// holds the enable from its acceptance to its S5, one cycle per stage, and
// every further request of a stream back to back adds one cycle.
int test_enable() {
  Bench::Options options;
  options.seed = seed_or(1);
  options.dram = busy_dram(80, 80, 1.0, 1.0);
  Bench bench("cache_enable", options, g_argc, g_argv);
  try {
    const unsigned stages = kHitLatency;
    std::vector<uint64_t> lines;
    for (unsigned index = 0; index < 64; ++index) lines.push_back(line_in_set(index * 7 % kSets, 30 + index));
    for (uint64_t line : lines) bench.push(0, make(kRead, line));
    bench.drain();
    bench.run(8);

    // Enabled cycles of one batch of requests, from the cycle they are offered
    // until the cache has been idle long enough for clk_en_o to settle
    auto enabled = [&](const std::function<void()>& offer) {
      const uint64_t before = bench.cache_enable_cycles;
      offer();
      bench.drain();
      bench.run(8);
      return bench.cache_enable_cycles - before;
    };

    // Isolated hits of each operation, from a client other than the last one
    const char* names[4] = {"read", "masked write", "full write", "CAS"};
    uint64_t isolated[4] = {};
    const unsigned trials = 24;
    for (unsigned op = 0; op < 4; ++op) {
      for (unsigned trial = 0; trial < trials; ++trial) {
        const uint64_t line = lines[bench.random() % lines.size()];
        Request request = make(kRead, line);
        if (op == 1) request = write_mask(line, bench.random(), bench.random_line());
        if (op == 2) request = write_full(line, bench.random_line());
        if (op == 3) request = cas(line, bench.random() % 16, 0, 1);
        const unsigned client = (op * trials + trial) % kClients;
        isolated[op] += enabled([&] { bench.push(client, request); });
      }
    }

    // Streams of reads and of writes from one client, and reads from all six
    const unsigned count = 400;
    const uint64_t read_stream = enabled([&] {
      for (unsigned index = 0; index < count; ++index) bench.push(1, make(kRead, lines[index % lines.size()]));
    });
    const uint64_t write_stream = enabled([&] {
      for (unsigned index = 0; index < count; ++index) {
        bench.push(1, write_full(lines[index % lines.size()], bench.random_line()));
      }
    });
    const uint64_t mixed_stream = enabled([&] {
      for (unsigned index = 0; index < count; ++index) {
        bench.push(index % kClients, make(kRead, lines[bench.random() % lines.size()]));
      }
    });

    for (unsigned op = 0; op < 4; ++op) {
      const double each = static_cast<double>(isolated[op]) / trials;
      std::printf("  isolated %s hit: %.2f enabled cycles\n", names[op], each);
      bench.check(isolated[op] <= uint64_t{stages} * trials,
                  std::string("isolated ") + names[op] + " hit enabled for " + std::to_string(each) +
                      " cycles, at most " + std::to_string(stages) + " expected");
    }
    const struct {
      const char* name;
      uint64_t cycles;
    } streams[3] = {{"reads from one client", read_stream},
                    {"full-line writes from one client", write_stream},
                    {"reads from six clients", mixed_stream}};
    for (const auto& stream : streams) {
      std::printf("  stream of %u %s: %llu enabled cycles, %.3f per request\n", count, stream.name,
                  static_cast<unsigned long long>(stream.cycles), static_cast<double>(stream.cycles) / count);
    }
    std::printf("  measured by: %s\n", g_command.c_str());

    // Reads of random resident lines stall on one bank now and then, so only
    // the one-client streams, whose lines walk the banks, are held to one cycle
    // a request
    bench.check(read_stream <= count + stages - 1, "read stream enabled beyond one cycle a request");
    bench.check(write_stream <= count + stages - 1, "write stream enabled beyond one cycle a request");
    flush_and_compare(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

struct TestEntry {
  const char* name;
  int (*run)();
};

const TestEntry kTests[] = {
    {"random", test_random},       {"fixed80", test_fixed80},         {"hot", test_hot},
    {"starved", test_starved},
    {"dirty_evict", test_dirty_evict}, {"cas_race", test_cas_race},   {"dr2_neighbours", test_dr2_neighbours},
    {"mshr_full", test_mshr_full}, {"flush", test_flush},             {"inval", test_inval},
    {"reset", test_reset},         {"ecc", test_ecc},                 {"axi_errors", test_axi_errors}, {"err_bursts", test_err_bursts},
    {"wb_release", test_wb_release}, {"wb_retry", test_wb_retry}, {"wb_stall", test_wb_stall},   {"wb_err_random", test_wb_err_random},   {"no_way", test_no_way},
    {"back_to_back", test_back_to_back},
    {"perf", test_perf},           {"enable", test_enable},
};

}  // namespace

int main(int argc, char** argv) {
  g_argc = argc;
  g_argv = argv;
  for (int index = 0; index < argc; ++index) g_command += (index ? " " : "") + std::string(argv[index]);
  std::string name = argc > 1 ? argv[1] : "";
  if (argc > 2 && argv[2][0] != '+') g_seed = std::strtoull(argv[2], nullptr, 0);
  TestArgs args;
  args.argc = argc;
  args.argv = argv;
  args.seed = g_seed;
  args.command = g_command;
  if (name == "all") {
    int failed = 0;
    for (const TestEntry& test : kTests) failed += test.run() != 0;
    for (const NamedTest& test : hazard_tests()) failed += test.run(args) != 0;
    std::printf("%s cache_all (%d failed)\n", failed ? "FAIL" : "PASS", failed);
    return failed ? 1 : 0;
  }
  for (const TestEntry& test : kTests) {
    if (name == test.name) return test.run();
  }
  for (const NamedTest& test : hazard_tests()) {
    if (name == test.name) return test.run(args);
  }
  std::printf("usage: %s all|<test> [seed]; tests:", argv[0]);
  for (const TestEntry& test : kTests) std::printf(" %s", test.name);
  for (const NamedTest& test : hazard_tests()) std::printf(" %s", test.name);
  std::printf("\nFAIL cache_%s (no such test)\n", name.c_str());
  return 2;
}
