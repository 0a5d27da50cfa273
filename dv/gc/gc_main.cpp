// GC tests: one per +test=NAME, on the seed given by +seed=N
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <string>

#include "gc_env.h"

using gc::Env;
using gc::Knobs;

namespace {

struct Args {
  int argc;
  char** argv;
  uint64_t seed;
};

constexpr uint64_t kBound = 2000000;

// Backpressure everywhere, slow and reordered completions, host races and held tags
Knobs Noisy() {
  Knobs k;
  k.victim_ready = 0.5;
  k.victim_delay_max = 20;
  k.pgs_ready = 0.5;
  k.pgs_delay_max = 20;
  k.blk_ready = 0.4;
  k.cmd_ready = 0.6;
  k.read_lat_min = 10;
  k.read_lat_max = 600;
  k.erase_lat_max = 400;
  k.cpl_gap = 0.3;
  k.p_erased = 0.05;
  k.bg_ready = 0.6;
  k.bg_lat_min = 4;
  k.bg_lat_max = 120;
  k.lu_ready = 0.5;
  k.upd_delay_max = 800;
  k.p_overwrite = 0.05;
  k.p_trim = 0.01;
  k.p_tag_grant = 0.002;
  k.hold_max = 3000;
  k.p_dup = 0.08;
  return k;
}

bool Finish(Env& env, const char* name) {
  env.CheckEnd();
  const auto& s = env.stats;
  const double cycles = static_cast<double>(s.cycles ? s.cycles : 1);
  printf("%s: reads %llu, lookups %llu, relocations %llu (%llu applied), stale %llu, ambiguous %llu, erases %llu, "
         "block ops %llu, mem_err %llu, host races %llu\n",
         name, (unsigned long long)s.reads, (unsigned long long)s.lookups, (unsigned long long)s.relocations,
         (unsigned long long)s.applied, (unsigned long long)s.stale_expected, (unsigned long long)s.ambiguous,
         (unsigned long long)s.erases, (unsigned long long)s.blk_ops, (unsigned long long)s.mem_err,
         (unsigned long long)s.overwrites);
  printf("%s: cycles %llu, enable %.1f%%, busy %.1f%%, reads in flight max %d mean %.1f, lookups in flight max %d "
         "mean %.1f\n",
         name, (unsigned long long)s.cycles, 100.0 * s.clk_en_cycles / cycles, 100.0 * s.busy_cycles / cycles,
         s.max_reads_out, s.busy_cycles ? double(s.sum_reads_out) / s.busy_cycles : 0.0, s.max_lookups_out,
         s.busy_cycles ? double(s.sum_lookups_out) / s.busy_cycles : 0.0);
  const bool ok = env.errors() == 0;
  printf("%s %s (%d errors)\n", ok ? "PASS" : "FAIL", name, env.errors());
  return ok;
}

bool Expect(Env& env, bool cond, const std::string& what) {
  if (!cond) env.Error(what);
  return cond;
}

// One victim, always-ready ports, no races
bool Basic(const Args& a) {
  Knobs k;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(40);
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  Expect(env, env.stats.erases == 1 && env.stats.blk_ops == 1, "one erase and one block-table operation");
  printf("basic: victim answer to first read %llu cycles, zero curpgs to erase %llu cycles\n",
         (unsigned long long)env.stats.victim_to_read, (unsigned long long)env.stats.zero_to_erase);
  return Finish(env, "basic");
}

// Several victims with everything random
bool Random(const Args& a) {
  Env env(a.argc, a.argv, a.seed, Noisy());
  env.Reset(4);
  for (int i = 0; i < 3; ++i) env.AddVictim(100 + 7 * static_cast<uint32_t>(i));
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  return Finish(env, "random");
}

// Victims that a power loss left open, with erased units behind their last
// program and a few cut programs before it, so maxpgs must end every scan
bool ShortVictim(const Args& a) {
  Knobs k = Noisy();
  k.p_short = 1.0;
  k.p_single = 0.5;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  for (int i = 0; i < 4; ++i) env.AddVictim(300 + static_cast<uint32_t>(i));
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  Expect(env, env.stats.erases == 4, "four victims erased");
  return Finish(env, "short_victim");
}

// Host overwrites and trims at a high rate, racing lookups and relocations
bool Races(const Args& a) {
  Knobs k = Noisy();
  k.p_overwrite = 0.4;
  k.p_trim = 0.05;
  k.upd_delay_min = 200;
  k.upd_delay_max = 2000;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(200);
  env.AddVictim(201);
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  return Finish(env, "races");
}

// Tags held for long times across the resolution
bool Fence(const Args& a) {
  Knobs k;
  k.p_tag_grant = 0.01;
  k.hold_min = 100;
  k.hold_max = 20000;
  k.p_valid = 0.2;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(300);
  env.AddVictim(301);
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 2);
  return Finish(env, "fence");
}

// A victim with every LU stale is erased without a read
bool Empty(const Args& a) {
  Knobs k;
  k.p_valid = 0.0;
  k.p_tag_grant = 0.01;
  k.hold_max = 500;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(350);
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  Expect(env, env.stats.reads == 0, "reads of a victim with curpgs 0");
  Expect(env, env.stats.erases == 1, "erase of a victim with curpgs 0");
  return Finish(env, "empty");
}

// An uncorrectable read retires the victim as bad; the next one is erased
bool Uncorrectable(const Args& a) {
  Knobs k = Noisy();
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.knobs.p_uncorrectable = 0.003;
  env.AddVictim(400);
  env.knobs.p_uncorrectable = 0.0;
  env.AddVictim(401);
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  uint64_t bad_units = 0;
  for (const auto& u : env.victim(0).units) bad_units += u.kind == 2 ? 1 : 0;
  Expect(env, env.victim(0).uncorrectable, "the first victim has an uncorrectable unit");
  Expect(env, !env.victim(0).erased && env.victim(0).retired, "first victim retired without an erase");
  Expect(env, env.victim(1).blk_op_seen && env.victim(1).erased, "second victim erased");
  Expect(env, env.stats.mem_err >= 1 && env.stats.mem_err <= bad_units, "mem_err once per uncorrectable read");
  return Finish(env, "uncorrectable");
}

// An uncorrectable read in the middle of a slow scan, with reads still to
// issue, followed by a victim with curpgs 0 and a full one. The reads stop at
// the failure, the empty victim is erased without a read and the full one is
// read from unit 0.
bool UncorrectableEmpty(const Args& a) {
  Knobs k;
  k.read_lat_min = 1500;
  k.read_lat_max = 2000;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  const int failing = env.AddVictim(1400);
  env.knobs.p_valid = 0.0;
  const int empty = env.AddVictim(1401);
  env.knobs.p_valid = 0.7;
  const int full = env.AddVictim(1402);
  gc::Victim& first = env.victim(failing);
  const int bad_unit = 850 + static_cast<int>(a.seed % 100);
  first.units[bad_unit].kind = 2;
  first.uncorrectable = true;
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);

  const gc::Victim& v0 = env.victim(failing);
  const gc::Victim& v1 = env.victim(empty);
  const gc::Victim& v2 = env.victim(full);
  Expect(env, v0.read_failed && v0.retired && !v0.erased, "the failing victim retired without an erase");
  Expect(env, static_cast<int>(v0.units_read.size()) < gc::kUnits, "the failure came after the last read was sent");
  // The completion is registered before it stops the reads, so a read sent in
  // the next cycle may still go out
  Expect(env, v0.last_read_cycle <= v0.fail_cycle + 2, "reads of the failing victim went on after the failure");
  Expect(env, v1.scans == 0 && v1.units_read.empty(), "the victim with curpgs 0 was read");
  Expect(env, v1.erased && v1.blk_op_seen, "the victim with curpgs 0 erased");
  Expect(env, v2.scans == 1 && v2.erased && v2.blk_op_seen, "the full victim scanned once and erased");
  Expect(env, env.stats.erases == 2, "two erases");
  return Finish(env, "uncorrectable_empty");
}

// Erase failures become BlkBad
bool EraseFail(const Args& a) {
  Knobs k;
  k.p_erase_fail = 0.5;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  for (int i = 0; i < 4; ++i) env.AddVictim(500 + static_cast<uint32_t>(i));
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 2);
  return Finish(env, "erase_fail");
}

// Failed lookups: the LU is skipped, and a victim whose skipped LUs stay live
// is scanned once more and then parked with BlkClose
bool LookupErr(const Args& a) {
  Knobs k;
  k.p_lookup_err = 0.3;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(550);
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  env.knobs.p_lookup_err = 0.0;
  env.AddVictim(551);
  env.RunVictims(kBound);
  Expect(env, env.victim(0).parked && !env.victim(0).erased,
         "victim with live LUs behind failed lookups parked, not erased");
  Expect(env, env.victim(0).scans == 2, "parked victim scanned twice");
  Expect(env, env.victim(1).erased && env.victim(1).blk_op_seen, "next victim erased");
  return Finish(env, "lookup_err");
}

// A failed lookup that succeeds when repeated: the second scan relocates the
// LU and the victim is erased
bool LookupErrOnce(const Args& a) {
  Knobs k;
  k.lookup_err_nth = 40;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(552);
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  Expect(env, env.victim(0).err_scans + (env.victim(0).err_in_scan ? 1 : 0) == 1,
         "one scan with a failed lookup");
  Expect(env, env.victim(0).erased && env.victim(0).blk_op_seen, "victim erased after the repeated lookup");
  return Finish(env, "lookup_err_once");
}

// Relocation groups that fail in the update engine leave curpgs stuck, so GC scans again
bool UpdateFail(const Args& a) {
  Knobs k;
  k.p_upd_fail = 0.02;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(600);
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  Expect(env, env.victim(0).scans >= 2, "a second scan after relocations failed");
  return Finish(env, "update_fail");
}

// No victim on the lists: GC retries with its clock mostly off, then takes one
bool NotFound(const Args& a) {
  Knobs k;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.SetGcNeeded(true);
  for (int i = 0; i < 20000; ++i) env.Tick();
  const double idle_enable = double(env.stats.clk_en_cycles) / double(env.stats.cycles);
  printf("not_found: enable %.2f%% while no victim is listed\n", 100.0 * idle_enable);
  Expect(env, idle_enable < 0.02, "enable above 2% while retrying");
  env.AddVictim(700);
  env.RunVictims(kBound);
  return Finish(env, "not_found");
}

// Reset in the middle of a victim, with a victim request due in the first cycle after it
bool Reset(const Args& a) {
  Knobs k = Noisy();
  Env env(a.argc, a.argv, a.seed, k);
  env.SetGcNeeded(true);
  env.Reset(3);
  env.AddVictim(800);
  env.AddVictim(801);
  const uint64_t stop = 2000 + static_cast<uint64_t>(a.seed % 7) * 3000;
  for (uint64_t i = 0; i < stop; ++i) env.Tick();
  Expect(env, env.busy(), "GC busy when reset arrives");
  env.Reset(5);
  env.RunVictims(kBound * 4);
  Expect(env, env.first_cycle_quiet(), "ports quiet in reset and the first cycle after it");
  return Finish(env, "reset");
}

// Slow relocation commits keep curpgs above 0 for many polls, and lost groups
// force rescans, each with its own first poll
bool PollBackoff(const Args& a) {
  Knobs k;
  k.pgs_ready = 0.5;
  k.pgs_delay_max = 20;
  k.lu_ready = 0.7;
  k.read_lat_max = 200;
  k.upd_delay_min = 1000;
  k.upd_delay_max = 6000;
  k.p_upd_fail = 0.01;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  for (int i = 0; i < 3; ++i) env.AddVictim(850 + static_cast<uint32_t>(i));
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  const auto& s = env.stats;
  printf("poll_backoff: %llu polls, %llu first after a scan (closest %llu cycles), %llu after an answer "
         "(closest %llu cycles)\n",
         (unsigned long long)s.polls, (unsigned long long)s.polls_after_scan, (unsigned long long)s.min_scan_gap,
         (unsigned long long)s.polls_after_answer, (unsigned long long)s.min_answer_gap);
  Expect(env, s.polls_after_scan >= 3, "a first poll after every victim's scan");
  Expect(env, s.polls_after_answer >= 10, "repeated polls of a victim");
  return Finish(env, "poll_backoff");
}

// Always-ready environment: relocation rate and parallelism
bool Perf(const Args& a) {
  Knobs k;
  k.p_valid = 1.0;
  k.p_dup = 0.0;
  k.read_lat_min = 30;
  k.read_lat_max = 60;
  k.bg_lat_min = 10;
  k.bg_lat_max = 20;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(900);
  env.AddVictim(901);
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  const auto& s = env.stats;
  printf("perf: %llu LUs relocated in %llu scan cycles, %.1f LUs per 1,000 cycles\n",
         (unsigned long long)s.scan_relocs, (unsigned long long)s.scan_cycles,
         s.scan_cycles ? 1000.0 * double(s.scan_relocs) / double(s.scan_cycles) : 0.0);
  Expect(env, s.max_lookups_out == gc::kGcIds, "all eight background ids in flight");
  Expect(env, s.max_reads_out >= 32, "several tens of OOB reads in flight");
  return Finish(env, "perf");
}

// Slow flash: reads in flight reach all 64 tags
bool SlowFlash(const Args& a) {
  Knobs k;
  k.read_lat_min = 2000;
  k.read_lat_max = 4000;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(950);
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  Expect(env, env.stats.max_reads_out == 64, "64 OOB reads in flight");
  return Finish(env, "slow_flash");
}

// ENABLE low holds GC off; gc_needed low keeps the clock off
bool Disabled(const Args& a) {
  Knobs k;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  env.AddVictim(990);
  env.enable = false;
  env.SetGcNeeded(true);
  for (int i = 0; i < 5000; ++i) env.Tick();
  Expect(env, env.stats.reads == 0 && !env.busy(), "GC ran with ENABLE low");
  env.enable = true;
  env.SetGcNeeded(false);
  for (int i = 0; i < 5000; ++i) env.Tick();
  Expect(env, env.stats.clk_en_cycles <= 2, "enable high with nothing to do");
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  return Finish(env, "disabled");
}


uint64_t Serial(uint64_t stream, uint64_t count) { return (stream << 62) | count; }

// Small victims with checkpoints on, as recovery leaves them, so that a run
// holds several batches
Knobs AsideKnobs() {
  Knobs k;
  k.p_short = 1.0;
  k.blk_ready = 0.6;
  k.ckpt_lat_min = 20;
  k.ckpt_lat_max = 2000;
  return k;
}

// Each victim is set aside, GC asks at every 16th and goes on meanwhile, and
// one commit releases a whole batch
bool Aside(const Args& a) {
  Env env(a.argc, a.argv, a.seed, AsideKnobs());
  env.ckpt_on = true;
  env.Reset(4);
  for (uint32_t i = 0; i < 40; ++i) env.AddVictim(2000 + i);
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 8);
  const uint64_t asked = env.stats.ckpt_reqs;
  env.DrainAside(kBound);
  const auto& s = env.stats;
  printf("aside: %llu set aside, %llu requests, %llu commits, %llu taken, largest batch asked for %llu\n",
         (unsigned long long)s.set_aside, (unsigned long long)asked, (unsigned long long)s.commits,
         (unsigned long long)s.aside_taken, (unsigned long long)s.max_batch);
  Expect(env, s.set_aside == 40 && s.aside_taken == 40, "every victim set aside and taken once");
  Expect(env, s.erases == 0, "GC erased nothing itself");
  Expect(env, asked == 2, "two requests for 40 victims");
  Expect(env, s.max_batch >= 16, "a request once 16 waited");
  Expect(env, s.commits <= 3, "at most three commits for 40 victims");
  return Finish(env, "aside");
}

// Checkpoints that fail release nothing that was at or above its floor, and
// GC asks again after each end. Victims below their floors are released by a
// failure. A commit releases the rest.
bool AsideFail(const Args& a) {
  Knobs k = AsideKnobs();
  k.p_ckpt_fail = 1.0;
  Env env(a.argc, a.argv, a.seed, k);
  env.ckpt_on = true;
  env.Reset(4);
  for (int stream = 0; stream < 3; ++stream) env.floor[stream] = 0;
  for (uint32_t i = 0; i < 20; ++i) env.AddVictim(2100 + i);
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  for (uint64_t i = 0; i < kBound && env.stats.fails < 3; ++i) env.Tick();
  Expect(env, env.stats.fails >= 3, "three failed checkpoints");
  Expect(env, env.stats.aside_taken == 0, "nothing released by a failure while every victim was barred");
  Expect(env, env.stats.ckpt_reqs >= env.stats.fails, "a request after each failure");

  // Eight failures in a row end the hold on the drive-full rule. The bench
  // checks every cycle that it lasts until then.
  for (uint64_t i = 0; i < kBound * 4 && env.stats.fails < 9; ++i) env.Tick();
  Expect(env, env.stats.fails >= 9, "nine failed checkpoints");
  Expect(env, env.stats.hold_dropped > 0, "aside_o still high after eight failures in a row");

  // Victims below their floors go to the next failure's release
  for (int stream = 0; stream < 3; ++stream) env.floor[stream] = gc::kNoFloor;
  for (uint32_t i = 0; i < 8; ++i) env.AddVictim(2200 + i);
  const uint64_t fails = env.stats.fails;
  env.RunVictims(kBound * 4);
  for (uint64_t i = 0; i < kBound && (env.stats.fails < fails + 2 || env.stats.aside_taken < 8); ++i) env.Tick();
  Expect(env, env.stats.aside_taken == 8, "the eight victims below their floors released by a failure");
  Expect(env, env.AsideLeft() == 20, "the barred ones still waiting");
  env.DrainAside(kBound);
  Expect(env, env.stats.aside_taken == 28, "every victim taken after a commit");
  return Finish(env, "aside_fail");
}

// The block table loses its counts while GC collects: the victim in hand is
// scanned and polled but neither erased nor set aside, and no further victim
// is taken, until the counts are rebuilt
bool Lost(const Args& a) {
  for (bool ckpt : {false, true}) {
    Knobs k = AsideKnobs();
    Env env(a.argc, a.argv, a.seed + (ckpt ? 1 : 0), k);
    env.ckpt_on = ckpt;
    env.Reset(4);
    for (uint32_t i = 0; i < 4; ++i) env.AddVictim(2400 + i);
    env.SetGcNeeded(true);
    for (uint64_t i = 0; i < kBound && env.stats.reads == 0; ++i) env.Tick();
    env.lost = true;
    const uint64_t reads = env.stats.reads;
    for (uint64_t i = 0; i < 200000; ++i) env.Tick();
    const auto& s = env.stats;
    Expect(env, s.erases == 0 && s.set_aside == 0 && s.blk_ops == 0,
           "a victim freed with the counts lost (" + std::to_string(s.erases) + " erases, " +
               std::to_string(s.set_aside) + " set aside)");
    Expect(env, s.reads > reads, "the victim in hand was not read on");
    Expect(env, env.busy(), "GC let go of the victim in hand");
    const uint64_t victims_left = 3;
    int untouched = 0;
    for (int v = 0; v < env.num_victims(); ++v) untouched += env.victim(v).scans == 0;
    Expect(env, untouched == static_cast<int>(victims_left), "a further victim taken with the counts lost");
    env.lost = false;
    env.RunVictims(kBound * 4);
    if (ckpt) env.DrainAside(kBound);
    Expect(env, (ckpt ? s.aside_taken : s.erases) == 4, "the four victims freed after the counts came back");
    if (!Finish(env, ckpt ? "lost (checkpoints on)" : "lost")) return false;
  }
  return true;
}

// With the host waiting and no victim left, one set-aside PB is enough to ask
bool AsideStall(const Args& a) {
  Env env(a.argc, a.argv, a.seed, AsideKnobs());
  env.ckpt_on = true;
  env.host_stall = true;
  env.Reset(4);
  env.AddVictim(2300);
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  for (uint64_t i = 0; i < kBound && env.stats.aside_taken == 0; ++i) env.Tick();
  Expect(env, env.stats.ckpt_reqs == 1 && env.stats.max_batch == 1, "one request for one set-aside PB");
  Expect(env, env.stats.aside_taken == 1, "the victim taken after the commit");
  return Finish(env, "aside_stall");
}

// A pool with no PB for the streams makes GC ask with a few PBs set aside and
// the host not waiting
bool AsideDry(const Args& a) {
  Env env(a.argc, a.argv, a.seed, AsideKnobs());
  env.ckpt_on = true;
  env.Reset(4);
  for (uint32_t i = 0; i < 3; ++i) env.AddVictim(2350 + i);
  env.SetGcNeeded(true);
  env.RunVictims(kBound);
  for (uint64_t i = 0; i < 2000; ++i) env.Tick();
  Expect(env, env.stats.set_aside == 3 && env.stats.ckpt_reqs == 0, "no request for three set-aside PBs");
  env.pool_dry = true;
  for (uint64_t i = 0; i < kBound && env.stats.aside_taken < 3; ++i) env.Tick();
  Expect(env, env.stats.ckpt_reqs == 1 && env.stats.max_batch == 3, "one request for three set-aside PBs");
  Expect(env, env.stats.aside_taken == 3, "the victims taken after the commit");

  // With the pool still dry, the next victim is asked for once it is set aside
  env.AddVictim(2360);
  env.RunVictims(kBound);
  for (uint64_t i = 0; i < kBound && env.stats.aside_taken < 4; ++i) env.Tick();
  Expect(env, env.stats.ckpt_reqs == 2, "a second request for the fourth victim");
  Expect(env, env.stats.aside_taken == 4, "every victim taken");
  return Finish(env, "aside_dry");
}

// No checkpoint ends for a long time: the list fills, GC takes no more
// victims, and one commit releases all 32
bool AsideFull(const Args& a) {
  Knobs k = AsideKnobs();
  k.ckpt_lat_min = 1500000;
  k.ckpt_lat_max = 1500000;
  Env env(a.argc, a.argv, a.seed, k);
  env.ckpt_on = true;
  env.Reset(4);
  for (uint32_t i = 0; i < 36; ++i) env.AddVictim(2400 + i);
  env.SetGcNeeded(true);
  for (uint64_t i = 0; i < 1400000; ++i) env.Tick();
  Expect(env, env.stats.set_aside == 32, "GC stopped at a full list of 32, set aside " +
                                             std::to_string(env.stats.set_aside));
  Expect(env, env.stats.ckpt_reqs == 1, "one request");
  env.RunVictims(kBound * 4);
  env.DrainAside(kBound * 2);
  Expect(env, env.stats.aside_taken == 36, "every victim taken");
  return Finish(env, "aside_full");
}

// CKPT_ON falls with PBs set aside: GC erases them itself, and sets no later
// victim aside
bool AsideOff(const Args& a) {
  Knobs k = AsideKnobs();
  k.ckpt_lat_min = 1000000;
  k.ckpt_lat_max = 1000000;
  Env env(a.argc, a.argv, a.seed, k);
  env.ckpt_on = true;
  env.Reset(4);
  for (uint32_t i = 0; i < 10; ++i) env.AddVictim(2500 + i);
  env.SetGcNeeded(true);
  for (uint64_t i = 0; i < kBound * 4 && env.stats.set_aside < 5; ++i) env.Tick();
  env.SetGcNeeded(false);
  for (uint64_t i = 0; i < kBound && env.busy(); ++i) env.Tick();
  const uint64_t aside = env.stats.set_aside;
  env.ckpt_on = false;
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  for (uint64_t i = 0; i < kBound && env.AsideLeft() != 0; ++i) env.Tick();
  for (int i = 0; i < 2000; ++i) env.Tick();
  const auto& s = env.stats;
  Expect(env, s.own_releases == aside, "GC erased each of its " + std::to_string(aside) + " set-aside PBs");
  Expect(env, s.erases == 10, "ten erases in all");
  Expect(env, s.aside_taken == 0, "nothing offered to a checkpoint release");
  return Finish(env, "aside_off");
}

// Checkpoints GC did not ask for raise hold at random points of several
// victims; reads, lookups and relocations go on while it is high
bool Hold(const Args& a) {
  Knobs k = Noisy();
  k.p_hold = 0.002;
  k.ckpt_lat_min = 0;
  k.ckpt_lat_max = 0;
  k.quiet_stay_min = 50;
  k.quiet_stay_max = 2000;
  k.erase_lat_min = 200;
  k.erase_lat_max = 2000;
  Env env(a.argc, a.argv, a.seed, k);
  env.ckpt_on = true;
  env.Reset(4);
  for (int i = 0; i < 4; ++i) env.AddVictim(1100 + static_cast<uint32_t>(i));
  env.AddVictim(1104);  // and one more with nothing left to relocate
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  env.DrainAside(kBound);
  const auto& s = env.stats;
  printf("hold: %llu checkpoints, hold %llu cycles, quiet %llu cycles, %llu transfers in hold\n",
         (unsigned long long)s.ckpts, (unsigned long long)s.hold_cycles, (unsigned long long)s.quiet_cycles,
         (unsigned long long)s.work_in_hold);
  Expect(env, s.ckpts >= 20, "at least 20 checkpoints during the run");
  Expect(env, s.work_in_hold > 1000, "reads, lookups and relocations go on in hold");
  Expect(env, s.set_aside == 5 && s.aside_taken == 5 && s.blk_ops == 5, "every victim set aside and taken once");
  return Finish(env, "hold");
}

// A slow acknowledge and a long scrub program after the close
bool ScrubFence(const Args& a) {
  Knobs k = Noisy();
  k.ack_lat_min = 0;
  k.ack_lat_max = 3000;
  k.pending_min = 200;
  k.pending_max = 6000;
  k.p_pending = 0.3;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  for (int i = 0; i < 3; ++i) env.AddVictim(1200 + static_cast<uint32_t>(i));
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 4);
  const auto& s = env.stats;
  printf("scrub_fence: %llu fences, %llu closes, %llu cycles with the fence up\n", (unsigned long long)s.fences,
         (unsigned long long)s.closes, (unsigned long long)s.fence_wait_cycles);
  Expect(env, s.fences == 3 && s.closes == 3, "one fence and one close per victim");
  Expect(env, s.erases == 3, "every victim erased");
  return Finish(env, "scrub_fence");
}

// Everything at once: checkpoints that commit or fail, victims below and at
// their floors, holds, a slow fence, host races
bool CkptRandom(const Args& a) {
  Knobs k = Noisy();
  k.p_hold = 0.0005;
  k.p_ckpt_fail = 0.3;
  k.ack_lat_max = 500;
  k.pending_max = 1000;
  k.p_pending = 0.2;
  k.p_short = 0.5;
  Env env(a.argc, a.argv, a.seed, k);
  env.ckpt_on = true;
  env.Reset(4);
  for (uint32_t stream = 0; stream < 3; ++stream) {
    env.floor[stream] = Serial(stream, 100);
    env.next_floor[stream] = Serial(stream, 200);
  }
  for (uint32_t i = 0; i < 8; ++i) env.AddVictim(1300 + i, Serial(i % 3, 50 + 30 * i));
  env.SetGcNeeded(true);
  env.RunVictims(kBound * 8);
  env.DrainAside(kBound * 2);
  Expect(env, env.stats.set_aside == 8 && env.stats.aside_taken == 8, "every victim set aside and taken");
  printf("ckpt_random: %llu commits, %llu failures\n", (unsigned long long)env.stats.commits,
         (unsigned long long)env.stats.fails);
  return Finish(env, "ckpt_random");
}
}  // namespace

int main(int argc, char** argv) {
  std::string test = "basic";
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 10);
  }
  const std::map<std::string, std::function<bool(const Args&)>> tests = {
      {"basic", Basic},         {"random", Random},       {"races", Races},
      {"fence", Fence},         {"empty", Empty},         {"uncorrectable", Uncorrectable},
      {"uncorrectable_empty", UncorrectableEmpty}, {"erase_fail", EraseFail}, {"lookup_err", LookupErr}, {"lookup_err_once", LookupErrOnce}, {"update_fail", UpdateFail},
      {"not_found", NotFound},  {"reset", Reset},         {"poll_backoff", PollBackoff},
      {"perf", Perf},
      {"slow_flash", SlowFlash}, {"disabled", Disabled},
      {"aside", Aside},         {"aside_fail", AsideFail}, {"aside_stall", AsideStall},
      {"aside_full", AsideFull}, {"aside_dry", AsideDry}, {"aside_off", AsideOff},  {"hold", Hold},
      {"scrub_fence", ScrubFence},
      {"ckpt_random", CkptRandom}, {"short_victim", ShortVictim}, {"lost", Lost},
  };
  auto found = tests.find(test);
  if (found == tests.end()) {
    printf("FAIL unknown test %s\n", test.c_str());
    return 1;
  }
  printf("test %s seed %llu\n", test.c_str(), static_cast<unsigned long long>(seed));
  const bool ok = found->second(Args{argc, argv, seed});
  return ok ? 0 : 1;
}
