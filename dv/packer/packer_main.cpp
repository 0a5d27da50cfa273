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

// A checkpoint closes every non-empty batch. The scrub LUs end no LB, since an
// LU with lb_last would close the scrub batch by itself.
bool CloseCheckpoint(const Args& a) {
  Knobs k = Quick();
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int s = 0; s < kNumStreams; ++s) {
    for (int i = 0; i < 5 + s; ++i) {
      env.Offer(s, ((2000ull + static_cast<uint64_t>(s) * 3000) << 10) | static_cast<uint64_t>(50 - i), 900,
                i == 4 + s && s != kScrub);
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

// Every stream at the reserve: after its first two PBs only replacements are
// granted, so each host or GC retry after a failure in an open PB needs one,
// and the scrub stream, which takes none, drops what it cannot program. Every
// batch must still be sent.
bool ReserveFail(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.2;
  k.lu_rate[kGc] = 0.1;
  k.lu_rate[kScrub] = 0.1;
  k.fail_rate = 0.05;
  k.repl_only = true;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(6000);
  // The scrub stream, left without a PB, waits for a grant the knobs withhold
  if (!env.Settle(200000, true)) env.Fail("host or GC batches not done with replacements only");
  env.knobs.repl_only = false;
  const bool ok = Finish(env);
  bool each = true;
  for (int s = 0; s < kNumStreams; ++s) {
    printf("stream %d: %llu replacements\n", s, static_cast<unsigned long long>(env.stats.replacements[s]));
    if (s != kScrub) each = each && env.stats.replacements[s] != 0;
  }
  if (!each) env.Fail("the host or GC stream never asked for a replacement");
  if (env.stats.replacements[kScrub] != 0) env.Fail("the scrub stream asked for a replacement");
  return ok && each && env.stats.replacements[kScrub] == 0;
}

// The scrub stream has opened its spare and waits at the reserve when a
// program fails: it asks for no replacement, drops the failed PU and every PU
// it has no PB for, and scrub_pending_o falls
bool ReserveScrub(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.0;
  k.lu_rate[kGc] = 0.0;
  k.lu_rate[kScrub] = 0.3;
  k.fail_pu0_once = true;
  k.repl_only = true;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(6000);
  env.knobs.repl_only = false;
  const bool ok = Finish(env);
  if (env.stats.replacements[kScrub] != 0) env.Fail("scrub replacement asked for");
  if (env.stats.failures == 0) env.Fail("no scrub program failed");
  if (env.stats.scrub_dropped_lus == 0) env.Fail("no scrub LU dropped");
  printf("scrub LUs dropped: %llu\n", static_cast<unsigned long long>(env.stats.scrub_dropped_lus));
  return ok && env.stats.replacements[kScrub] == 0 && env.stats.scrub_dropped_lus != 0;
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

// Runs until quiet_o rises or the bound passes; returns the cycles waited or -1
int64_t WaitQuiet(Env& env, uint64_t bound) {
  const uint64_t start = env.cycle();
  while (!env.quiet() && env.cycle() < start + bound && !env.fatal()) env.Tick();
  return env.quiet() ? static_cast<int64_t>(env.cycle() - start) : -1;
}

void PrintStart(Env& env) {
  for (int s = 0; s < kNumStreams; ++s) {
    const packer::Start st = env.SnapshotStart(s);
    printf("  start[%d]: valid %d serial %llu seq %llu slot %d\n", s, st.valid,
           static_cast<unsigned long long>(st.serial), static_cast<unsigned long long>(st.seq), st.slot);
  }
  printf("  seq_next %llu\n", static_cast<unsigned long long>(env.SnapshotSeqNext()));
}

bool CheckpointSummary(Env& env) {
  const bool ok = Finish(env);
  const auto& s = env.stats;
  printf("%llu holds over %llu cycles, %llu quiet points, %llu quiet cycles, snapshot starts checked: %llu "
         "against a batch, %llu against held PBs\n",
         static_cast<unsigned long long>(s.holds), static_cast<unsigned long long>(s.hold_cycles),
         static_cast<unsigned long long>(s.quiet_points), static_cast<unsigned long long>(s.quiet_cycles),
         static_cast<unsigned long long>(s.snapshot_banks), static_cast<unsigned long long>(s.snapshot_fallbacks));
  return ok;
}

// The arm gets the scrub stream its open PB and spare with no LU; an LB then
// keeps scrub_pending_o high until close_i closes its batch and the programs
// complete
bool ScrubArm(const Args& a) {
  Knobs k = Quick();
  k.room_exact = true;
  k.pending_lag = 2;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  env.Run(50);
  if (env.stats.pb_requests[kScrub] != 0) env.Fail("scrub PB requested with no LU and no arm");

  env.set_arm(true);
  const uint64_t armed = env.cycle();
  while (!env.room() && env.cycle() < armed + 100 && !env.fatal()) env.Tick();
  printf("spare held %llu cycles after the arm\n", static_cast<unsigned long long>(env.cycle() - armed));
  if (!env.room()) env.Fail("no scrub spare 100 cycles after the arm");
  env.Run(50);
  if (env.stats.pb_requests[kScrub] != 2 || env.held_pbs(kScrub) != 2) {
    env.Fail("the arm did not get exactly an open PB and a spare");
  }
  env.set_arm(false);
  env.Run(50);
  if (!env.room()) env.Fail("scrub spare lost when the arm fell");

  // 20 LUs of an LB not yet ended, with no timeout: the batch stays open until
  // close_i (an LU with lb_last would close it)
  for (int i = 0; i < 20; ++i) env.Offer(kScrub, (9100ull << 10) | static_cast<uint64_t>(i), 700, false);
  env.Run(600);
  if (!env.scrub_pending()) env.Fail("scrub_pending_o low with an open scrub batch");
  if (env.open_batches(kScrub) != 0) env.Fail("the scrub batch closed with no reason");
  const uint64_t closed = env.cycle();
  env.Pulse(false, true);
  while (env.scrub_pending() && env.cycle() < closed + 300 && !env.fatal()) env.Tick();
  printf("scrub_pending_o fell %llu cycles after close_i\n", static_cast<unsigned long long>(env.cycle() - closed));
  if (env.scrub_pending()) env.Fail("scrub_pending_o still high 300 cycles after close_i");
  if (env.stats.pb_requests[kScrub] != 2) env.Fail("the LB asked for another PB");
  return Finish(env);
}

// A scrub batch whose programs have all completed keeps scrub_pending_o high
// while the update port refuses it, and pending falls once its last beat has
// left
bool ScrubPendingPort(const Args& a) {
  Knobs k = Quick();
  k.room_exact = true;
  k.pending_lag = 2;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  env.set_arm(true);
  env.Run(200);
  if (!env.room()) env.Fail("no scrub spare 200 cycles after the arm");

  env.knobs.upd_ready = 0.0;
  for (int i = 0; i < 12; ++i) env.Offer(kScrub, (9200ull << 10) | static_cast<uint64_t>(i), 900, i == 11);
  env.Run(100);
  env.Pulse(false, true);
  env.Run(800);
  if (env.pending(kScrub) != 0 || env.open_batches(kScrub) != 1) {
    env.Fail("expected the closed scrub batch alone, waiting for the update port");
  }
  if (!env.scrub_pending()) env.Fail("scrub_pending_o low while the scrub batch waits for the update port");
  if (!env.scrub_drain()) env.Fail("scrub_drain_o low while the closed scrub batch waits for the update port");

  // GC's erase fence holds as long as the pending flag
  const uint64_t opened = env.cycle();
  env.knobs.upd_ready = 1.0;
  while (env.scrub_pending() && env.cycle() < opened + 200 && !env.fatal()) {
    if (!env.scrub_drain()) env.Fail("scrub_drain_o low before the scrub batch has left on the update port");
    env.Tick();
  }
  printf("scrub_pending_o fell %llu cycles after the update port opened\n",
         static_cast<unsigned long long>(env.cycle() - opened));
  if (env.scrub_pending()) env.Fail("scrub_pending_o still high 200 cycles after the update port opened");
  env.Run(4);
  if (env.scrub_drain()) env.Fail("scrub_drain_o high after the scrub batch has left");
  return Finish(env);
}

// Whole-PU scrub LUs with the arm on fill PBs; the spare is asked for again
// after every switch
bool ScrubRoom(const Args& a) {
  Knobs k = Quick();
  k.lu_rate[kScrub] = 1.0;
  k.size_full = 1.0;
  k.size_tiny = 0.0;
  k.scrub_run_max = 40;
  k.timeout = 50;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_arm(true);
  uint64_t low_after_high = 0;
  bool seen_high = false;
  while (env.stats.accepted[kScrub] < 2300 && env.cycle() < 100000 && !env.fatal()) {
    env.Tick();
    seen_high = seen_high || env.room();
    if (seen_high && !env.room()) ++low_after_high;
  }
  printf("%llu scrub PB requests, room high on %llu cycles, low on %llu after the first spare\n",
         static_cast<unsigned long long>(env.stats.pb_requests[kScrub]),
         static_cast<unsigned long long>(env.stats.room_cycles), static_cast<unsigned long long>(low_after_high));
  if (env.stats.pb_requests[kScrub] < 4) env.Fail("the scrub stream did not move through its PBs");
  if (low_after_high == 0) env.Fail("scrub_room_o never fell at a PB switch");
  return Finish(env);
}

// Random traffic on all streams with failures and random checkpoint holds
bool HoldRandom(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.4;
  k.lu_rate[kGc] = 0.2;
  k.lu_rate[kScrub] = 0.2;
  k.fail_rate = 0.02;
  k.flush_rate = 0.004;
  k.close_rate = 0.0005;
  k.hold_rate = 0.002;
  k.arm_rate = 0.001;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(40000);
  if (env.stats.quiet_points < 5) env.Fail("fewer than five quiet points");
  return CheckpointSummary(env);
}

// Many short holds, most of them ending before the quiet point, so that holds
// begin and end at every stage of a batch
bool HoldShort(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.3;
  k.lu_rate[kGc] = 0.15;
  k.lu_rate[kScrub] = 0.15;
  k.fail_rate = 0.03;
  k.cpl_delay_max = 60;
  k.hold_rate = 0.01;
  k.hold_min = 2;
  k.hold_max = 300;
  k.hold_live = 1000000;
  k.arm_rate = 0.002;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(40000);
  if (env.stats.quiet_points < 20) env.Fail("fewer than 20 quiet points");
  return CheckpointSummary(env);
}

// The host PB is one unit short of full when a batch closes during a hold: its
// first program takes the last unit, waits in the stream, and the snapshot
// must name the old PB, not the one now open
bool SnapshotSwitch(const Args& a) {
  Knobs k = Quick();
  k.cpl_delay_min = 20;
  k.cpl_delay_max = 30;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int batch = 0; batch < 16; ++batch) {
    for (int i = 0; i < (batch < 15 ? 64 : 63); ++i) {
      env.Offer(kHost, ((1100ull + static_cast<uint64_t>(batch)) << 10) | static_cast<uint64_t>(i), 4096);
    }
  }
  while (env.stats.accepted[kHost] < 1023 && env.cycle() < 100000 && !env.fatal()) env.Tick();
  env.Run(20);
  env.Pulse(false, true);
  while (env.stats.beats < 1023 && env.cycle() < 100000 && !env.fatal()) env.Tick();
  env.Run(20);
  if (env.stats.programs != 1023) env.Fail("the host PB is not one unit short of full");

  env.set_hold(true);
  for (int i = 0; i < 8; ++i) env.Offer(kHost, (1120ull << 10) | static_cast<uint64_t>(i), 4096);
  env.Run(20);
  env.Pulse(false, true);
  env.Run(40);
  const int64_t waited = WaitQuiet(env, 500);
  printf("quiet %lld cycles into the hold, %llu host PBs held\n", static_cast<long long>(waited),
         static_cast<unsigned long long>(env.held_pbs(kHost)));
  PrintStart(env);
  if (waited < 0) env.Fail("no quiet point");
  const packer::Start host = env.SnapshotStart(kHost);
  if (!host.valid || host.seq != env.SnapshotSeqNext() || host.slot != 0) env.Fail("host start is not its next unit");
  if (env.stats.programs != 1023) env.Fail("a program issued during the hold");
  const uint64_t enabled = env.stats.clk_en_cycles;
  env.Run(200);
  printf("clock enable high on %llu of 200 cycles with programs waiting for the hold\n",
         static_cast<unsigned long long>(env.stats.clk_en_cycles - enabled));
  if (env.stats.clk_en_cycles != enabled) env.Fail("clock enable high while programs wait for the hold");
  env.set_hold(false);
  return CheckpointSummary(env);
}

// A host batch stalled at the reserve does not keep the quiet point away, and
// GC programs in flight are waited for
bool HoldStall(const Args& a) {
  Knobs k = Noisy();
  k.lu_rate[kHost] = 0.5;
  k.lu_rate[kGc] = 0.3;
  k.host_stall = true;
  k.timeout = 100;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.Run(3000);
  env.set_hold(true);
  const int64_t waited = WaitQuiet(env, 2000);
  printf("quiet %lld cycles after hold_i with %llu host LUs waiting\n", static_cast<long long>(waited),
         static_cast<unsigned long long>(env.pending(kHost) + 64 * env.open_batches(kHost)));
  if (waited < 0) env.Fail("no quiet point with the host stalled at the reserve");
  if (env.open_batches(kHost) == 0) env.Fail("no host batch waited at the reserve");
  if (env.SnapshotStart(kHost).valid) env.Fail("host start valid with no host PB");
  PrintStart(env);
  env.Run(300);
  if (!env.quiet()) env.Fail("quiet_o fell during the hold");
  env.set_hold(false);
  env.knobs.host_stall = false;
  env.Run(2000);
  return CheckpointSummary(env);
}

// Hold in the middle of a batch's groups: the group under way finishes and the
// snapshot names the first LU of the next group. Four LBs of 15 LUs, two to a
// PU, so the second group begins in slot 1 of a PU shared with the first.
bool SnapshotMid(const Args& a) {
  Knobs k = Quick();
  k.cpl_delay_min = 20;
  k.cpl_delay_max = 30;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  env.set_arm(true);
  for (int lb = 0; lb < 4; ++lb) {
    for (int i = 0; i < 15; ++i) {
      env.Offer(kHost, ((1010ull + static_cast<uint64_t>(lb)) << 10) | static_cast<uint64_t>(i * 5), 2000);
    }
  }
  env.Run(80);
  env.Pulse(false, true);
  while (env.stats.beats == 0 && env.cycle() < 2000 && !env.fatal()) env.Tick();
  env.set_hold(true);
  const int64_t waited = WaitQuiet(env, 500);
  printf("quiet %lld cycles after hold_i, %d LUs of the batch sent\n", static_cast<long long>(waited),
         env.out_pos(kHost));
  PrintStart(env);
  if (waited < 0) env.Fail("no quiet point");
  if (env.out_pos(kHost) != 15) env.Fail("the hold did not stop the batch after its first group");
  const packer::Start host = env.SnapshotStart(kHost);
  if (!host.valid || host.seq >= env.SnapshotSeqNext() || host.slot != 1) {
    env.Fail("host start is not slot 1 of a programmed unit");
  }
  if (env.SnapshotStart(kGc).valid) env.Fail("GC start valid with no GC PB");
  const packer::Start scrub = env.SnapshotStart(kScrub);
  if (!scrub.valid || scrub.seq != env.SnapshotSeqNext() || scrub.slot != 0) env.Fail("scrub start is not its next unit");
  const uint64_t beats = env.stats.beats;
  const uint64_t enabled = env.stats.clk_en_cycles;
  env.Run(200);
  if (env.stats.beats != beats) env.Fail("groups sent during the hold");
  printf("clock enable high on %llu of 200 cycles at the quiet point\n",
         static_cast<unsigned long long>(env.stats.clk_en_cycles - enabled));
  if (env.stats.clk_en_cycles != enabled) env.Fail("clock enable high while the batch waits for the hold");
  env.set_hold(false);
  return CheckpointSummary(env);
}

// PU 0 of every batch fails once. The first hold comes after the retry went
// out, the second before it can. Both times the start names the failed first
// program, since a retry never moves it.
bool SnapshotRetry(const Args& a) {
  Knobs k = Quick();
  k.fail_pu0_once = true;
  k.cpl_delay_min = 20;
  k.cpl_delay_max = 30;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int i = 0; i < 10; ++i) env.Offer(kHost, (1020ull << 10) | static_cast<uint64_t>(i * 3), 2000);
  env.Run(20);
  env.Pulse(false, true);
  while (env.stats.retries == 0 && env.cycle() < 2000 && !env.fatal()) env.Tick();
  env.set_hold(true);
  int64_t waited = WaitQuiet(env, 500);
  printf("retry issued: quiet %lld cycles after hold_i\n", static_cast<long long>(waited));
  PrintStart(env);
  if (waited < 0) env.Fail("no quiet point after the retry");
  if (env.SnapshotStart(kHost).seq != 0) env.Fail("host start does not name PU 0's first program");
  env.set_hold(false);
  env.Run(400);

  const uint64_t before = env.stats.programs;
  for (int i = 0; i < 10; ++i) env.Offer(kHost, (1021ull << 10) | static_cast<uint64_t>(i * 3), 2000);
  env.Run(20);
  env.Pulse(false, true);
  while (env.stats.programs == before && env.cycle() < 4000 && !env.fatal()) env.Tick();
  const uint64_t first = env.next_seq() - 1;
  env.set_hold(true);
  waited = WaitQuiet(env, 500);
  printf("retry held back: quiet %lld cycles after hold_i\n", static_cast<long long>(waited));
  PrintStart(env);
  if (waited < 0) env.Fail("no quiet point with a retry held back");
  if (env.SnapshotStart(kHost).seq != first) env.Fail("host start does not name the failed program");
  env.set_hold(false);
  return CheckpointSummary(env);
}

// The update port stalls while both host banks hold programmed batches. The
// first batch is two single-LU LBs, so its bank is freed once its second LU is
// read, and the third batch reuses that bank and programs the same PU numbers.
// The seed picks the size of the third batch and when the hold comes relative
// to the port coming back.
bool SnapshotBanks(const Args& a) {
  Knobs k = Quick();
  k.cpl_delay_min = 20;
  k.cpl_delay_max = 30;
  Env env(a.argc, a.argv, a.seed, k);
  std::mt19937_64 rng(a.seed * 0x9e3779b97f4a7c15ull + 7);
  const int third = 2 + static_cast<int>(rng() % 5);
  const int settle = static_cast<int>(rng() % 120);
  const int release = static_cast<int>(rng() % 4) - 1;
  env.Reset(4);
  env.set_traffic(false);
  env.knobs.upd_ready = 0.0;

  // First batch, held in the output pipeline
  env.Offer(kHost, 1010ull << 10, 4096);
  env.Offer(kHost, 1011ull << 10, 4096);
  env.Run(20);
  env.Pulse(false, true);
  while (env.stats.programs < 2 && env.cycle() < 2000 && !env.fatal()) env.Tick();
  env.Run(100);

  // Second batch in the other bank, third in the freed one
  for (int i = 0; i < 6; ++i) env.Offer(kHost, (1020ull << 10) | static_cast<uint64_t>(i), 4096);
  env.Run(20);
  env.Pulse(false, true);
  while (env.stats.programs < 8 && env.cycle() < 4000 && !env.fatal()) env.Tick();
  for (int i = 0; i < third; ++i) env.Offer(kHost, (1030ull << 10) | static_cast<uint64_t>(i), 4096);
  env.Run(20);
  env.Pulse(false, true);
  const uint64_t programs = 8 + static_cast<uint64_t>(third);
  while (env.stats.programs < programs && env.cycle() < 6000 && !env.fatal()) env.Tick();
  env.Run(settle);
  printf("third batch of %d LUs, hold %d cycles after its last program, port back %d cycles after the hold\n",
         third, settle, release);

  // Hold, with the port back before, with or after it
  if (release < 0) {
    env.knobs.upd_ready = 1.0;
    env.Tick();
  }
  env.set_hold(true);
  env.Run(release > 0 ? release : 0);
  env.knobs.upd_ready = 1.0;
  const int64_t waited = WaitQuiet(env, 1000);
  printf("quiet %lld cycles after hold_i, %d LUs of the oldest host batch sent\n", static_cast<long long>(waited),
         env.out_pos(kHost));
  PrintStart(env);
  if (waited < 0) env.Fail("no quiet point");
  std::vector<uint64_t> also;
  const packer::Start want = env.ModelStart(kHost, &also);
  const packer::Start host = env.SnapshotStart(kHost);
  printf("  model start[0]: valid %d serial %llu seq %llu slot %d\n", want.valid,
         static_cast<unsigned long long>(want.serial), static_cast<unsigned long long>(want.seq), want.slot);
  if (host.valid != want.valid || host.seq != want.seq || host.serial != want.serial || host.slot != want.slot) {
    env.Fail("host start does not name the oldest unsent LU's unit");
  }
  env.set_hold(false);
  return CheckpointSummary(env);
}

// PU 0 of the batch fails and its retry is issued after PUs 1 to 4. Recovery
// replays from start[0].seq up, so the start must not lie above any unit that
// holds an LU not yet sent.
bool SnapshotRetryOrder(const Args& a) {
  Knobs k = Quick();
  k.fail_pu0_once = true;
  k.cpl_delay_min = 20;
  k.cpl_delay_max = 30;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  for (int i = 0; i < 10; ++i) env.Offer(kHost, (1020ull << 10) | static_cast<uint64_t>(i * 3), 2000);
  env.Run(20);
  env.Pulse(false, true);
  while (env.stats.retries == 0 && env.cycle() < 2000 && !env.fatal()) env.Tick();
  env.set_hold(true);
  const int64_t waited = WaitQuiet(env, 500);
  printf("quiet %lld cycles after hold_i\n", static_cast<long long>(waited));
  PrintStart(env);
  if (waited < 0) env.Fail("no quiet point after the retry");
  uint64_t oldest = 0;
  if (!env.ModelOldestUnit(kHost, &oldest)) env.Fail("no unsent host unit at the quiet point");
  printf("  oldest unit with an LU not sent: seq %llu\n", static_cast<unsigned long long>(oldest));
  if (env.SnapshotStart(kHost).seq > oldest) env.Fail("host start lies above a unit whose LUs were not sent");
  env.set_hold(false);
  return CheckpointSummary(env);
}

// Recovery loads the sequence counter while the packer is idle; programs go on
// from the loaded value, through the wrap
bool SeqLoad(const Args& a) {
  Knobs k = Quick();
  k.lu_rate[kHost] = 0.5;
  k.lu_rate[kGc] = 0.2;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.set_traffic(false);
  env.Run(5);
  const uint64_t loaded = 0xfffffff0u;
  env.LoadSeq(loaded);
  env.Tick();
  env.set_hold(true);
  const int64_t waited = WaitQuiet(env, 50);
  printf("idle: quiet_o %lld cycles after hold_i\n", static_cast<long long>(waited));
  if (waited != 5) env.Fail("quiet_o not five cycles after hold_i on an idle packer");
  PrintStart(env);
  if (env.SnapshotSeqNext() != loaded) env.Fail("seq_next is not the loaded value");
  for (int s = 0; s < kNumStreams; ++s) {
    if (env.SnapshotStart(s).valid) env.Fail("a stream start valid with no PB");
  }
  env.set_hold(false);
  env.set_traffic(true);
  env.Run(3000);
  env.set_hold(true);
  if (WaitQuiet(env, 500) < 0) env.Fail("no quiet point in traffic");
  PrintStart(env);
  printf("%llu programs after the load\n", static_cast<unsigned long long>(env.stats.programs));
  if (env.stats.programs < 32) env.Fail("too few programs to pass the wrap");
  env.set_hold(false);
  return CheckpointSummary(env);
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
      {"scrub_lb", ScrubLb},      {"latency", Latency},      {"program_fail", ProgramFail}, {"reserve_stall", ReserveStall}, {"reserve_fail", ReserveFail}, {"reserve_scrub", ReserveScrub}, {"scrub_pending_port", ScrubPendingPort},
      {"reset", ResetTraffic},    {"perf", Perf},                {"perf_fast", PerfFast},                {"power_low", PowerLow},
      {"scrub_arm", ScrubArm},    {"scrub_room", ScrubRoom},     {"hold_random", HoldRandom},  {"hold_stall", HoldStall},
      {"snapshot_mid", SnapshotMid}, {"snapshot_retry", SnapshotRetry}, {"seq_load", SeqLoad},
      {"hold_short", HoldShort},  {"snapshot_banks", SnapshotBanks},
      {"snapshot_retry_order", SnapshotRetryOrder},  {"snapshot_switch", SnapshotSwitch}};
  auto it = tests.find(test);
  if (it == tests.end()) {
    printf("FAIL unknown test '%s'\n", test.c_str());
    return 1;
  }
  const bool ok = it->second(Args{argc, argv, seed});
  printf("%s %s seed %llu\n", ok ? "PASS" : "FAIL", test.c_str(), static_cast<unsigned long long>(seed));
  return ok ? 0 : 1;
}
