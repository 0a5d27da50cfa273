// Descriptor cache tests of operations that meet in the pipeline
#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vtb_cache_top.h"
#include "Vtb_cache_top__Dpi.h"
#include "cache_bench.h"
#include "svdpi.h"
#include "verilated.h"

namespace thb {
namespace {

const TestArgs* g_args = nullptr;

uint64_t line_in_set(unsigned set, uint64_t tag) { return tag * kSets + set; }
unsigned set_of(uint64_t line) { return static_cast<unsigned>(line % kSets); }
unsigned bank_of(uint64_t line, unsigned way) { return 2 * way + set_of(line) / 256; }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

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

bool reads_line(Op op) { return op == kRead || op == kWriteMask || op == kCas; }
bool changes_line(Op op) { return op == kWriteMask || op == kWriteFull || op == kCas; }

// What a write leaves in a line, for requests built to see it
void apply_to(const Request& request, LineData& value) {
  if (request.op == kWriteFull) value = request.data;
  if (request.op == kWriteMask) {
    for (unsigned byte = 0; byte < kLineBytes; ++byte) {
      if ((request.byte_en >> byte) & 1) value.bytes[byte] = request.data.bytes[byte];
    }
  }
  if (request.op == kCas && value.word(request.cas_word) == request.cas_expect) {
    value.set_word(request.cas_word, request.cas_new);
  }
}

AxiDram::Config fixed_dram(unsigned read_latency, unsigned write_latency) {
  AxiDram::Config config;
  config.read_latency_min = config.read_latency_max = read_latency;
  config.write_latency_min = config.write_latency_max = write_latency;
  config.fill = AxiDram::kFillPattern;
  return config;
}

Bench::Options options_for(uint64_t seed, const AxiDram::Config& dram) {
  Bench::Options options;
  options.seed = g_args->seed ? g_args->seed : seed;
  options.dram = dram;
  options.dram.seed = options.seed * 13 + 5;
  return options;
}

// Ways whose tag and valid bit hold the line
std::vector<unsigned> ways_holding(uint64_t line) {
  const int set = static_cast<int>(set_of(line));
  const uint64_t tag = line / kSets;
  uint64_t row[4];
  for (int word = 0; word < 4; ++word) row[word] = tb_tag_word(set, word);
  std::vector<unsigned> ways;
  for (unsigned way = 0; way < kWays; ++way) {
    uint64_t value = 0;
    for (unsigned bit = 0; bit < kTagBits; ++bit) {
      const unsigned index = way * kTagBits + bit;
      value |= ((row[index / 64] >> (index % 64)) & 1) << bit;
    }
    if (value == tag && tb_line_valid(set, static_cast<int>(way))) ways.push_back(way);
  }
  return ways;
}

// Logs AXI transfers, responses and the clock enable, and checks every cycle
// that the cache's clock ran wherever its gated state moved
class Watch {
 public:
  struct Write {
    uint64_t line = 0;
    uint64_t aw = 0;
    uint64_t b = 0;  // 0 until answered
    unsigned resp = 0;
  };

  explicit Watch(Bench& bench) : bench_(bench) {
    bench_.record = true;
    start_ = bench_.now() + 4;
    bench_.per_cycle = [this] { sample(); };
  }
  ~Watch() { bench_.per_cycle = nullptr; }

  std::function<void()> extra;

  bool enable_at(uint64_t cycle) const { return cycle < enable_.size() && enable_[cycle]; }
  size_t reads_of(uint64_t line) const { return count_after(reads_, line, 0); }
  size_t reads_of_since(uint64_t line, uint64_t since) const { return count_after(reads_, line, since); }
  std::vector<Write> writes_of(uint64_t line) const {
    std::vector<Write> found;
    for (const Write& write : writes_) {
      if (write.line == line) found.push_back(write);
    }
    return found;
  }
  const std::vector<uint64_t>& read_lasts() const { return read_lasts_; }
  const std::vector<uint64_t>& fill_responses() const { return fill_responses_; }
  uint64_t gate_faults() const { return gate_faults_; }

 private:
  static size_t count_after(const std::map<uint64_t, std::vector<uint64_t>>& log, uint64_t line, uint64_t since) {
    auto found = log.find(line);
    if (found == log.end()) return 0;
    return static_cast<size_t>(
        std::count_if(found->second.begin(), found->second.end(), [&](uint64_t cycle) { return cycle >= since; }));
  }

  void gate_fault(const std::string& text) {
    if (gate_faults_++ < 10) bench_.fail(text);
  }

  void sample() {
    Vtb_cache_top& top = bench_.top();
    const uint64_t now = bench_.now();
    if (enable_.size() <= now) enable_.resize(now + 1, 0);
    enable_[now] = top.cache_clk_en_o;

    if (top.m_axi_arvalid_o && top.m_axi_arready_i) reads_[top.m_axi_araddr_o / kLineBytes].push_back(now);
    if (top.m_axi_rvalid_i && top.m_axi_rready_o && top.m_axi_rlast_i) read_lasts_.push_back(now);
    if (top.m_axi_awvalid_o && top.m_axi_awready_i) {
      open_[top.m_axi_awid_o] = writes_.size();
      writes_.push_back(Write{top.m_axi_awaddr_o / kLineBytes, now, 0, 0});
    }
    if (top.m_axi_bvalid_i && top.m_axi_bready_o) {
      auto found = open_.find(top.m_axi_bid_i);
      if (found != open_.end()) {
        writes_[found->second].b = now;
        writes_[found->second].resp = top.m_axi_bresp_i;
        open_.erase(found);
      }
    }
    if (top.fill_rsp_valid_o) fill_responses_.push_back(now);

    // clk_en_o is the enable of the cycle before
    if (now >= start_) {
      const bool enabled_before = top.cache_clk_en_o;
      if (top.master_req_change_o && !enabled_before) {
        gate_fault("fill or write-back request changed after a cycle with the cache's clock off");
      }
      if (owed_ && !enabled_before) {
        gate_fault("cache's clock off in the cycle of a hand-off to the AXI master or of a fill or write-back response");
      }
    }
    owed_ = top.fill_handoff_o || top.wb_handoff_o || top.fill_rsp_valid_o || top.wb_rsp_valid_o;
    if (extra) extra();
  }

  Bench& bench_;
  uint64_t start_ = 0;
  bool owed_ = false;
  uint64_t gate_faults_ = 0;
  std::vector<uint8_t> enable_;
  std::map<uint64_t, std::vector<uint64_t>> reads_;
  std::vector<Write> writes_;
  std::map<unsigned, size_t> open_;
  std::vector<uint64_t> read_lasts_;
  std::vector<uint64_t> fill_responses_;
};

// Hits in the pipeline, cycle by cycle, with only the stalls of the cache
// document: an S2 read waits while S3 changes its line or S4 changes a line
// of its bank, and a full-line write waits while S3 or S4 reads its line. A
// read that corrects a single-bit error writes the line back in S5 unless S3
// reads the same bank in that cycle.
class HitPipe {
 public:
  struct Step {
    Op op = kRead;
    uint64_t line = 0;
    unsigned bank = 0;
    uint64_t accept = 0;
    uint64_t response = 0;
    bool corrected = false;
  };

  std::vector<Step> steps;
  std::set<uint64_t> single_errors;  // lines with a single-bit error stored
  std::map<uint64_t, bool> enable;   // by cycle
  std::string fault;

  // Acceptances are taken from steps[].accept, or, with predict set, made in
  // every cycle from the first in which S1 has room
  void run(bool predict) {
    std::deque<int> skid;
    int s2 = -1;
    int s3 = -1;
    int s4 = -1;
    int s5 = -1;
    size_t next = 0;
    size_t answered = 0;
    uint64_t cycle = steps.empty() ? 0 : steps.front().accept;
    while (answered < steps.size()) {
      const bool stall = s2 >= 0 && stalls(steps[s2], s3, s4);

      int accepted = -1;
      if (next < steps.size() && (predict ? skid.size() < 2 : steps[next].accept == cycle)) {
        if (skid.size() >= 2 && fault.empty()) fault = "accepted with both S1 entries full at " + std::to_string(cycle);
        accepted = static_cast<int>(next++);
        steps[accepted].accept = cycle;
      }
      enable[cycle] = accepted >= 0 || !skid.empty() || s2 >= 0 || s3 >= 0 || s4 >= 0 || s5 >= 0;

      if (s3 >= 0 && reads_line(steps[s3].op) && single_errors.count(steps[s3].line)) steps[s3].corrected = true;
      if (s5 >= 0) {
        Step& done = steps[s5];
        done.response = cycle + 1;
        ++answered;
        const bool bank_read = s3 >= 0 && reads_line(steps[s3].op) && steps[s3].bank == done.bank;
        if (changes_line(done.op) || (done.corrected && !bank_read)) single_errors.erase(done.line);
      }

      s5 = s4;
      s4 = s3;
      s3 = stall ? -1 : s2;
      if (!stall) {
        if (!skid.empty()) {
          s2 = skid.front();
          skid.pop_front();
        } else {
          s2 = accepted;
          accepted = -1;
        }
      }
      if (accepted >= 0) skid.push_back(accepted);
      ++cycle;
      if (cycle > steps.front().accept + 100000) {
        fault = "pipeline model did not finish";
        return;
      }
    }
  }

 private:
  bool stalls(const Step& step, int s3, int s4) const {
    if (reads_line(step.op)) {
      if (s3 >= 0 && changes_line(steps[s3].op) && steps[s3].line == step.line) return true;
      if (s4 >= 0 && changes_line(steps[s4].op) && steps[s4].bank == step.bank) return true;
    }
    if (step.op == kWriteFull) {
      if (s3 >= 0 && reads_line(steps[s3].op) && steps[s3].line == step.line) return true;
      if (s4 >= 0 && reads_line(steps[s4].op) && steps[s4].line == step.line) return true;
    }
    return false;
  }
};

// Flush everything, then DRAM must hold exactly the model's lines, and both
// clocks stay off while nothing is left to do
void flush_and_compare(Bench& bench) {
  bench.drain();
  bench.push(0, make(kFlushAll, 0));
  bench.drain();
  unsigned mismatches = 0;
  for (const auto& entry : bench.model().lines()) {
    LineData stored;
    bench.dram().read_bytes(entry.first * kLineBytes, stored.bytes.data(), kLineBytes);
    if (stored != entry.second && mismatches++ < 5) {
      bench.fail("after flush, DRAM line " + hex(entry.first) + " differs from the model\n      dram  " +
                 stored.text() + "\n      model " + entry.second.text());
    }
  }
  bench.check(mismatches == 0, std::to_string(mismatches) + " lines differ after flush");
  uint64_t enabled = 0;
  for (unsigned count = 0; count < 32; ++count) {
    bench.cycle();
    enabled += bench.top().cache_clk_en_o + bench.top().axi_clk_en_o;
  }
  bench.check(enabled == 0, "clock enables high on " + std::to_string(enabled) + " idle cycles");
}

void check_event_totals(Bench& bench) {
  const EventCounts& events = bench.events();
  bench.check(events.mem_err == bench.error_responses(), "mem_err pulses " + std::to_string(events.mem_err) +
                                                             ", error responses " +
                                                             std::to_string(bench.error_responses()));
  bench.check(events.axi_err == bench.axi_errors_seen(), "axi_err pulses " + std::to_string(events.axi_err) +
                                                             ", AXI error responses " +
                                                             std::to_string(bench.axi_errors_seen()));
}

const Pending* accepted_of(const Bench& bench, size_t from, uint64_t line, Op op) {
  for (size_t index = from; index < bench.accepted.size(); ++index) {
    const Pending& pending = bench.accepted[index];
    if (pending.request.op == op && (op == kFlushAll || op == kInvalAll || pending.request.line == line)) {
      return &pending;
    }
  }
  return nullptr;
}

const Response* response_of(const Bench& bench, const Pending& pending) {
  for (const Response& response : bench.responses) {
    if (response.client == pending.client && response.id == pending.id && response.cycle > pending.accept_cycle) {
      return &response;
    }
  }
  return nullptr;
}

// A request of one of the four line operations, built on the model's value
Request line_request(Bench& bench, Op op, uint64_t line, const LineData& value) {
  switch (op) {
    case kWriteMask: {
      uint64_t byte_en = bench.random();
      if (byte_en == 0) byte_en = 1;
      return write_mask(line, byte_en, bench.random_line());
    }
    case kWriteFull:
      return write_full(line, bench.random_line());
    case kCas: {
      const unsigned word = static_cast<unsigned>(bench.random() % 16);
      const uint32_t expect = bench.chance(0.7) ? value.word(word) : static_cast<uint32_t>(bench.random());
      return cas(line, word, expect, static_cast<uint32_t>(bench.random()));
    }
    default:
      return make(kRead, line);
  }
}

// Runs hit-only scripts and holds acceptance, responses and the clock enable
// to the pipeline model
class ScriptRunner {
 public:
  ScriptRunner(Bench& bench, Watch& watch) : bench_(bench), watch_(watch) {}

  std::map<uint64_t, unsigned> banks;  // placement of every line the scripts use
  uint64_t scripts = 0;
  uint64_t stalled = 0;  // requests that answered later than n + 5

  // One client pushes everything at once when one_client is set; otherwise
  // each request goes to its own client and acceptance is taken as it came
  void run(const std::vector<std::pair<unsigned, Request>>& requests, bool one_client, const std::string& what,
           std::set<uint64_t> single_errors = {}, uint64_t* corrected = nullptr,
           std::set<uint64_t>* errors_left = nullptr, bool all_miss = false) {
    bench_.drain();
    bench_.run(2);
    ++scripts;
    const size_t first_accept = bench_.accepted.size();
    const uint64_t hits_before = bench_.events().hit;
    const uint64_t misses_before = bench_.events().miss;
    const uint64_t corrected_before = bench_.events().ecc_corrected;
    const uint64_t pushed = bench_.now();
    for (const auto& entry : requests) bench_.push(entry.first, entry.second);
    bench_.wait_responses(5000);
    bench_.run(3);

    if (bench_.accepted.size() - first_accept != requests.size()) {
      bench_.fail(what + ": " + std::to_string(bench_.accepted.size() - first_accept) + " of " +
                  std::to_string(requests.size()) + " requests accepted");
      return;
    }
    HitPipe pipe;
    pipe.single_errors = single_errors;
    std::vector<uint64_t> responded;
    for (size_t index = first_accept; index < bench_.accepted.size(); ++index) {
      const Pending& pending = bench_.accepted[index];
      HitPipe::Step step;
      step.op = pending.request.op;
      step.line = pending.request.line;
      auto bank = banks.find(step.line);
      if (bank == banks.end()) {
        bench_.fail(what + ": line " + hex(step.line) + " has no known bank");
        return;
      }
      step.bank = bank->second;
      step.accept = pending.accept_cycle;
      pipe.steps.push_back(step);
      const Response* response = response_of(bench_, pending);
      responded.push_back(response ? response->cycle : 0);
    }
    const std::vector<HitPipe::Step> actual = pipe.steps;
    pipe.run(one_client);
    if (!pipe.fault.empty()) bench_.fail(what + ": " + pipe.fault);

    unsigned faults = 0;
    auto fault = [&](const std::string& text) {
      if (faults++ < 3) bench_.fail(what + ": " + text);
    };
    for (size_t index = 0; index < actual.size(); ++index) {
      const HitPipe::Step& step = pipe.steps[index];
      const std::string name = std::string(op_name(step.op)) + " " + std::to_string(index) + " of line " + hex(step.line);
      if (one_client && step.accept != actual[index].accept) {
        fault(name + " accepted at " + std::to_string(actual[index].accept) + ", expected " +
              std::to_string(step.accept));
      }
      if (responded[index] != step.response) {
        fault(name + " accepted at " + std::to_string(actual[index].accept) + " answered at " +
              std::to_string(responded[index]) + ", expected " + std::to_string(step.response));
      }
      stalled += step.response > step.accept + kHitLatency;
    }

    // Nothing moves before the first acceptance, then the enable follows
    // the stages one cycle late
    const uint64_t first = actual.front().accept;
    const uint64_t last = pipe.steps.back().response;
    for (uint64_t cycle = pushed; cycle <= last; ++cycle) {
      const bool expected = cycle >= first && pipe.enable[cycle];
      if (watch_.enable_at(cycle + 1) != expected) {
        fault("clk_en_o " + std::to_string(watch_.enable_at(cycle + 1)) + " in cycle " + std::to_string(cycle + 1) +
              " (first acceptance " + std::to_string(first) + ", last response " + std::to_string(last) +
              "), expected " + std::to_string(expected));
      }
    }

    const uint64_t hits = bench_.events().hit - hits_before;
    const uint64_t misses = bench_.events().miss - misses_before;
    const uint64_t expected_hits = all_miss ? 0 : requests.size();
    if (hits != expected_hits || hits + misses != requests.size()) {
      fault(std::to_string(hits) + " cache_hit and " + std::to_string(misses) + " cache_miss pulses for " +
            std::to_string(requests.size()) + (all_miss ? " misses" : " hits"));
    }
    uint64_t expected_corrected = 0;
    for (const HitPipe::Step& step : pipe.steps) expected_corrected += step.corrected;
    const uint64_t seen_corrected = bench_.events().ecc_corrected - corrected_before;
    if (seen_corrected != expected_corrected) {
      fault("ecc_corrected " + std::to_string(seen_corrected) + ", expected " + std::to_string(expected_corrected));
    }
    if (corrected) *corrected = seen_corrected;
    if (errors_left) *errors_left = pipe.single_errors;
  }

 private:
  Bench& bench_;
  Watch& watch_;
};

// Writes full lines into empty sets, way 0 first, and returns false when a
// line is not where the victim rule puts it
bool place_lines(Bench& bench, ScriptRunner& runner, const std::vector<uint64_t>& lines, unsigned client) {
  std::map<unsigned, unsigned> next_way;
  std::vector<std::pair<unsigned, Request>> requests;
  for (uint64_t line : lines) {
    const unsigned way = next_way[set_of(line)]++;
    runner.banks[line] = bank_of(line, way);
    requests.emplace_back(client, write_full(line, bench.random_line()));
  }
  runner.run(requests, true, "full-line write misses into empty ways", {}, nullptr, nullptr, true);
  bool placed = true;
  std::map<unsigned, unsigned> way_now;
  for (uint64_t line : lines) {
    const unsigned expected = way_now[set_of(line)]++;
    const std::vector<unsigned> ways = ways_holding(line);
    if (ways.size() != 1 || ways[0] != expected) {
      bench.fail("line " + hex(line) + " not alone in way " + std::to_string(expected) + " of its set");
      placed = false;
    }
  }
  return placed;
}

// Pairs and streams of hits on one line, one bank and one set, checked
// cycle by cycle: acceptance, response and clock enable
int test_hz_timing(const TestArgs& args) {
  Bench bench("cache_hz_timing", options_for(1, fixed_dram(80, 20)), args.argc, args.argv);
  try {
    Watch watch(bench);
    ScriptRunner runner(bench, watch);

    // Sets 40 and 41 share the banks of their ways, set 296 uses the others
    std::vector<uint64_t> lines;
    for (unsigned way = 0; way < 4; ++way) lines.push_back(line_in_set(40, 500 + way));
    for (unsigned way = 0; way < 4; ++way) lines.push_back(line_in_set(41, 600 + way));
    for (unsigned way = 0; way < 4; ++way) lines.push_back(line_in_set(296, 700 + way));
    if (!place_lines(bench, runner, lines, 1)) throw BenchAbort();
    const uint64_t home = lines[0];
    const uint64_t same_bank = lines[4];
    const uint64_t same_set = lines[1];
    const uint64_t far = lines[9];
    const uint64_t targets[4] = {home, same_bank, same_set, far};
    const char* const relations[4] = {"same line", "same bank", "same set", "other set and bank"};
    const Op ops[4] = {kRead, kWriteMask, kWriteFull, kCas};

    // A filler is a read hit in a bank neither request uses
    auto filler = [&](uint64_t first, uint64_t second) {
      for (uint64_t line : lines) {
        if (line != first && line != second && runner.banks[line] != runner.banks[first] &&
            runner.banks[line] != runner.banks[second]) {
          return line;
        }
      }
      return lines.back();
    };

    // Every pair of operations at every distance up to four cycles. A CAS
    // second expects the word as the first request leaves it.
    for (unsigned gap = 1; gap <= 4; ++gap) {
      for (unsigned relation = 0; relation < 4; ++relation) {
        for (const Op first_op : ops) {
          for (const Op second_op : ops) {
            const uint64_t target = targets[relation];
            const unsigned client = static_cast<unsigned>(runner.scripts % kClients);
            std::vector<std::pair<unsigned, Request>> requests;
            const Request first = line_request(bench, first_op, home, bench.model().get(home));
            LineData after = bench.model().get(target);
            if (target == home) apply_to(first, after);
            Request second = line_request(bench, second_op, target, after);
            if (second_op == kCas) second.cas_expect = after.word(second.cas_word);
            requests.emplace_back(client, first);
            for (unsigned index = 1; index < gap; ++index) {
              requests.emplace_back(client, make(kRead, filler(home, target)));
            }
            requests.emplace_back(client, second);
            runner.run(requests, true,
                       std::string(op_name(first_op)) + " then " + op_name(second_op) + ", " + relations[relation] +
                           ", " + std::to_string(gap) + " apart");
          }
        }
      }
    }

    // Random streams from one client over lines that share banks, then from
    // three clients at once
    for (unsigned round = 0; round < 80; ++round) {
      const bool one_client = round < 50;
      const unsigned length = 8 + static_cast<unsigned>(bench.random() % 24);
      std::vector<std::pair<unsigned, Request>> requests;
      std::map<uint64_t, LineData> values;
      for (unsigned index = 0; index < length; ++index) {
        const uint64_t line = bench.chance(0.6) ? targets[bench.random() % 4] : lines[bench.random() % lines.size()];
        if (!values.count(line)) values[line] = bench.model().get(line);
        const Request request = line_request(bench, ops[bench.random() % 4], line, values[line]);
        apply_to(request, values[line]);
        const unsigned client = one_client ? round % kClients : static_cast<unsigned>(index % 3) * 2;
        requests.emplace_back(client, request);
      }
      runner.run(requests, one_client,
                 std::string(one_client ? "stream from one client" : "stream from three clients") + ", round " +
                     std::to_string(round));
    }

    // An isolated read miss answers in n + 96 at a fixed 80-cycle read latency
    bench.drain();
    const size_t before = bench.accepted.size();
    bench.push(2, make(kRead, line_in_set(77, 900)));
    bench.drain();
    const Pending* miss = accepted_of(bench, before, line_in_set(77, 900), kRead);
    const Response* answer = miss ? response_of(bench, *miss) : nullptr;
    if (!answer) {
      bench.fail("isolated read miss not answered");
    } else {
      bench.check(answer->cycle - miss->accept_cycle == 96, "isolated read miss answered after " +
                                                                std::to_string(answer->cycle - miss->accept_cycle) +
                                                                " cycles, expected 96");
    }
    std::printf("  %llu scripts, %llu requests stalled\n", static_cast<unsigned long long>(runner.scripts),
                static_cast<unsigned long long>(runner.stalled));
    bench.check(runner.stalled > 200, "few requests stalled");
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Misses and full-line writes into one empty set in consecutive cycles:
// each takes the first way that is neither valid nor pending, a request
// right behind a new line finds it through the tag written just ahead, and
// no line ends up in two ways
int test_hz_alloc(const TestArgs& args) {
  Bench bench("cache_hz_alloc", options_for(1, fixed_dram(30, 20)), args.argc, args.argv);
  try {
    Watch watch(bench);
    struct Item {
      Op op;
      unsigned index;  // line of the set, by first use
    };
    const std::vector<std::vector<Item>> patterns = {
        {{kWriteFull, 0}, {kWriteFull, 1}, {kWriteFull, 2}, {kWriteFull, 3}},
        {{kRead, 0}, {kRead, 1}, {kRead, 2}, {kRead, 3}},
        {{kRead, 0}, {kWriteFull, 1}, {kWriteMask, 2}, {kCas, 3}, {kWriteFull, 4}},
        {{kWriteFull, 0}, {kRead, 0}, {kWriteFull, 1}},
        {{kWriteFull, 0}, {kWriteMask, 0}, {kRead, 1}},
        {{kWriteFull, 0}, {kCas, 0}, {kCas, 0}},
        {{kWriteFull, 0}, {kWriteFull, 0}, {kRead, 0}},
        {{kRead, 0}, {kWriteFull, 0}, {kRead, 1}},
        {{kRead, 0}, {kWriteMask, 0}, {kWriteFull, 1}},
        {{kCas, 0}, {kCas, 0}, {kRead, 0}},
        {{kWriteMask, 0}, {kRead, 0}, {kWriteFull, 1}, {kRead, 1}},
        {{kWriteFull, 0}, {kWriteFull, 1}, {kRead, 0}, {kRead, 1}, {kWriteFull, 2}, {kCas, 2}},
    };
    const uint64_t filler = line_in_set(400, 5);
    bench.push(0, make(kRead, filler));
    bench.drain();

    unsigned round = 0;
    std::set<uint64_t> gaps_seen;
    for (unsigned gap = 1; gap <= 3; ++gap) {
      for (const auto& pattern : patterns) {
        const unsigned set = 1 + round++;
        const uint64_t tag_base = 2000 + 16 * round;
        const unsigned client = round % kClients;
        const size_t first_accept = bench.accepted.size();
        const uint64_t pushed = bench.now();
        std::map<uint64_t, LineData> values;
        std::vector<uint64_t> order;
        std::map<uint64_t, Op> first_op;
        for (size_t position = 0; position < pattern.size(); ++position) {
          const uint64_t line = line_in_set(set, tag_base + pattern[position].index);
          if (!values.count(line)) {
            values[line] = bench.model().get(line);
            order.push_back(line);
            first_op[line] = pattern[position].op;
          }
          Request request = line_request(bench, pattern[position].op, line, values[line]);
          if (request.op == kCas) request.cas_expect = values[line].word(request.cas_word);
          apply_to(request, values[line]);
          if (position > 0) {
            for (unsigned index = 1; index < gap; ++index) bench.push(client, make(kRead, filler));
          }
          bench.push(client, request);
        }
        bench.drain();

        const std::string what = "set " + std::to_string(set) + ", pattern of " + std::to_string(pattern.size()) +
                                 " requests " + std::to_string(gap) + " apart";
        std::vector<uint64_t> accepts;
        for (size_t index = first_accept; index < bench.accepted.size(); ++index) {
          if (bench.accepted[index].request.line != filler) accepts.push_back(bench.accepted[index].accept_cycle);
        }
        for (size_t index = 1; index < accepts.size(); ++index) gaps_seen.insert(accepts[index] - accepts[index - 1]);

        // Ways in order of first use, one copy each, and a fill only for a
        // line first asked for by a request that reads it
        for (size_t index = 0; index < order.size(); ++index) {
          const std::vector<unsigned> ways = ways_holding(order[index]);
          bench.check(ways.size() == 1, what + ": line " + hex(order[index]) + " in " + std::to_string(ways.size()) +
                                            " ways");
          if (ways.size() == 1) {
            bench.check(ways[0] == index, what + ": line " + hex(order[index]) + " in way " +
                                              std::to_string(ways[0]) + ", expected " + std::to_string(index));
          }
          const size_t fills = watch.reads_of_since(order[index], pushed);
          const size_t expected = first_op[order[index]] == kWriteFull ? 0 : 1;
          bench.check(fills == expected, what + ": line " + hex(order[index]) + " fetched " + std::to_string(fills) +
                                             " times, expected " + std::to_string(expected));
        }
        for (uint64_t line : order) bench.push((client + 1) % kClients, make(kRead, line));
        bench.drain();
      }
    }
    for (uint64_t gap = 1; gap <= 3; ++gap) {
      bench.check(gaps_seen.count(gap) != 0, "no two requests of a pattern accepted " + std::to_string(gap) + " apart");
    }
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A miss evicts the least recently used line of a full set while the next
// requests to that line are one to six cycles behind it. A dirty victim sits
// in the write-back buffer for 300 cycles and must be served from there.
int test_hz_evict(const TestArgs& args) {
  Bench bench("cache_hz_evict", options_for(1, fixed_dram(40, 300)), args.argc, args.argv);
  try {
    Watch watch(bench);
    const uint64_t filler = line_in_set(450, 9);
    bench.push(0, make(kRead, filler));
    bench.drain();
    const Op ops[4] = {kRead, kWriteMask, kWriteFull, kCas};
    unsigned round = 0;
    for (unsigned variant = 0; variant < 4; ++variant) {
      const bool behind_stall = variant >= 2;
      const bool dirty = variant % 2 == 1;
      for (const Op op : ops) {
        for (unsigned gap = 1; gap <= 6; ++gap) {
          const unsigned set = 2 + round * 5 % 480;
          const uint64_t tag_base = 3000 + 20 * round;
          const unsigned client = round % kClients;
          ++round;

          // Eight lines in ways 0 to 7, touched in order, so way 0 is the
          // pseudo-LRU victim
          std::vector<uint64_t> resident;
          for (unsigned way = 0; way < kWays; ++way) {
            resident.push_back(line_in_set(set, tag_base + way));
            if (dirty) {
              bench.push(client, write_full(resident.back(), bench.random_line()));
            } else {
              bench.preload(resident.back(), bench.random_line());
              bench.push(client, make(kRead, resident.back()));
            }
            bench.drain();
          }
          for (uint64_t line : resident) bench.push(client, make(kRead, line));
          bench.drain();

          const uint64_t victim = resident[0];
          const uint64_t incoming = line_in_set(set, tag_base + 10);
          // A read waiting in S2 behind a masked write of its line keeps
          // the miss and the requests after it in S1
          const uint64_t pushed = bench.now();
          const size_t first_accept = bench.accepted.size();
          if (behind_stall) {
            bench.push(client, write_mask(filler, 0xff00ull, bench.random_line()));
            bench.push(client, make(kRead, filler));
          }
          bench.push(client, make(kRead, incoming));
          for (unsigned index = 1; index < gap; ++index) bench.push(client, make(kRead, filler));
          Request request = line_request(bench, op, victim, bench.model().get(victim));
          bench.push(client, request);
          bench.drain();

          const std::string what = std::string(dirty ? "dirty" : "clean") + " victim " + hex(victim) + ", " +
                                   op_name(op) + " of it " + std::to_string(gap) + " behind the miss" +
                                   (behind_stall ? " behind a stall" : "");
          const Pending* miss = accepted_of(bench, first_accept, incoming, kRead);
          const Pending* follower = accepted_of(bench, first_accept, victim, op);
          if (miss && follower && !behind_stall) {
            bench.check(follower->accept_cycle - miss->accept_cycle == gap,
                        what + ": accepted " + std::to_string(follower->accept_cycle - miss->accept_cycle) + " apart");
          }
          const std::vector<unsigned> incoming_ways = ways_holding(incoming);
          bench.check(incoming_ways.size() == 1 && incoming_ways[0] == 0, what + ": miss not installed in way 0 alone");
          bench.check(ways_holding(victim).size() == 1, what + ": victim not back in exactly one way");
          const size_t fills = watch.reads_of_since(victim, pushed);
          const size_t expected = dirty || op == kWriteFull ? 0 : 1;
          bench.check(fills == expected, what + ": victim fetched " + std::to_string(fills) + " times, expected " +
                                             std::to_string(expected));
          if (dirty) {
            bench.check(!watch.writes_of(victim).empty(), what + ": no write-back of the victim");
          }
          bench.push((client + 1) % kClients, make(kRead, victim));
          bench.drain();
        }
      }
    }
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Single- and double-bit errors on a line that the next requests touch one
// to five cycles later, and on a dirty victim
int test_hz_ecc(const TestArgs& args) {
  Bench bench("cache_hz_ecc", options_for(1, fixed_dram(20, 20)), args.argc, args.argv);
  try {
    Watch watch(bench);
    ScriptRunner runner(bench, watch);
    const Op ops[4] = {kRead, kWriteMask, kWriteFull, kCas};
    const Op first_ops[3] = {kRead, kWriteMask, kCas};

    // Lines after an invalidate-all: the target in way 0 of set 10, a line
    // of its set in way 1, one of its bank in set 11, a filler in set 300
    const uint64_t home = line_in_set(10, 40);
    const uint64_t same_set = line_in_set(10, 41);
    const uint64_t same_bank = line_in_set(11, 42);
    const uint64_t filler = line_in_set(300, 43);
    auto layout = [&](bool dirty) {
      bench.drain();
      bench.push(3, make(kInvalAll, 0));
      bench.drain();
      runner.banks.clear();
      if (dirty) {
        if (!place_lines(bench, runner, {home, same_set, same_bank, filler}, 0)) throw BenchAbort();
        return;
      }
      for (uint64_t line : {home, same_set, same_bank, filler}) {
        bench.preload(line, bench.random_line());
        bench.push(0, make(kRead, line));
        bench.drain();
      }
      runner.banks[home] = 0;
      runner.banks[same_set] = 2;
      runner.banks[same_bank] = 0;
      runner.banks[filler] = 1;
      for (uint64_t line : {home, same_set, same_bank, filler}) {
        bench.check(ways_holding(line).size() == 1 && bank_of(line, ways_holding(line)[0]) == runner.banks[line],
                    "line " + hex(line) + " not in the way of its order");
      }
    };
    auto flip = [&](uint64_t line, unsigned bit) {
      bench.check(bench.flip(line, bit), "line " + hex(line) + " not cached for injection");
    };

    // Double-bit errors. A request that reads the line in place less than
    // three cycles behind a read that found the error answers CacheErrEcc
    // too; later ones fetch DRAM's copy, and a full-line write replaces it.
    unsigned round = 0;
    uint64_t strict_errors = 0;
    const char* const target_names[4] = {"same line", "same bank", "same set", "new line of the set"};
    for (const Op first_op : first_ops) {
      for (const Op second_op : ops) {
        for (unsigned target_index = 0; target_index < 4; ++target_index) {
          for (unsigned gap = 1; gap <= 5; ++gap) {
            const bool dirty = round++ % 2;
            layout(dirty);
            const uint64_t target_lines[4] = {home, same_bank, same_set, line_in_set(10, 50 + round)};
            const uint64_t target = target_lines[target_index];
            const unsigned first_bit = static_cast<unsigned>(bench.random() % kStoredBits);
            const unsigned second_bit =
                (first_bit + 1 + static_cast<unsigned>(bench.random() % (kStoredBits - 1))) % kStoredBits;
            flip(home, first_bit);
            flip(home, second_bit);
            bench.poison(home);

            const EventCounts before = bench.events();
            const size_t first_accept = bench.accepted.size();
            const size_t first_response = bench.responses.size();
            const uint64_t pushed = bench.now();
            const unsigned client = round % kClients;
            bench.push(client, line_request(bench, first_op, home, bench.model().get(home)));
            for (unsigned index = 1; index < gap; ++index) bench.push(client, make(kRead, filler));
            const Request second = line_request(bench, second_op, target, bench.model().get(target));
            bench.push(client, second);
            bench.drain();
            bench.push((client + 1) % kClients, make(kRead, home));
            bench.drain();

            const std::string what = std::string("double error in a ") + (dirty ? "dirty" : "clean") + " line, " +
                                     op_name(first_op) + " then " + op_name(second_op) + " of the " +
                                     target_names[target_index] +
                                     " " + std::to_string(gap) + " behind";
            const Pending* first = accepted_of(bench, first_accept, home, first_op);
            const Pending* later = accepted_of(bench, first_accept + (target == home ? 1 : 0), target, second_op);
            const Response* first_answer = first ? response_of(bench, *first) : nullptr;
            const Response* later_answer = later ? response_of(bench, *later) : nullptr;
            if (!first_answer || !later_answer) {
              bench.fail(what + ": request not answered");
              continue;
            }
            const uint64_t apart = later->accept_cycle - first->accept_cycle;
            bench.check(first_answer->status == kErrEcc, what + ": first request answered " +
                                                              std::to_string(first_answer->status));
            if (target == home && first_op == kRead && reads_line(second_op) && apart < 3) {
              ++strict_errors;
              bench.check(later_answer->status == kErrEcc, what + ": second request, " + std::to_string(apart) +
                                                               " cycles behind, answered " +
                                                               std::to_string(later_answer->status));
            }
            uint64_t ecc_errors = 0;
            for (size_t index = first_response; index < bench.responses.size(); ++index) {
              ecc_errors += bench.responses[index].status == kErrEcc;
            }
            const EventCounts& after = bench.events();
            bench.check(after.ecc_uncorrected - before.ecc_uncorrected == ecc_errors,
                        what + ": ecc_uncorrected " + std::to_string(after.ecc_uncorrected - before.ecc_uncorrected) +
                            " for " + std::to_string(ecc_errors) + " CacheErrEcc responses");
            bench.check(after.dirty_loss - before.dirty_loss == (dirty ? 1u : 0u),
                        what + ": dirty_loss " + std::to_string(after.dirty_loss - before.dirty_loss));
            bench.check(after.ecc_corrected == before.ecc_corrected, what + ": ecc_corrected raised");
            const size_t fills = watch.reads_of_since(home, pushed);
            const size_t expected = target == home && second_op == kWriteFull ? 0 : 1;
            bench.check(fills == expected, what + ": line fetched " + std::to_string(fills) + " times, expected " +
                                               std::to_string(expected));
            bench.check(ways_holding(home).size() == 1, what + ": line not in exactly one way afterwards");

            // A miss into the set at least three cycles behind sees the
            // invalidated way 0 as the first free one
            if (target_index == 3) {
              const std::vector<unsigned> ways = ways_holding(target);
              bench.check(ways.size() == 1, what + ": new line in " + std::to_string(ways.size()) + " ways");
              if (apart >= 3 && ways.size() == 1) {
                bench.check(ways[0] == 0, what + ": new line " + std::to_string(apart) + " cycles behind in way " +
                                              std::to_string(ways[0]) + ", expected the invalidated way 0");
              }
            }
          }
        }
      }
    }
    bench.check(strict_errors >= 6, "few reads less than three cycles behind an uncorrectable read");

    // Single-bit errors: every read that sees the bits corrects them, and the
    // corrected line goes back unless S3 reads its bank in that cycle
    layout(true);
    std::set<uint64_t> errors_left;
    for (const Op first_op : first_ops) {
      for (const Op second_op : ops) {
        for (unsigned target_index = 0; target_index < 2; ++target_index) {
          for (unsigned gap = 1; gap <= 4; ++gap) {
            for (unsigned check_bit = 0; check_bit < 2; ++check_bit) {
              if (!errors_left.empty()) {
                runner.run({{0, make(kRead, home)}}, true, "read that clears a corrected error", errors_left, nullptr,
                           &errors_left);
              }
              const unsigned bit = check_bit ? kLineBytes * 8 + static_cast<unsigned>(bench.random() % 11)
                                             : static_cast<unsigned>(bench.random() % (kLineBytes * 8));
              flip(home, bit);
              const uint64_t target = target_index == 0 ? home : same_bank;
              const unsigned client = static_cast<unsigned>(bench.random() % kClients);
              std::vector<std::pair<unsigned, Request>> requests;
              requests.emplace_back(client, line_request(bench, first_op, home, bench.model().get(home)));
              for (unsigned index = 1; index < gap; ++index) requests.emplace_back(client, make(kRead, filler));
              requests.emplace_back(client, line_request(bench, second_op, target, bench.model().get(target)));
              requests.emplace_back(client, make(kRead, home));
              requests.emplace_back(client, make(kRead, home));
              runner.run(requests, true,
                         std::string("single error at bit ") + std::to_string(bit) + ", " + op_name(first_op) +
                             " then " + op_name(second_op) + (target_index ? " of the same bank " : " of the line ") +
                             std::to_string(gap) + " behind, then two reads",
                         {home}, nullptr, &errors_left);
            }
          }
        }
      }
    }
    bench.check(runner.stalled > 0, "no request stalled behind an error");

    // Stream of reads over a line with a single-bit error: every read one or
    // two behind another still sees the error
    for (unsigned length = 2; length <= 6; ++length) {
      if (!errors_left.empty()) {
        runner.run({{0, make(kRead, home)}}, true, "read that clears a corrected error", errors_left, nullptr,
                   &errors_left);
      }
      flip(home, static_cast<unsigned>(bench.random() % kStoredBits));
      std::vector<std::pair<unsigned, Request>> requests;
      for (unsigned index = 0; index < length; ++index) requests.emplace_back(4, make(kRead, home));
      runner.run(requests, true, std::to_string(length) + " reads of a line with a single error", {home}, nullptr,
                 &errors_left);
    }

    // A dirty victim with a double-bit error is dropped without a write-back.
    // A request for it at least three cycles behind the miss finds DRAM's
    // copy; one closer may also answer CacheErrEcc.
    for (const Op op : ops) {
      for (unsigned gap = 1; gap <= 5; ++gap) {
        bench.drain();
        bench.push(3, make(kInvalAll, 0));
        bench.drain();
        const unsigned set = 200;
        std::vector<uint64_t> resident;
        for (unsigned way = 0; way < kWays; ++way) {
          resident.push_back(line_in_set(set, 60 + way));
          bench.push(1, write_full(resident.back(), bench.random_line()));
          bench.drain();
        }
        for (uint64_t line : resident) bench.push(1, make(kRead, line));
        bench.push(1, make(kRead, filler));
        bench.drain();
        const uint64_t victim = resident[0];
        flip(victim, 3);
        flip(victim, 400);
        const uint64_t incoming = line_in_set(set, 90);
        const EventCounts before = bench.events();
        const size_t first_accept = bench.accepted.size();
        const uint64_t pushed = bench.now();
        bench.model().revert(victim);
        bench.allow_ecc_error(victim, pushed + 4);
        bench.push(2, make(kRead, incoming));
        for (unsigned index = 1; index < gap; ++index) bench.push(2, make(kRead, filler));
        bench.push(2, line_request(bench, op, victim, bench.model().get(victim)));
        bench.drain();
        bench.allow_ecc_error(victim, 0);
        const std::string what = std::string("corrupt dirty victim, ") + op_name(op) + " of it " +
                                 std::to_string(gap) + " behind the miss";
        const Pending* miss = accepted_of(bench, first_accept, incoming, kRead);
        const Pending* follower = accepted_of(bench, first_accept, victim, op);
        const Response* answer = follower ? response_of(bench, *follower) : nullptr;
        if (!miss || !answer) {
          bench.fail(what + ": request not answered");
          continue;
        }
        if (follower->accept_cycle - miss->accept_cycle >= 3) {
          bench.check(answer->status == kOk, what + ": answered " + std::to_string(answer->status));
        }
        bench.check(watch.writes_of(victim).empty(), what + ": corrupt victim written back");
        const EventCounts& after = bench.events();
        bench.check(after.dirty_loss - before.dirty_loss == 1,
                    what + ": dirty_loss " + std::to_string(after.dirty_loss - before.dirty_loss));
        const uint64_t found = after.ecc_uncorrected - before.ecc_uncorrected;
        bench.check(found == 1 + (answer->status == kErrEcc ? 1u : 0u),
                    what + ": ecc_uncorrected " + std::to_string(found));
        if (answer->status == kOk && op != kWriteFull) {
          bench.check(watch.reads_of_since(victim, pushed) == 1, what + ": DRAM's copy not fetched once");
        }
        bench.push(0, make(kRead, victim));
        bench.drain();
      }
    }
    // A double-bit error that appears while parked reads are replayed: once
    // a replay has found it, every later one answers CacheErrEcc, and the
    // next read fetches DRAM's copy. The flip waits eight cycles after the
    // fill response, so that the install has written the bank.
    unsigned cut = 0;
    unsigned untouched = 0;
    for (unsigned delay = 8; delay <= 30; ++delay) {
      bench.drain();
      const uint64_t line = line_in_set(150 + delay, 77);
      const size_t first_accept = bench.accepted.size();
      const size_t fills = watch.fill_responses().size();
      for (unsigned index = 0; index < 20; ++index) bench.push(index % kClients, make(kRead, line));
      if (!bench.run_until([&] { return watch.fill_responses().size() > fills; }, 500)) continue;
      const uint64_t fill = watch.fill_responses().back();
      while (bench.now() < fill + delay) bench.cycle();
      const uint64_t flipped = bench.now();
      flip(line, 17);
      flip(line, 290);

      // Replays that read the line before the flip still answer OK, so the
      // line is not marked poisoned until they are done
      bench.allow_ecc_error(line, flipped);
      bench.drain();
      bench.allow_ecc_error(line, 0);

      const std::string what = "double error " + std::to_string(delay) + " cycles after the fill of " + hex(line);
      unsigned errors = 0;
      unsigned late = 0;
      for (size_t index = first_accept; index < bench.accepted.size(); ++index) {
        const Pending& pending = bench.accepted[index];
        const Response* response = response_of(bench, pending);
        if (!response || pending.request.line != line) continue;
        if (pending.accept_cycle >= flipped) ++late;
        if (response->status == kErrEcc) {
          ++errors;
        } else if (errors != 0 && pending.accept_cycle < flipped) {
          bench.fail(what + ": replay answered " + std::to_string(response->status) + " after one found the error");
        }
      }
      bench.check(late == 0, what + ": " + std::to_string(late) + " reads accepted after the flip");
      if (errors == 0) {
        ++untouched;
      } else {
        ++cut;
      }
      const uint64_t before_read = bench.now();
      if (errors == 0) bench.poison(line);
      bench.push(0, make(kRead, line));
      bench.drain();
      if (errors != 0) {
        bench.check(watch.reads_of_since(line, before_read) == 1, what + ": DRAM's copy not fetched after the error");
      }
    }
    std::printf("  %u of %u rounds with parked replays cut by a double-bit error\n", cut, cut + untouched);
    bench.check(cut >= 4 && untouched >= 1, std::to_string(cut) + " rounds with replays cut by the error and " +
                                                std::to_string(untouched) + " with none");
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A fill arrives while requests to its line are accepted in every cycle
// around it. Requests accepted before the install park and replay, later
// ones hit, and the line is fetched once and held in one way. The clock stays
// on from the fill until the last parked request has answered.
int test_hz_fill(const TestArgs& args) {
  Bench bench("cache_hz_fill", options_for(1, fixed_dram(60, 20)), args.argc, args.argv);
  try {
    Watch watch(bench);
    const Op first_ops[3] = {kRead, kWriteMask, kCas};
    const Op ops[4] = {kRead, kWriteMask, kWriteFull, kCas};

    // Calibration: acceptance of a miss to its last read beat
    uint64_t lead = 0;
    {
      const uint64_t line = line_in_set(3, 7000);
      const size_t first_accept = bench.accepted.size();
      const size_t lasts = watch.read_lasts().size();
      bench.push(0, make(kRead, line));
      bench.drain();
      const Pending* miss = accepted_of(bench, first_accept, line, kRead);
      if (!miss || watch.read_lasts().size() != lasts + 1) {
        bench.fail("calibration miss not seen on AXI");
        throw BenchAbort();
      }
      lead = watch.read_lasts().back() - miss->accept_cycle;
    }

    std::set<int> deltas;
    unsigned round = 0;
    for (int offset = -8; offset <= 10; ++offset) {
      for (const Op first_op : first_ops) {
        for (const Op second_op : ops) {
          const unsigned set = 4 + round % 500;
          const uint64_t line = line_in_set(set, 8000 + round);
          ++round;
          bench.drain();
          const size_t first_accept = bench.accepted.size();
          const size_t fills_before = watch.fill_responses().size();
          const uint64_t start = bench.now();
          bench.push(0, line_request(bench, first_op, line, bench.model().get(line)));
          const uint64_t target = start + lead + static_cast<uint64_t>(static_cast<int64_t>(offset));
          while (bench.now() < target) bench.cycle();
          bench.push(1, line_request(bench, second_op, line, bench.model().get(line)));
          bench.push(2, line_request(bench, ops[round % 4], line, bench.model().get(line)));
          bench.drain();

          const std::string what = std::string(op_name(first_op)) + " miss, " + op_name(second_op) + " " +
                                   std::to_string(offset) + " cycles from its last read beat";
          const Pending* second = accepted_of(bench, first_accept + 1, line, second_op);
          if (!second || watch.read_lasts().empty() || watch.fill_responses().size() != fills_before + 1) {
            bench.fail(what + ": request, read beat or fill missing");
            continue;
          }
          deltas.insert(static_cast<int>(second->accept_cycle) - static_cast<int>(watch.read_lasts().back()));
          bench.check(watch.reads_of_since(line, start) == 1, what + ": line fetched " +
                                                                  std::to_string(watch.reads_of_since(line, start)) +
                                                                  " times");
          bench.check(ways_holding(line).size() == 1, what + ": line not in exactly one way");

          // Parked requests: accepted no later than the fill response
          const uint64_t fill = watch.fill_responses().back();
          uint64_t last_parked = 0;
          for (size_t index = first_accept; index < bench.accepted.size(); ++index) {
            const Pending& pending = bench.accepted[index];
            if (pending.request.line != line || pending.accept_cycle > fill) continue;
            const Response* response = response_of(bench, pending);
            if (response) last_parked = std::max(last_parked, response->cycle);
          }
          for (uint64_t cycle = fill + 1; cycle <= last_parked; ++cycle) {
            if (!watch.enable_at(cycle)) {
              bench.fail(what + ": clk_en_o low in cycle " + std::to_string(cycle) + " between the fill at " +
                         std::to_string(fill) + " and the last parked response at " + std::to_string(last_parked));
              break;
            }
          }
        }
      }
    }
    // Installs and replays take S0 ahead of clients, so a few cycles after
    // the fill cannot be reached
    for (int delta = -6; delta <= 2; ++delta) {
      bench.check(deltas.count(delta) != 0, "no request accepted " + std::to_string(delta) +
                                                " cycles from the last read beat of its line");
    }
    const auto after_fill = std::count_if(deltas.begin(), deltas.end(), [](int delta) { return delta > 2; });
    bench.check(after_fill >= 4, "few requests accepted while the fill was installed and replayed");
    std::string seen;
    for (int delta : deltas) seen += " " + std::to_string(delta);
    std::printf("  %u rounds, miss to last read beat %llu cycles, requests accepted at%s\n", round,
                static_cast<unsigned long long>(lead), seen.c_str());
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Flush-all and invalidate-all between writes and reads of one line, from one
// client back to back and from several clients in one cycle. When a flush
// answers CacheOk, DRAM holds every write answered before it.
int test_hz_barrier(const TestArgs& args) {
  AxiDram::Config dram = fixed_dram(25, 25);
  dram.ar_ready = dram.aw_ready = dram.w_ready = 0.8;
  dram.r_valid = dram.b_valid = 0.8;
  Bench bench("cache_hz_barrier", options_for(1, dram), args.argc, args.argv);
  try {
    Watch watch(bench);
    uint64_t flushes = 0;
    uint64_t failed_flushes = 0;
    uint64_t stale = 0;
    size_t accepts_seen = 0;
    size_t responses_seen = 0;
    std::set<std::pair<unsigned, unsigned>> open_flushes;  // client and id
    watch.extra = [&] {
      for (; accepts_seen < bench.accepted.size(); ++accepts_seen) {
        const Pending& pending = bench.accepted[accepts_seen];
        if (pending.request.op == kFlushAll) open_flushes.insert({pending.client, pending.id});
      }
      for (; responses_seen < bench.responses.size(); ++responses_seen) {
        const Response& response = bench.responses[responses_seen];
        if (!open_flushes.erase({response.client, response.id})) continue;
        ++flushes;
        if (response.status != kOk) {
          ++failed_flushes;
          continue;
        }
        for (const auto& entry : bench.model().lines()) {
          LineData stored;
          bench.dram().read_bytes(entry.first * kLineBytes, stored.bytes.data(), kLineBytes);
          stale += stored != entry.second;
        }
      }
    };

    std::vector<uint64_t> lines;
    for (unsigned index = 0; index < 12; ++index) lines.push_back(line_in_set(index % 3 * 90, 300 + index));
    for (unsigned index = 0; index < 12; ++index) lines.push_back(line_in_set(7, 400 + index));
    const Op ops[4] = {kRead, kWriteMask, kWriteFull, kCas};

    // The last 60 rounds with 5% of the write-backs refused
    for (unsigned round = 0; round < 210; ++round) {
      if (round == 150) bench.dram().config().write_error = 0.05;
      const uint64_t line = lines[bench.random() % lines.size()];
      const Op barrier = round % 3 == 2 ? kInvalAll : kFlushAll;
      std::map<uint64_t, LineData> values;
      values[line] = bench.model().get(line);
      auto next = [&](uint64_t target) {
        if (!values.count(target)) values[target] = bench.model().get(target);
        Request request = line_request(bench, ops[bench.random() % 4], target, values[target]);
        apply_to(request, values[target]);
        return request;
      };
      if (round % 2 == 0) {
        // One client: writes, the barrier, then reads and writes of the line
        const unsigned client = round / 2 % kClients;
        const unsigned before = 1 + static_cast<unsigned>(bench.random() % 3);
        for (unsigned index = 0; index < before; ++index) {
          bench.push(client, next(index == 0 ? lines[bench.random() % lines.size()] : line));
        }
        bench.push(client, make(barrier, 0));
        if (barrier == kInvalAll) values.clear();
        for (unsigned index = 0; index < 2; ++index) {
          if (!values.count(line)) values[line] = bench.model().get(line);
          bench.push(client, next(line));
        }
      } else {
        // Every client in the same cycle, one of them with the barrier
        const unsigned barrier_client = static_cast<unsigned>(bench.random() % kClients);
        for (unsigned client = 0; client < kClients; ++client) {
          if (client == barrier_client) {
            bench.push(client, make(barrier, 0));
          } else {
            const uint64_t target = bench.chance(0.6) ? line : lines[bench.random() % lines.size()];
            bench.push(client, line_request(bench, ops[bench.random() % 4], target, bench.model().get(target)));
          }
        }
      }
      bench.run(bench.random() % 12);
      if (round % 10 == 9) bench.drain();
    }
    bench.drain();
    bench.dram().config().write_error = 0.0;
    std::printf("  %llu flushes answered, %llu of them CacheErrAxi\n", static_cast<unsigned long long>(flushes),
                static_cast<unsigned long long>(failed_flushes));
    bench.check(flushes > 40 && failed_flushes > 0, "few flushes answered, or none failed");
    bench.check(stale == 0, std::to_string(stale) + " lines of DRAM behind the model when a flush answered");
    watch.extra = nullptr;
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// A refused write-back: requests to the evicted line in every cycle around
// the error response find it in its slot or in the way it went back to, and
// never in DRAM. Then a failed slot sent again because no slot is free,
// while a request takes its line back.
int test_hz_wb_fail(const TestArgs& args) {
  Bench bench("cache_hz_wb_fail", options_for(1, fixed_dram(30, 40)), args.argc, args.argv);
  try {
    Watch watch(bench);
    const Op ops[4] = {kRead, kWriteMask, kWriteFull, kCas};
    const uint64_t loss_before = bench.events().dirty_loss;

    // Eight lines, the first dirty and the victim of the next miss, the
    // next clean ones as many as asked
    auto dirty_set = [&](unsigned set, uint64_t tag_base, unsigned clean) {
      std::vector<uint64_t> lines;
      for (unsigned way = 0; way < kWays; ++way) {
        lines.push_back(line_in_set(set, tag_base + way));
        if (way > 0 && way <= clean) {
          bench.preload(lines.back(), bench.random_line());
          bench.push(0, make(kRead, lines.back()));
        } else {
          bench.push(0, write_full(lines.back(), bench.random_line()));
        }
        bench.drain();
      }
      for (uint64_t line : lines) bench.push(0, make(kRead, line));
      bench.drain();
      return lines;
    };

    std::set<int> deltas;
    unsigned round = 0;
    for (int offset = -12; offset <= 10; ++offset) {
      for (const Op op : ops) {
        const unsigned set = 5 + round;
        const uint64_t tag_base = 9000 + 20 * round;
        ++round;
        const std::vector<uint64_t> resident = dirty_set(set, tag_base, 0);
        const uint64_t victim = resident[0];
        bench.dram().inject_error(victim * kLineBytes, AxiDram::kSlvErr, AxiDram::kWrite, 1);
        const uint64_t pushed = bench.now();
        const size_t first_accept = bench.accepted.size();
        bench.push(1, make(kRead, line_in_set(set, tag_base + 10)));
        if (!bench.run_until([&] { return !watch.writes_of(victim).empty(); }, 500)) continue;
        const uint64_t target = watch.writes_of(victim).front().aw + static_cast<uint64_t>(40 + offset);
        while (bench.now() < target) bench.cycle();
        bench.push(2 + round % 4, line_request(bench, op, victim, bench.model().get(victim)));
        bench.drain();

        const std::string what = std::string(op_name(op)) + " of a line whose write-back fails, " +
                                 std::to_string(offset) + " cycles from the expected error response";
        const std::vector<Watch::Write> writes = watch.writes_of(victim);
        const Pending* request = accepted_of(bench, first_accept, victim, op);
        if (!request || writes.empty() || writes.front().b == 0) {
          bench.fail(what + ": request or write response missing");
          continue;
        }
        bench.check(writes.front().resp != 0, what + ": write-back not refused");
        deltas.insert(static_cast<int>(request->accept_cycle) - static_cast<int>(writes.front().b));
        bench.check(watch.reads_of_since(victim, pushed) == 0, what + ": line fetched from DRAM");
        bench.check(writes.size() == 1, what + ": line written " + std::to_string(writes.size()) + " times");
        bench.check(ways_holding(victim).size() == 1, what + ": line not in exactly one way");
        bench.push(0, make(kRead, victim));
        bench.drain();
      }
    }
    for (int delta = -6; delta <= 6; ++delta) {
      bench.check(deltas.count(delta) != 0, "no request accepted " + std::to_string(delta) +
                                                " cycles from the refused write response");
    }

    // One failed slot and seven write-backs in flight: with no slot free the
    // failed one goes out again, and a request takes its line back. A miss
    // right behind it evicts a dirty line into whichever slot comes free.
    unsigned resent = 0;
    unsigned kept = 0;
    for (unsigned offset = 0; offset < 24; ++offset) {
      bench.push(0, make(kInvalAll, 0));
      bench.drain();
      bench.dram().set_fixed_latency(30);
      bench.dram().config().write_latency_min = bench.dram().config().write_latency_max = 20;
      const std::vector<uint64_t> failing = dirty_set(100, 100 + 20 * offset, 7);
      std::vector<std::vector<uint64_t>> busy;
      for (unsigned set = 101; set < 108; ++set) busy.push_back(dirty_set(set, 100 + 20 * offset, 0));
      const uint64_t failed_line = failing[0];
      bench.dram().inject_error(failed_line * kLineBytes, AxiDram::kDecErr, AxiDram::kWrite, 1);
      bench.push(0, make(kRead, line_in_set(100, 100 + 20 * offset + 10)));
      bench.drain();
      bench.check(watch.writes_of(failed_line).size() == 1 && watch.writes_of(failed_line).back().resp != 0,
                  "failing write-back of " + hex(failed_line) + " not refused");

      bench.dram().config().write_latency_min = bench.dram().config().write_latency_max = 200;
      const uint64_t pushed = bench.now();
      for (unsigned index = 0; index < busy.size(); ++index) {
        bench.push(index % 3, make(kRead, line_in_set(101 + index, 100 + 20 * offset + 10)));
      }
      bench.run(offset);
      const Op op = ops[offset % 4];
      bench.push(4, line_request(bench, op, failed_line, bench.model().get(failed_line)));
      bench.push(3, make(kRead, line_in_set(101 + offset % 7, 100 + 20 * offset + 11)));
      bench.drain();
      const std::string what = std::string(op_name(op)) + " of a failed slot's line " + std::to_string(offset) +
                               " cycles after seven evictions";
      bench.check(watch.reads_of_since(failed_line, pushed) == 0, what + ": line fetched from DRAM");
      bench.check(ways_holding(failed_line).size() == 1, what + ": line not in exactly one way");
      const size_t writes = watch.writes_of(failed_line).size();
      bench.check(writes <= 2, what + ": line written " + std::to_string(writes) + " times");
      resent += writes == 2;
      kept += writes == 1;
      bench.push(5, make(kRead, failed_line));
      bench.drain();
      flush_and_compare(bench);
    }
    std::printf("  failed slot sent again before its line was taken back in %u of %u rounds\n", resent,
                resent + kept);
    bench.check(resent > 0 && kept > 0, "the take-back never came before, or never after, the resend");
    bench.check(bench.events().dirty_loss == loss_before, "a refused write-back raised dirty_loss");
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Write-back stall: every write refused until the eight slots hold refused
// lines. A request that takes one of those lines back into a way with a
// clean victim answers CacheOk without a fill, the stall ends, and the next
// miss that evicts a dirty line gets the freed slot.
int test_hz_wb_stall(const TestArgs& args) {
  Bench bench("cache_hz_wb_stall", options_for(1, fixed_dram(20, 20)), args.argc, args.argv);
  try {
    Watch watch(bench);
    const Op ops[4] = {kRead, kWriteMask, kWriteFull, kCas};
    const unsigned clients[4] = {kClientLookup, 1, 2, 5};
    const uint64_t loss_before = bench.events().dirty_loss;

    auto fill_set = [&](unsigned set, uint64_t tag_base, bool dirty_first_only) {
      std::vector<uint64_t> lines;
      for (unsigned way = 0; way < kWays; ++way) {
        lines.push_back(line_in_set(set, tag_base + way));
        if (dirty_first_only && way > 0) {
          bench.preload(lines.back(), bench.random_line());
          bench.push(0, make(kRead, lines.back()));
        } else {
          bench.push(0, write_full(lines.back(), bench.random_line()));
        }
        bench.drain();
      }
      for (uint64_t line : lines) bench.push(0, make(kRead, line));
      bench.drain();
      return lines;
    };

    // Eight sets whose first line is dirty and least recently used, and
    // eight sets of dirty lines for the misses that follow each take-back
    std::vector<uint64_t> refused;
    for (unsigned set = 0; set < kWbSlots; ++set) refused.push_back(fill_set(20 + set, 50, true)[0]);
    for (unsigned set = 0; set < kWbSlots; ++set) fill_set(40 + set, 60, false);

    bench.dram().config().write_error = 1.0;
    for (unsigned set = 0; set < kWbSlots; ++set) bench.push(set % 3, make(kRead, line_in_set(20 + set, 70)));
    bench.wait_responses(3000);
    bench.check(bench.run_until([&] { return bench.top().wb_stall_o != 0; }, 3000), "no write-back stall");

    const uint64_t pushed = bench.now();
    for (unsigned index = 0; index < kWbSlots; ++index) {
      const Op op = ops[index % 4];
      const unsigned client = clients[index % 4];
      const uint64_t line = refused[index];
      const std::string what = std::string(op_name(op)) + " of refused line " + hex(line) + " from client " +
                               std::to_string(client);
      bench.run(bench.random() % 30);
      const size_t first_accept = bench.accepted.size();
      bench.push(client, line_request(bench, op, line, bench.model().get(line)));
      bench.run_until(
          [&] {
            const Pending* pending = accepted_of(bench, first_accept, line, op);
            return pending && response_of(bench, *pending);
          },
          2000);
      const Pending* pending = accepted_of(bench, first_accept, line, op);
      const Response* answer = pending ? response_of(bench, *pending) : nullptr;
      if (!answer) continue;
      bench.check(answer->status == kOk, what + ": answered " + std::to_string(answer->status));

      // The slot is released when the line is back in a way, or once a
      // resend already in flight is answered
      const uint64_t answered = answer->cycle;
      bench.check(bench.run_until([&] { return bench.top().wb_stall_o == 0; }, 20 + 16),
                  what + ": wb_stall_o still high " + std::to_string(bench.now() - answered) +
                      " cycles after the response");

      // The freed slot takes the next dirty victim, and the stall is back
      // once its write is refused too
      const uint64_t miss = line_in_set(40 + index, 80);
      const size_t miss_accept = bench.accepted.size();
      bench.push(client, make(kRead, miss));
      bench.run_until(
          [&] {
            const Pending* taken = accepted_of(bench, miss_accept, miss, kRead);
            return taken && response_of(bench, *taken);
          },
          2000);
      const Pending* taken = accepted_of(bench, miss_accept, miss, kRead);
      const Response* miss_answer = taken ? response_of(bench, *taken) : nullptr;
      bench.check(miss_answer && miss_answer->status == kOk,
                  what + ": next miss evicting a dirty line not answered CacheOk");
      bench.check(bench.run_until([&] { return bench.top().wb_stall_o != 0; }, 2000),
                  what + ": stall did not come back");
    }
    for (uint64_t line : refused) {
      bench.check(watch.reads_of_since(line, pushed) == 0, "refused line " + hex(line) + " fetched from DRAM");
      bench.check(ways_holding(line).size() == 1, "refused line " + hex(line) + " not in exactly one way");
    }
    bench.dram().config().write_error = 0.0;
    bench.check(bench.run_until([&] { return bench.top().wb_stall_o == 0; }, 3000), "stall did not end");
    bench.drain();
    bench.check(bench.events().dirty_loss == loss_before, "dirty_loss raised in the stall");
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

// Work that waits only on DRAM holds with both clocks off: fills not yet
// answered, merged requests, write-backs waiting for their response, and
// requests waiting for a ready of the DRAM port. Released, everything
// completes with the clock on wherever it moves.
int test_hz_gate(const TestArgs& args) {
  Bench bench("cache_hz_gate", options_for(1, fixed_dram(40, 40)), args.argc, args.argv);
  try {
    Watch watch(bench);
    for (unsigned set = 0; set < 6; ++set) {
      for (unsigned way = 0; way < kWays; ++way) {
        bench.push(way % kClients, write_full(line_in_set(60 + set, 10 + way), bench.random_line()));
      }
    }
    bench.drain();

    struct Hold {
      const char* name;
      std::function<void(AxiDram::Config&, bool)> set;
    };
    const Hold holds[] = {
        {"read data and write responses held",
         [](AxiDram::Config& config, bool held) { config.r_valid = config.b_valid = held ? 0.0 : 1.0; }},
        {"read and write addresses not taken",
         [](AxiDram::Config& config, bool held) { config.ar_ready = config.aw_ready = held ? 0.0 : 1.0; }},
        {"write data not taken", [](AxiDram::Config& config, bool held) { config.w_ready = held ? 0.0 : 1.0; }},
    };
    unsigned round = 0;
    for (const Hold& hold : holds) {
      for (unsigned repeat = 0; repeat < 2; ++repeat) {
        ++round;
        hold.set(bench.dram().config(), true);
        for (unsigned index = 0; index < 10; ++index) {
          const uint64_t line = line_in_set(100 + index + 16 * round, 20 + round);
          bench.push(index % kClients, make(kRead, line));
          bench.push((index + 1) % kClients, write_mask(line, 0xf0ull << index, bench.random_line()));
        }
        for (unsigned set = 0; set < 6; ++set) {
          bench.push(set % kClients, write_full(line_in_set(60 + set, 30 + round), bench.random_line()));
        }
        bench.run(150);
        uint64_t cache_on = 0;
        uint64_t master_on = 0;
        for (unsigned count = 0; count < 200; ++count) {
          bench.cycle();
          cache_on += bench.top().cache_clk_en_o;
          master_on += bench.top().axi_clk_en_o;
        }
        bench.check(cache_on == 0, std::string(hold.name) + ": cache's clock on for " + std::to_string(cache_on) +
                                       " of 200 cycles");
        bench.check(master_on == 0, std::string(hold.name) + ": AXI master's clock on for " +
                                        std::to_string(master_on) + " of 200 cycles");
        bench.check(bench.open_requests() > 0 || !bench.dram().idle(), std::string(hold.name) + ": nothing waited");
        hold.set(bench.dram().config(), false);
        bench.drain();
      }
    }
    std::printf("  %llu cycles with the clock off where something moved\n",
                static_cast<unsigned long long>(watch.gate_faults()));
    flush_and_compare(bench);
    check_event_totals(bench);
  } catch (const BenchAbort&) {
  }
  return bench.finish();
}

template <int (*Test)(const TestArgs&)>
int with_args(const TestArgs& args) {
  g_args = &args;
  return Test(args);
}

}  // namespace

const std::vector<NamedTest>& hazard_tests() {
  static const std::vector<NamedTest> tests = {
      {"hz_timing", with_args<test_hz_timing>},   {"hz_alloc", with_args<test_hz_alloc>},
      {"hz_evict", with_args<test_hz_evict>},     {"hz_ecc", with_args<test_hz_ecc>},
      {"hz_fill", with_args<test_hz_fill>},       {"hz_barrier", with_args<test_hz_barrier>},
      {"hz_wb_fail", with_args<test_hz_wb_fail>}, {"hz_wb_stall", with_args<test_hz_wb_stall>},
      {"hz_gate", with_args<test_hz_gate>},
  };
  return tests;
}

}  // namespace thb
