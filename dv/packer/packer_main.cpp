// Write packer tests: one per +test=NAME, on the seed given by +seed=N
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>

#include "packer_env.h"

using packer::Env;
using packer::kGc;
using packer::kHost;
using packer::kNumStreams;
using packer::kScrub;
using packer::Knobs;

namespace {

struct Args {
  int argc;
  char** argv;
  uint64_t seed;
};

// Messy environment: backpressure everywhere, slow and reordered completions
Knobs Noisy() {
  Knobs k;
  k.cmd_ready = 0.7;
  k.cpl_delay_min = 5;
  k.cpl_delay_max = 200;
  k.cpl_valid = 0.8;
  k.upd_ready = 0.6;
  k.blk_ready = 0.7;
  k.pb_req_ready = 0.5;
  k.grant_delay_min = 2;
  k.grant_delay_max = 60;
  k.timeout = 200;
  return k;
}

// Always-ready environment
Knobs Quick() {
  Knobs k;
  k.cpl_delay_min = 30;
  k.cpl_delay_max = 40;
  k.grant_delay_min = 2;
  k.grant_delay_max = 4;
  return k;
}

bool Finish(Env& env, uint64_t drain = 200000) {
  env.Drain(drain);
  const auto& s = env.stats;
  printf("accepted %llu/%llu/%llu, batches %llu/%llu/%llu (%llu full), programs %llu (%llu retries, %llu failed), "
         "beats %llu, PB closes %llu, enable %.1f%%\n",
         static_cast<unsigned long long>(s.accepted[0]), static_cast<unsigned long long>(s.accepted[1]),
         static_cast<unsigned long long>(s.accepted[2]), static_cast<unsigned long long>(s.batches[0]),
         static_cast<unsigned long long>(s.batches[1]), static_cast<unsigned long long>(s.batches[2]),
         static_cast<unsigned long long>(s.full_closes), static_cast<unsigned long long>(s.programs),
         static_cast<unsigned long long>(s.retries), static_cast<unsigned long long>(s.failures),
         static_cast<unsigned long long>(s.beats), static_cast<unsigned long long>(s.pb_closes),
         s.cycles ? 100.0 * static_cast<double>(s.clk_en_cycles) / static_cast<double>(s.cycles) : 0.0);
  return env.errors() == 0 && !env.fatal();
}

// Waits for a close of the stream after a given edge
int64_t WaitClose(Env& env, int stream, uint64_t after, uint64_t bound) {
  for (uint64_t i = 0; i < bound && !env.fatal(); ++i) {
    if (env.last_close_edge(stream) > after) return static_cast<int64_t>(env.last_close_edge(stream));
    env.Tick();
  }
  return env.last_close_edge(stream) > after ? static_cast<int64_t>(env.last_close_edge(stream)) : -1;
}

bool Basic(const Args& a) {
  Knobs k = Quick();
  k.lu_rate[kHost] = 0.3;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(4000);
  return Finish(env);
}

bool RandomHost(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.6;
  k.fail_rate = 0.02;
  k.flush_rate = 0.004;
  k.close_rate = 0.0005;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(25000);
  return Finish(env);
}

bool RandomAll(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.4;
  k.lu_rate[kGc] = 0.2;
  k.lu_rate[kScrub] = 0.2;
  k.fail_rate = 0.02;
  k.flush_rate = 0.004;
  k.close_rate = 0.0005;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(25000);
  return Finish(env);
}

// Whole-PU LUs, so a PB fills after 1,024 LUs and the stream changes PB
bool SizesFull(const Args& a) {
  Knobs k = Quick();
  k.lu_rate[kHost] = 1.0;
  k.lu_rate[kGc] = 0.3;
  k.size_full = 1.0;
  k.size_tiny = 0.0;
  k.cmd_ready = 0.8;
  k.fail_rate = 0.01;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  while (env.stats.accepted[kHost] < 2600 && !env.fatal() && env.cycle() < 200000) env.Tick();
  const bool ok = Finish(env);
  if (env.stats.pb_closes < 2) {
    env.Fail("expected at least two full PBs closed");
    return false;
  }
  return ok;
}

bool SizesTiny(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.8;
  k.lu_rate[kGc] = 0.3;
  k.size_full = 0.0;
  k.size_tiny = 1.0;
  k.lb_span = 2;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(15000);
  return Finish(env);
}

// Latencies of one batch of 64 whole-PU LUs through an idle, always-ready unit
bool Latency(const Args& a) {
  Knobs k = Quick();
  k.cpl_delay_min = 20;
  k.cpl_delay_max = 20;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int i = 0; i < 64; ++i) env.Offer(kHost, (1004ull << 10) | static_cast<uint64_t>((i * 29) % 1024), 4096);
  env.Run(400);
  const auto& s = env.stats;
  const uint64_t close = env.last_close_edge(kHost);
  const uint64_t last_lu = env.last_accept_edge(kHost);
  printf("last LU to close %llu, close to first program %llu, last completion to first beat %llu cycles\n",
         static_cast<unsigned long long>(close - last_lu),
         static_cast<unsigned long long>(s.first_program_edge - close),
         static_cast<unsigned long long>(s.first_beat_edge - s.last_completion_edge));
  if (close - last_lu != 2) env.Fail("the 64th LU did not close the batch two cycles after its transfer");
  if (s.first_program_edge - close != 8) env.Fail("first program not 8 cycles after the close");
  if (s.first_beat_edge - s.last_completion_edge != 5) env.Fail("first group beat not 5 cycles after the completion");
  return Finish(env);
}

// Sizes that fill a PU exactly, and LUs of 512 bytes, eight to a PU
bool SizesExact(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.7;
  k.lu_rate[kGc] = 0.3;
  k.lu_rate[kScrub] = 0.2;
  k.size_set = {512, 1024, 2048, 4096, 1000, 3096, 511, 513};
  k.fail_rate = 0.01;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(15000);
  return Finish(env);
}

// Small LUs that reach the 8-LU limit at either LU of a packing pair
bool SizesCount(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.7;
  k.lu_rate[kGc] = 0.3;
  k.size_set = {8, 8, 8, 8, 8, 8, 8, 8, 8, 8, 3000, 100};
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(12000);
  return Finish(env);
}

// 64 LUs close a batch at once; 10 LUs with no other rule stay open
bool CloseFull(const Args& a) {
  Knobs k = Quick();
  k.lu_rate[kHost] = 0.0;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int i = 0; i < 64; ++i) env.Offer(kHost, (1000ull << 10) | static_cast<uint64_t>((i * 37) % 1024), 100 + i);
  const int64_t at = WaitClose(env, kHost, 0, 200);
  if (at < 0 || env.last_close_size(kHost) != 64) env.Fail("64 LUs did not close a batch");
  for (int i = 0; i < 10; ++i) env.Offer(kHost, (1001ull << 10) | static_cast<uint64_t>(i * 3), 500);
  if (WaitClose(env, kHost, static_cast<uint64_t>(at), 3000) >= 0) env.Fail("a batch of 10 LUs closed with no reason");
  env.Pulse(false, true);
  if (WaitClose(env, kHost, static_cast<uint64_t>(at), 20) < 0) env.Fail("close_i did not close the batch");
  return Finish(env);
}

bool CloseFlush(const Args& a) {
  Knobs k = Quick();
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int i = 0; i < 10; ++i) env.Offer(kHost, (1002ull << 10) | static_cast<uint64_t>(1000 - i * 7), 300 * (i + 1));
  env.Run(40);
  const uint64_t before = env.cycle();
  env.Pulse(true, false);
  const int64_t at = WaitClose(env, kHost, before, 20);
  if (at < 0) {
    env.Fail("flush did not close the host batch");
  } else if (static_cast<uint64_t>(at) != before + 1 || env.last_close_size(kHost) != 10) {
    env.Fail("flush did not close the 10 LUs on the next edge");
  }
  return Finish(env);
}

// The idle timeout closes a batch; the clock stays off while it waits
bool CloseTimeout(const Args& a) {
  Knobs k = Quick();
  k.timeout = 400;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int i = 0; i < 10; ++i) env.Offer(kGc, (6000ull << 10) | static_cast<uint64_t>(i * 11), 700);
  env.Run(30);
  const uint64_t start = env.cycle();
  const uint64_t en_before = env.stats.clk_en_cycles;
  const int64_t at = WaitClose(env, kGc, 0, 1000);
  const uint64_t waited = env.cycle() - start;
  const uint64_t en = env.stats.clk_en_cycles - en_before;
  if (at < 0) {
    env.Fail("timeout did not close the GC batch");
  } else {
    const uint64_t quiet = static_cast<uint64_t>(at) - env.last_accept_edge(kGc);
    printf("closed %llu cycles after the last LU, enable on %llu of %llu waiting cycles\n",
           static_cast<unsigned long long>(quiet), static_cast<unsigned long long>(en),
           static_cast<unsigned long long>(waited));
    if (quiet < 400 || quiet > 410) env.Fail("timeout close outside 400 to 410 cycles");
    if (en * 20 > waited) env.Fail("clock enable high on more than 5% of the wait");
  }
  return Finish(env);
}

// A checkpoint closes every non-empty batch
bool CloseCheckpoint(const Args& a) {
  Knobs k = Quick();
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int s = 0; s < kNumStreams; ++s) {
    for (int i = 0; i < 5 + s; ++i) {
      env.Offer(s, ((2000ull + static_cast<uint64_t>(s) * 3000) << 10) | static_cast<uint64_t>(50 - i), 900,
                i == 4 + s);
    }
  }
  env.Run(40);
  const uint64_t before = env.cycle();
  env.Pulse(false, true);
  env.Run(8);
  for (int s = 0; s < kNumStreams; ++s) {
    if (env.last_close_edge(s) != before + 1) {
      env.Fail("close_i did not close stream " + std::to_string(s) + " on the next edge");
    }
  }
  return Finish(env);
}

// Scrub LBs of tiny LUs: each LB starts on a new PU
bool ScrubLb(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kScrub] = 0.7;
  k.size_full = 0.05;
  k.size_tiny = 0.8;
  k.scrub_run_max = 6;
  k.fail_rate = 0.01;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(15000);
  return Finish(env);
}

bool ProgramFail(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.5;
  k.lu_rate[kGc] = 0.2;
  k.lu_rate[kScrub] = 0.1;
  k.fail_rate = 0.2;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(15000);
  const bool ok = Finish(env);
  if (env.stats.retries == 0) env.Fail("no program was retried");
  return ok && env.stats.retries != 0;
}

// Host grants withheld at the reserve: host LUs back up, GC goes on
bool ReserveStall(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.5;
  k.lu_rate[kGc] = 0.3;
  k.host_stall = true;
  k.timeout = 100;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(4000);
  const uint64_t gc_before = env.stats.stream_programs[kGc];
  uint64_t not_ready = 0;
  for (int i = 0; i < 6000 && !env.fatal(); ++i) {
    env.Tick();
    if (!env.host_ready()) ++not_ready;
  }
  const uint64_t gc_during = env.stats.stream_programs[kGc] - gc_before;
  printf("during the stall: host not ready on %llu of 6000 cycles, %llu GC programs, %llu host programs\n",
         static_cast<unsigned long long>(not_ready), static_cast<unsigned long long>(gc_during),
         static_cast<unsigned long long>(env.stats.stream_programs[kHost]));
  if (env.stats.stream_programs[kHost] != 0) env.Fail("host programs issued without a host PB");
  if (not_ready < 5900) env.Fail("host LUs did not back up at the reserve");
  if (gc_during < 100) env.Fail("GC stream stalled with the host");
  env.knobs.host_stall = false;
  env.Run(2000);
  return Finish(env);
}

// Reset in mid-traffic, then an LU in the first cycle after each reset
bool ResetTraffic(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.5;
  k.lu_rate[kGc] = 0.2;
  k.lu_rate[kScrub] = 0.2;
  k.fail_rate = 0.02;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  for (int round = 0; round < 4 && !env.fatal(); ++round) {
    env.Run(1500 + static_cast<uint64_t>(round) * 700);
    env.Reset(1 + round);
    env.Offer(kHost, (1003ull << 10) | 5, 4096);
    env.Offer(kGc, (6003ull << 10) | 9, 17);
    const uint64_t start = env.cycle();
    env.set_traffic(false);
    while (env.pending(kHost) == 0 && env.cycle() < start + 10) env.Tick();
    if (env.pending(kHost) == 0) env.Fail("LU offered in the first cycle after reset was not taken");
    env.set_traffic(true);
  }
  return Finish(env);
}

// Sustained host rate with every port always ready; perf_fast completes every
// program two cycles after its transfer
bool PerfRun(const Args& a, int cpl_delay) {
  Knobs k = Quick();
  k.lu_rate[kHost] = 1.0;
  if (cpl_delay > 0) {
    k.cpl_delay_min = cpl_delay;
    k.cpl_delay_max = cpl_delay;
  }
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(2000);
  const uint64_t start_lus = env.stats.accepted[kHost];
  const uint64_t start = env.cycle();
  env.Run(30000);
  const double rate = static_cast<double>(env.stats.accepted[kHost] - start_lus) /
                      static_cast<double>(env.cycle() - start);
  const double lus_per_pu =
      static_cast<double>(env.stats.accepted[kHost]) / static_cast<double>(std::max<uint64_t>(1, env.stats.programs));
  printf("host throughput %.3f LUs per cycle (%.2f LUs per PU)\n", rate, lus_per_pu);
  return Finish(env);
}

bool Perf(const Args& a) { return PerfRun(a, 0); }
bool PerfFast(const Args& a) { return PerfRun(a, 2); }

// 5% of the sustained host rate (perf): how often the engine clock runs
constexpr double kSustainedRate = 0.571;

bool PowerLow(const Args& a) {
  Knobs k = Quick();
  k.lu_rate[kHost] = 0.05 * kSustainedRate;
  k.timeout = 2000;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(2000);
  const uint64_t en0 = env.stats.clk_en_cycles;
  const uint64_t c0 = env.stats.cycles;
  env.Run(40000);
  const double share = static_cast<double>(env.stats.clk_en_cycles - en0) / static_cast<double>(env.stats.cycles - c0);
  const double per_lu = static_cast<double>(env.stats.clk_en_cycles - en0) /
                        static_cast<double>(std::max<uint64_t>(1, env.stats.accepted[kHost]));
  printf("clock enable high on %.1f%% of cycles at 5%% host load (%.2f enabled cycles per LU)\n", 100.0 * share,
         per_lu);
  if (share > 0.10) env.Fail("clock enable above 10% at 5% load");
  return Finish(env);
}

}  // namespace

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (strncmp(argv[i], "+seed=", 6) == 0) seed = strtoull(argv[i] + 6, nullptr, 10);
  }
  const std::map<std::string, std::function<bool(const Args&)>> tests = {
      {"basic", Basic},           {"random_host", RandomHost},   {"random_all", RandomAll},
      {"sizes_full", SizesFull},  {"sizes_tiny", SizesTiny},     {"sizes_exact", SizesExact},   {"sizes_count", SizesCount},     {"close_full", CloseFull},
      {"close_flush", CloseFlush}, {"close_timeout", CloseTimeout}, {"close_checkpoint", CloseCheckpoint},
      {"scrub_lb", ScrubLb},      {"latency", Latency},      {"program_fail", ProgramFail}, {"reserve_stall", ReserveStall},
      {"reset", ResetTraffic},    {"perf", Perf},                {"perf_fast", PerfFast},                {"power_low", PowerLow}};
  auto it = tests.find(test);
  if (it == tests.end()) {
    printf("FAIL unknown test '%s'\n", test.c_str());
    return 1;
  }
  const bool ok = it->second(Args{argc, argv, seed});
  printf("%s %s seed %llu\n", ok ? "PASS" : "FAIL", test.c_str(), static_cast<unsigned long long>(seed));
  return ok ? 0 : 1;
}
