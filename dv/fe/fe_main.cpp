// Front-end tests: one per +test=NAME, on the seed given by +seed=N
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <iterator>
#include <map>
#include <string>

#include "fe_env.h"

using fe::Env;
using fe::Ev;
using fe::Knobs;
using fe::MakeLpn;

namespace {

constexpr int kLookup = 0;
constexpr int kWrite = 1;

struct Args {
  int argc;
  char** argv;
  uint64_t seed;
};

void Expect(Env& env, bool cond, const std::string& msg) {
  if (!cond) env.Fail(msg);
}

void ExpectGap(Env& env, const char* what, int64_t seen, int64_t expected) {
  if (seen != expected) {
    env.Fail(std::string(what) + ": " + std::to_string(seen) + " cycles, expected " + std::to_string(expected));
  }
}

int64_t Since(int64_t from, int64_t to) { return from < 0 || to < 0 ? -1 : to - from; }

// Runs until the traced event shows up, within a bound
int64_t WaitFor(Env& env, Ev kind, int id, uint64_t after, uint64_t bound, int cls = 0) {
  for (uint64_t i = 0; i <= bound && !env.fatal(); ++i) {
    const int64_t at = env.Find(kind, id, after, cls);
    if (at >= 0) return at;
    env.Tick();
  }
  env.Fail("event " + std::to_string(static_cast<int>(kind)) + " for id " + std::to_string(id) +
           " not seen within " + std::to_string(bound) + " cycles");
  return -1;
}

void ExpectAbsent(Env& env, Ev kind, int id, uint64_t after, uint64_t cycles, const char* what, int cls = 0) {
  env.Run(cycles);
  if (env.Find(kind, id, after, cls) >= 0) env.Fail(what);
}

// Deterministic environment: every ready high, fixed delays, no random work
Knobs QuietKnobs() {
  Knobs k;
  k.traffic = false;
  k.rsp_ready = 1.0;
  k.lkreq_ready = 1.0;
  k.bg_rsp_ready = 1.0;
  k.host_lu_ready = 1.0;
  k.commit_rate = 1.0;
  k.commit_err_rate = 0.0;
  k.unlock_delay_min = 3;
  k.unlock_delay_max = 3;
  k.rsp_delay_min = 0;
  k.rsp_delay_max = 0;
  k.rsp_with_unlock = 0.0;
  k.rel_delay_max = 1;
  k.rel_same_cycle = 0.0;
  k.size_delay_max = 1;
  k.size_with_req = 0.0;
  k.program_min = 5;
  k.program_max = 5;
  k.idle_timeout_min = 10;
  k.idle_timeout_max = 10;
  k.excl_hold_max = 0;
  k.flush_delay_max = 0;
  return k;
}

void Finish(Env& env) {
  env.Drain(100000);
  env.CheckIdleClockOff(16, 64);
}

// ---------------------------------------------------------------------------
// Random traffic against the model
// ---------------------------------------------------------------------------

int RunRandom(const Args& a, const Knobs& knobs, uint64_t cycles, uint64_t min_lookups) {
  Env env(a.argc, a.argv, a.seed, knobs);
  env.SetTrace(false);
  env.Reset(5);
  env.Run(cycles);
  Finish(env);
  const fe::Coverage& c = env.cov();
  Expect(env, c.lookups > min_lookups, "too few lookups to mean anything");
  Expect(env, c.bg_lookups > 0, "no background lookups");
  Expect(env, c.err_tag > 0 && c.err_range > 0, "tag or range errors not exercised");
  Expect(env, c.commits > 500, "too few commits");
  Expect(env, c.waited_behind_marker > 0, "no lookup waited behind a marker");
  Expect(env, c.excl_with_markers > 0, "no exclusive granted with markers queued");
  Expect(env, c.held_rewrites > 0, "no same-LPN rewrite was held");
  Expect(env, c.held_for_lookup > 0, "no write waited for an earlier lookup to its LPN");
  Expect(env, c.bg_past_marker > 0, "no background lookup passed a marker");
  Expect(env, c.flush_closes > 0, "the packer never closed a batch on flush_o");
  env.PrintCoverage();
  return env.errors();
}

int TestRandom(const Args& a) {
  Knobs k;
  k.disable_rate = 0.0005;
  return RunRandom(a, k, 150000, 3000);
}

// Few LBs and LPNs, heavy backpressure everywhere
int TestStress(const Args& a) {
  Knobs k;
  k.req_rate = 0.8;
  k.hot_lbs = 1;
  k.positions = 3;
  k.rsp_ready = 0.3;
  k.lkreq_ready = 0.3;
  k.bg_rate = 0.08;
  k.bg_rsp_ready = 0.3;
  k.host_lu_ready = 0.3;
  k.commit_rate = 0.3;
  k.rsp_with_unlock = 0.4;
  k.rel_same_cycle = 0.3;
  k.dummy_excl_rate = 0.01;
  k.excl_hold_max = 60;
  return RunRandom(a, k, 100000, 500);
}

// Batches close only when full or on flush_o, so lookups behind packed
// writes make progress only through the flush
int TestFlush(const Args& a) {
  Knobs k;
  k.timeout_close = false;
  k.write_frac = 0.6;
  Env env(a.argc, a.argv, a.seed, k);
  env.SetTrace(false);
  env.Reset(5);
  env.Run(80000);
  env.knobs.timeout_close = true;
  Finish(env);
  Expect(env, env.cov().flush_closes > 20, "too few batches closed on flush_o");
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// Idle latencies of the timing table
// ---------------------------------------------------------------------------

int TestLatency(const Args& a) {
  Knobs k = QuietKnobs();
  k.rsp_with_unlock = 1.0;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);

  // Lookup on an idle LB, its unlock and its response
  uint64_t t0 = env.cycle();
  env.PushRequest(kLookup, 5, MakeLpn(1, 7));
  const int64_t req = WaitFor(env, Ev::kReqFire, 5, t0, 20);
  const int64_t issue = WaitFor(env, Ev::kLkReqFirstValid, 5, t0, 50);
  ExpectGap(env, "lookup request to lookup_req_valid_o", Since(req, issue), 5);
  const int64_t unlock = WaitFor(env, Ev::kUnlockFire, 5, t0, 50);
  const int64_t lkrsp = WaitFor(env, Ev::kLkRspFire, 5, t0, 50);
  Expect(env, lkrsp >= 0 && lkrsp <= unlock, "result sent with its unlock was not taken with it");
  const int64_t rsp = WaitFor(env, Ev::kRspFirstValid, 5, t0, 50);
  ExpectGap(env, "unlock to xlt_rsp_valid_o of a result already taken", Since(unlock, rsp), 4);
  env.Run(30);

  // Result sent after its unlock
  t0 = env.cycle();
  env.knobs.rsp_with_unlock = 0.0;
  env.knobs.rsp_delay_min = 5;
  env.knobs.rsp_delay_max = 5;
  env.PushRequest(kLookup, 9, MakeLpn(1, 8));
  const int64_t lkrsp9 = WaitFor(env, Ev::kLkRspFire, 9, t0, 50);
  const int64_t rsp9 = WaitFor(env, Ev::kRspFirstValid, 9, t0, 50);
  ExpectGap(env, "lookup_rsp to xlt_rsp_valid_o", Since(lkrsp9, rsp9), 2);
  env.Run(30);

  // Refused request
  t0 = env.cycle();
  env.PushRequest(kLookup, 6, MakeLpn(env.knobs.lb_count, 0));
  const int64_t bad = WaitFor(env, Ev::kReqFire, 6, t0, 20);
  const int64_t bad_rsp = WaitFor(env, Ev::kRspFirstValid, 6, t0, 50);
  ExpectGap(env, "refused request to xlt_rsp_valid_o", Since(bad, bad_rsp), 3);
  env.Run(30);

  // Exclusive with no reader
  t0 = env.cycle();
  env.PushExcl(2, 4);
  const int64_t excl = WaitFor(env, Ev::kExclReqFire, -1, t0, 20);
  const int64_t gnt = WaitFor(env, Ev::kExclGnt, -1, t0, 50);
  ExpectGap(env, "excl_req to excl_gnt_o with no reader", Since(excl, gnt), 3);
  env.Run(30);

  // Exclusive waiting for the last unlock
  t0 = env.cycle();
  env.HoldUnlocks(true);
  env.PushRequest(kLookup, 7, MakeLpn(3, 1));
  WaitFor(env, Ev::kLkReqFire, 7, t0, 50);
  env.PushExcl(3, 4);
  WaitFor(env, Ev::kExclReqFire, -1, t0, 20);
  ExpectAbsent(env, Ev::kExclGnt, -1, t0, 30, "exclusive granted while a reader holds the LB");
  env.HoldUnlocks(false);
  const int64_t last_unlock = WaitFor(env, Ev::kUnlockFire, 7, t0, 20);
  const int64_t gnt2 = WaitFor(env, Ev::kExclGnt, -1, t0, 50);
  ExpectGap(env, "last unlock to excl_gnt_o", Since(last_unlock, gnt2), 3);
  env.Run(40);

  // Write: size to host_lu, commit to response
  t0 = env.cycle();
  env.knobs.auto_sizes = false;
  env.PushRequest(kWrite, 8, MakeLpn(4, 2));
  WaitFor(env, Ev::kReqFire, 8, t0, 20);
  env.Run(10);
  env.PushSize(8, 1200);
  const int64_t size = WaitFor(env, Ev::kSizeFire, 8, t0, 20);
  const int64_t lu = WaitFor(env, Ev::kHostLuFirstValid, 8, t0, 50);
  ExpectGap(env, "size to host_lu_valid_o", Since(size, lu), 3);
  const int64_t commit = WaitFor(env, Ev::kCommitFire, 8, t0, 200);
  const int64_t wrsp = WaitFor(env, Ev::kRspFirstValid, 8, t0, 200);
  ExpectGap(env, "commit to xlt_rsp_valid_o", Since(commit, wrsp), 3);

  Finish(env);
  return env.errors();
}

// ---------------------------------------------------------------------------
// DR3: a same-LPN rewrite with a third write in between, and sizes in reverse
// ---------------------------------------------------------------------------

int TestDr3(const Args& a) {
  Knobs k = QuietKnobs();
  k.auto_sizes = false;
  k.timeout_close = false;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);

  // Tag 1 writes X, tag 2 rewrites X, tag 3 writes Y, tag 4 looks X up
  const uint64_t x = MakeLpn(5, 10);
  const uint64_t y = MakeLpn(5, 11);
  uint64_t t0 = env.cycle();
  env.PushRequest(kWrite, 1, x);
  env.PushRequest(kWrite, 2, x);
  env.PushRequest(kWrite, 3, y);
  env.PushRequest(kLookup, 4, x);
  WaitFor(env, Ev::kReqFire, 4, t0, 40);
  env.Run(10);

  // Sizes in reverse order
  env.PushSize(3, 3000);
  env.Run(8);
  env.PushSize(2, 2000);
  env.Run(8);
  env.PushSize(1, 1000);

  // Tag 3 and tag 1 go to the packer, tag 2 is held for tag 1's commit
  const int64_t lu3 = WaitFor(env, Ev::kHostLuFirstValid, 3, t0, 100);
  const int64_t lu1 = WaitFor(env, Ev::kHostLuFirstValid, 1, t0, 100);
  Expect(env, lu3 >= 0 && lu1 > lu3, "tag 3 should reach the packer before tag 1");
  ExpectAbsent(env, Ev::kHostLuFirstValid, 2, t0, 4, "tag 2 reached the packer before tag 1 committed");

  // Tag 4 waits behind a packed write, so the packer is asked to flush; the
  // exclusive is granted with tag 2's marker still queued
  for (int tag = 1; tag <= 4; ++tag) WaitFor(env, Ev::kRspFire, tag, t0, 3000);
  const int64_t commit1 = env.Find(Ev::kCommitFire, 1, t0);
  const int64_t lu2 = env.Find(Ev::kHostLuFirstValid, 2, t0);
  const int64_t commit2 = env.Find(Ev::kCommitFire, 2, t0);
  const int64_t issue4 = env.Find(Ev::kLkReqFirstValid, 4, t0);
  Expect(env, commit1 >= 0 && lu2 > commit1, "tag 2 went to the packer before tag 1 committed");
  Expect(env, commit2 >= 0 && issue4 > commit2, "lookup of X granted before the rewrite committed");
  Expect(env, env.cov().excl_with_markers > 0, "no exclusive was granted with a marker queued");
  Expect(env, env.cov().flush_closes >= 2, "the packer was not asked to flush for the waiting lookup");

  // Eight writes to one LB with their sizes in reverse order
  env.knobs.timeout_close = true;
  t0 = env.cycle();
  for (int i = 0; i < 8; ++i) env.PushRequest(kWrite, 10 + i, MakeLpn(6, static_cast<uint32_t>(i)));
  env.PushRequest(kLookup, 20, MakeLpn(6, 3));
  WaitFor(env, Ev::kReqFire, 20, t0, 60);
  env.Run(5);
  for (int i = 7; i >= 0; --i) {
    env.PushSize(10 + i, static_cast<uint32_t>(500 + 100 * i));
    env.Run(8);
  }
  int64_t previous = -1;
  for (int i = 7; i >= 0; --i) {
    const int64_t lu = WaitFor(env, Ev::kHostLuFirstValid, 10 + i, t0, 200);
    Expect(env, lu > previous, "LUs did not reach the packer in the order of their sizes");
    previous = lu;
  }
  for (int i = 0; i < 8; ++i) WaitFor(env, Ev::kRspFire, 10 + i, t0, 3000);
  WaitFor(env, Ev::kRspFire, 20, t0, 3000);

  Finish(env);
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// A rewrite held behind a packed write closes the batch, with every tag in use
// and batches that close only when full or on flush_o
// ---------------------------------------------------------------------------

// Sends writes on tags 0 to 63, each size 1 to 20 cycles after its request
void WriteAllTags(Env& env, const uint64_t (&lpns)[fe::kNumTags]) {
  const uint64_t t0 = env.cycle();
  for (int tag = 0; tag < fe::kNumTags; ++tag) env.PushRequest(kWrite, tag, lpns[tag]);
  int64_t size_due[fe::kNumTags];
  std::fill(std::begin(size_due), std::end(size_due), -1);
  int sized = 0;
  for (uint64_t i = 0; i < 5000 && sized < fe::kNumTags && !env.fatal(); ++i) {
    for (int tag = 0; tag < fe::kNumTags; ++tag) {
      if (size_due[tag] == -1) {
        const int64_t fire = env.Find(Ev::kReqFire, tag, t0);
        if (fire >= 0) size_due[tag] = fire + env.rng.Range(1, 20);
      }
      if (size_due[tag] >= 0 && static_cast<uint64_t>(size_due[tag]) <= env.cycle()) {
        env.PushSize(tag, 4096);
        size_due[tag] = -2;
        ++sized;
      }
    }
    env.Tick();
  }
  Expect(env, sized == fe::kNumTags, "not every write request was taken");
}

int TestRewriteFlush(const Args& a) {
  Knobs k = QuietKnobs();
  k.auto_sizes = false;
  k.timeout_close = false;
  k.program_min = 200;
  k.program_max = 400;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);

  // A full batch closes by itself
  uint64_t lpns[fe::kNumTags];
  uint64_t t0 = env.cycle();
  for (int tag = 0; tag < fe::kNumTags; ++tag) lpns[tag] = 1000 + static_cast<uint64_t>(tag);
  WriteAllTags(env, lpns);
  for (int tag = 0; tag < fe::kNumTags; ++tag) WaitFor(env, Ev::kRspFire, tag, t0, 20000);
  Expect(env, env.cov().full_closes == 1 && env.cov().flush_closes == 0, "first batch not closed as full");
  env.Run(100);

  // The 41st write rewrites the first one's LPN and is held, so the batch
  // gets 63 LUs and no tag is left for a lookup. The held write closes the
  // batch, and once its LU is packed after the first write's commit, its own
  // batch too.
  constexpr int kRewrite = 40;
  t0 = env.cycle();
  for (int tag = 0; tag < fe::kNumTags; ++tag) lpns[tag] = 2000 + static_cast<uint64_t>(tag);
  lpns[kRewrite] = 2000;
  WriteAllTags(env, lpns);
  for (int tag = 0; tag < fe::kNumTags; ++tag) {
    if (tag != kRewrite) WaitFor(env, Ev::kRspFire, tag, t0, 20000);
  }
  const int64_t commit0 = env.Find(Ev::kCommitFire, 0, t0);
  const int64_t lu40 = WaitFor(env, Ev::kHostLuFirstValid, kRewrite, t0, 5000);
  Expect(env, commit0 >= 0 && lu40 > commit0, "the rewrite reached the packer before the first write committed");
  WaitFor(env, Ev::kRspFire, kRewrite, t0, 5000);

  // No batch but the first was full, and none timed out
  Expect(env, env.cov().full_closes == 1 && env.cov().timeout_closes == 0 && env.cov().flush_closes >= 2,
         "batches after the first did not close on flush_o");

  Finish(env);
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// Background lookups: past markers and a waiting exclusive, parked on a held one
// ---------------------------------------------------------------------------

int TestBackground(const Args& a) {
  Knobs k = QuietKnobs();
  k.auto_sizes = false;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);
  const uint32_t lb = 2;
  constexpr int64_t kBgBound = 12;

  // A write without its size leaves a marker; a host lookup waits behind it
  uint64_t t0 = env.cycle();
  env.PushRequest(kWrite, 1, MakeLpn(lb, 0));
  env.PushRequest(kLookup, 2, MakeLpn(lb, 0));
  WaitFor(env, Ev::kReqFire, 2, t0, 20);
  env.PushBg(3, MakeLpn(lb, 5));
  const int64_t bg3 = WaitFor(env, Ev::kBgReqFire, 3, t0, 20, fe::kBg);
  const int64_t issue3 = WaitFor(env, Ev::kLkReqFirstValid, 3, t0, 40, fe::kBg);
  Expect(env, Since(bg3, issue3) >= 0 && Since(bg3, issue3) <= kBgBound, "background lookup held by a marker");
  ExpectAbsent(env, Ev::kLkReqFirstValid, 2, t0, 40, "host lookup passed an uncommitted marker");

  // Host write stalled at the packer: background lookups still go through
  env.knobs.host_lu_ready = 0.0;
  env.PushSize(1, 4096);
  env.Run(20);
  for (int id = 4; id < 12; ++id) env.PushBg(id, MakeLpn(lb, static_cast<uint32_t>(id)));
  for (int id = 4; id < 12; ++id) WaitFor(env, Ev::kBgRspFire, id, t0, 300, fe::kBg);
  Expect(env, env.Find(Ev::kLkReqFirstValid, 2, t0) < 0, "host lookup passed a stalled write");
  env.knobs.host_lu_ready = 1.0;
  env.ClosePacker();
  WaitFor(env, Ev::kRspFire, 2, t0, 2000);
  WaitFor(env, Ev::kRspFire, 1, t0, 2000);
  env.Run(40);

  // A background lookup behind a waiting exclusive is parked until its release
  t0 = env.cycle();
  env.HoldUnlocks(true);
  env.PushBg(4, MakeLpn(lb, 1));
  WaitFor(env, Ev::kLkReqFire, 4, t0, 40, fe::kBg);
  env.PushExcl(lb, 40);
  WaitFor(env, Ev::kExclReqFire, -1, t0, 20);
  env.Run(5);
  env.PushBg(5, MakeLpn(lb, 2));
  WaitFor(env, Ev::kBgReqFire, 5, t0, 20, fe::kBg);
  ExpectAbsent(env, Ev::kLkReqFirstValid, 5, t0, 40, "background lookup passed a waiting exclusive", fe::kBg);
  Expect(env, env.Find(Ev::kExclGnt, -1, t0) < 0, "exclusive granted while readers hold the LB");

  // Parked while the exclusive is held too, and both woken by its release
  env.HoldUnlocks(false);
  const int64_t gnt = WaitFor(env, Ev::kExclGnt, -1, t0, 100);
  env.PushBg(6, MakeLpn(lb, 3));
  WaitFor(env, Ev::kBgReqFire, 6, t0, 20, fe::kBg);
  const int64_t rel = WaitFor(env, Ev::kExclRel, static_cast<int>(lb), t0, 200);
  const int64_t issue5 = WaitFor(env, Ev::kLkReqFirstValid, 5, t0, 100, fe::kBg);
  const int64_t issue6 = WaitFor(env, Ev::kLkReqFirstValid, 6, t0, 100, fe::kBg);
  Expect(env, gnt >= 0 && rel > gnt && issue5 > rel && issue6 > rel,
         "background lookup granted while the exclusive waited or was held");
  Expect(env, Since(rel, issue5) <= kBgBound && Since(rel, issue6) <= kBgBound,
         "parked background lookup not woken by the release");

  Expect(env, env.cov().bg_past_marker > 0, "no background lookup passed a marker");
  Finish(env);
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// Drive full
// ---------------------------------------------------------------------------

// Writes taken in the cycle after drive_full_i was high are answered
// RspErrFull; lookups, tag and range errors are not affected, and writes go
// on once it falls
int TestFull(const Args& a) {
  Knobs k = QuietKnobs();
  k.auto_release = false;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);
  const uint32_t count = env.knobs.lb_count;

  env.SetDriveFull(true);
  env.Run(1);
  uint64_t t0 = env.cycle();
  env.PushRequest(kWrite, 1, MakeLpn(0, 1));
  env.PushRequest(kLookup, 2, MakeLpn(0, 1));
  env.PushRequest(kWrite, 3, MakeLpn(count, 0));
  env.PushRequest(kWrite, 1, MakeLpn(1, 1));
  for (int tag = 1; tag <= 3; ++tag) WaitFor(env, Ev::kRspFire, tag, t0, 300);
  Expect(env, env.tag(1).expect.status == fe::kRspErrFull, "write while full not answered RspErrFull");
  Expect(env, env.tag(2).expect.status != fe::kRspErrFull, "lookup answered RspErrFull");
  Expect(env, env.tag(3).expect.status == fe::kRspErrRange, "range error not checked before the full state");
  const uint64_t latency = env.tag(1).rsp_cycle - env.tag(1).accept_cycle;
  Expect(env, latency <= 16, "RspErrFull " + std::to_string(latency) + " cycles after the request");

  // A refused write keeps its tag until the release
  env.Run(20);
  for (int tag = 1; tag <= 3; ++tag) env.PushRelease(tag);
  env.Run(20);
  env.SetDriveFull(false);
  env.Run(1);
  t0 = env.cycle();
  env.PushRequest(kWrite, 1, MakeLpn(0, 2));
  WaitFor(env, Ev::kRspFire, 1, t0, 3000);
  Expect(env, env.tag(1).expect.status != fe::kRspErrFull, "write refused after the full state fell");

  env.knobs.auto_release = true;
  for (int tag = 0; tag < fe::kNumTags; ++tag) {
    if (env.tag(tag).state == fe::TagState::kDone) env.PushRelease(tag);
  }
  env.Drain(5000);
  Expect(env, env.cov().err_full == 1, "full refusals: " + std::to_string(env.cov().err_full) + ", injected 1");

  // Then at random under traffic
  env.knobs = Knobs{};
  env.knobs.full_rate = 0.01;
  env.Run(20000);
  env.SetDriveFull(false);
  env.knobs.full_rate = 0.0;
  env.Drain(20000);
  Expect(env, env.cov().err_full > 20, "full refusals under traffic: " + std::to_string(env.cov().err_full));
  Finish(env);
  return env.errors();
}

// ---------------------------------------------------------------------------
// Errors
// ---------------------------------------------------------------------------

int TestErrors(const Args& a) {
  Knobs k = QuietKnobs();
  k.auto_release = false;
  k.auto_sizes = false;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);
  const uint32_t count = env.knobs.lb_count;

  // LBN range
  uint64_t t0 = env.cycle();
  env.PushRequest(kLookup, 1, MakeLpn(count, 0));
  env.PushRequest(kWrite, 2, MakeLpn(fe::kMaxLbn, 1023));
  env.PushRequest(kLookup, 3, MakeLpn(count - 1, 1023));
  for (int tag = 1; tag <= 3; ++tag) WaitFor(env, Ev::kRspFire, tag, t0, 200);
  Expect(env, env.tag(1).expect.status == fe::kRspErrRange && env.tag(2).expect.status == fe::kRspErrRange,
         "range errors not predicted");

  // A refused tag stays in use until released
  t0 = env.cycle();
  env.PushRequest(kLookup, 1, MakeLpn(0, 0));
  env.Run(20);
  env.PushRelease(1);
  env.PushRelease(2);
  env.PushRelease(3);
  env.Run(20);

  // Tag in use while queued, while waiting for its size and when done
  t0 = env.cycle();
  env.HoldUnlocks(true);
  env.PushRequest(kLookup, 4, MakeLpn(1, 1));
  env.PushRequest(kWrite, 4, MakeLpn(1, 2));
  env.PushRequest(kWrite, 5, MakeLpn(1, 3));
  env.PushRequest(kLookup, 5, MakeLpn(1, 3));
  env.Run(30);
  env.HoldUnlocks(false);
  WaitFor(env, Ev::kRspFire, 4, t0, 200);
  env.Run(10);
  env.PushRequest(kLookup, 4, MakeLpn(1, 1));
  env.Run(20);

  // Request and release of one done tag in one cycle
  env.PushRequest(kLookup, 4, MakeLpn(1, 4));
  env.PushRelease(4);
  env.Run(20);
  Expect(env, env.tag(4).state == fe::TagState::kFree, "tag 4 not freed by its release");

  // Sizes: for a free tag, for a lookup, twice for a write, with its own write
  t0 = env.cycle();
  env.PushSize(30, 100);
  env.Run(4);
  env.PushRequest(kLookup, 6, MakeLpn(2, 0));
  WaitFor(env, Ev::kReqFire, 6, t0, 20);
  env.PushSize(6, 100);
  env.Run(4);
  env.PushSize(5, 700);
  env.Run(4);
  env.PushSize(5, 800);
  env.Run(4);
  env.PushRequest(kWrite, 7, MakeLpn(2, 1));
  env.PushSize(7, 900);
  env.Run(10);
  Expect(env, env.tag(7).state == fe::TagState::kWriteWaitSize, "a size in the cycle of its write was taken");
  env.PushSize(7, 901);

  // Releases: free tag, before the response, then the proper one
  env.PushRelease(40);
  env.Run(4);
  env.HoldUnlocks(true);
  env.PushRequest(kLookup, 8, MakeLpn(3, 0));
  WaitFor(env, Ev::kLkReqFire, 8, t0, 40);
  env.PushRelease(8);
  env.Run(10);
  env.HoldUnlocks(false);
  WaitFor(env, Ev::kRspFire, 8, t0, 100);
  env.PushRelease(8);
  env.Run(10);

  // Everything left completes and is released
  env.knobs.auto_release = true;
  env.knobs.auto_sizes = true;
  for (int tag = 0; tag < fe::kNumTags; ++tag) {
    if (env.tag(tag).state == fe::TagState::kDone) env.PushRelease(tag);
  }
  env.Drain(5000);
  const fe::Coverage& c = env.cov();
  Expect(env, c.err_range == 2, "range errors: " + std::to_string(c.err_range) + ", injected 2");
  Expect(env, c.err_tag == 5, "tag errors: " + std::to_string(c.err_tag) + ", injected 5");
  Expect(env, c.bad_size == 4, "dropped sizes: " + std::to_string(c.bad_size) + ", injected 4");
  Expect(env, c.bad_release == 2, "dropped releases: " + std::to_string(c.bad_release) + ", injected 2");

  // Then the same errors at random under traffic
  env.knobs = Knobs{};
  env.knobs.errtag_rate = 0.15;
  env.knobs.range_rate = 0.1;
  env.knobs.bad_rel_rate = 0.05;
  env.knobs.bad_size_rate = 0.05;
  env.knobs.size_with_req = 0.1;
  env.SetTrace(false);
  env.Run(30000);
  Finish(env);
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// Reset in mid-traffic, and accesses in the first cycle after it
// ---------------------------------------------------------------------------

int TestReset(const Args& a) {
  Knobs k;
  k.req_rate = 0.6;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(4);
  for (int round = 0; round < 16 && !env.fatal(); ++round) {
    env.Run(static_cast<uint64_t>(env.rng.Range(200, 3000)));
    env.Reset(env.rng.Range(1, 4));

    // Every host channel and the two engine channels that can start work
    const uint64_t t0 = env.cycle();
    const int tag = env.rng.Range(0, fe::kNumTags - 1);
    env.PushRequest(round % 2, tag, MakeLpn(static_cast<uint32_t>(round % 3), 0));
    if (round % 4 == 1) env.PushRelease((tag + 1) % fe::kNumTags);
    if (round % 4 == 2) env.PushSize((tag + 2) % fe::kNumTags, 64);
    if (round % 4 == 3) env.PushBg(round % fe::kNumBgIds, MakeLpn(1, 1));
    if (round % 4 == 0) env.PushExcl(2, 5);
    const int64_t req = WaitFor(env, Ev::kReqFire, tag, t0, 10);
    ExpectGap(env, "request from the first cycle after reset accepted after", Since(static_cast<int64_t>(t0), req), 1);
    if (round % 4 == 3) WaitFor(env, Ev::kBgRspFire, round % fe::kNumBgIds, t0, 500, fe::kBg);
    if (round % 4 == 0) WaitFor(env, Ev::kExclGnt, -1, t0, 50);
    WaitFor(env, Ev::kRspFire, tag, t0, 20000);
  }
  Finish(env);
  Expect(env, env.cov().resets >= 17, "resets missing");
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// Clock enable low when idle, and with work that only waits
// ---------------------------------------------------------------------------

int TestClockEnable(const Args& a) {
  Knobs k = QuietKnobs();
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.CheckIdleClockOff(8, 200);

  // Tags done but not released, an LU held by the packer and a lookup behind it
  env.knobs.auto_release = false;
  env.knobs.flush_close = false;
  env.knobs.timeout_close = false;
  uint64_t t0 = env.cycle();
  env.PushRequest(kLookup, 1, MakeLpn(0, 0));
  env.PushRequest(kWrite, 2, MakeLpn(1, 0));
  env.PushRequest(kLookup, 3, MakeLpn(1, 0));
  env.PushRequest(kWrite, 4, MakeLpn(2, 0));
  WaitFor(env, Ev::kRspFire, 1, t0, 200);
  WaitFor(env, Ev::kHostLuFirstValid, 2, t0, 200);
  env.Run(40);
  Expect(env, env.tag(3).state == fe::TagState::kLookupQueued, "lookup behind a packed write was not waiting");
  env.CheckIdleClockOff(16, 300);

  // Work resumes from the gated state
  env.knobs.auto_release = true;
  env.knobs.timeout_close = true;
  env.PushRelease(1);
  Finish(env);
  const uint64_t busy = env.cov().clk_en_cycles;
  Expect(env, busy > 0 && busy < env.cycle() / 4, "clock enable high for most of an idle test");
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// Every write is carried out: its marker holds back a later lookup to its LPN
// until the commit, its size is taken and its response comes from the commit
// ---------------------------------------------------------------------------

int TestWrites(const Args& a) {
  Knobs k = QuietKnobs();
  k.auto_sizes = false;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);

  uint64_t t0 = env.cycle();
  env.PushRequest(kWrite, 1, MakeLpn(3, 3));
  WaitFor(env, Ev::kReqFire, 1, t0, 10);
  env.PushRequest(kLookup, 2, MakeLpn(3, 3));
  WaitFor(env, Ev::kReqFire, 2, t0, 10);
  ExpectAbsent(env, Ev::kLkReqFirstValid, 2, t0, 40, "lookup passed the marker of a write waiting for its size");
  Expect(env, env.tag(1).state == fe::TagState::kWriteWaitSize, "write not waiting for its size");
  env.PushSize(1, 100);
  WaitFor(env, Ev::kSizeFire, 1, t0, 20);
  const int64_t commit = WaitFor(env, Ev::kCommitFire, 1, t0, 2000);
  const int64_t issue = WaitFor(env, Ev::kLkReqFirstValid, 2, t0, 2000);
  Expect(env, commit >= 0 && issue > commit, "lookup sent before the write to its LPN committed");
  WaitFor(env, Ev::kRspFire, 1, t0, 200);
  WaitFor(env, Ev::kRspFire, 2, t0, 200);
  Expect(env, env.cov().bad_size == 0, "the size of a waiting write was dropped");
  env.Drain(2000);

  // Random traffic, mostly writes
  env.knobs = Knobs{};
  env.knobs.write_frac = 0.8;
  env.SetTrace(false);
  env.Run(60000);
  Finish(env);
  const fe::Coverage& c = env.cov();
  Expect(env, c.writes > 2000 && c.commits > 2000, "too few writes carried out");
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// A steady stream of background lookups to one LB does not hold off an
// exclusive request waiting on it
// ---------------------------------------------------------------------------

int TestExclBound(const Args& a) {
  Knobs k = QuietKnobs();
  k.unlock_delay_min = 20;
  k.unlock_delay_max = 20;
  k.excl_hold_max = 10;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);
  const uint32_t lb = 4;

  // Every background id asks again as soon as it is free
  bool pending[fe::kNumBgIds] = {};
  uint64_t pushed[fe::kNumBgIds] = {};
  bool feeding = true;
  auto step = [&]() {
    for (int id = 0; id < fe::kNumBgIds && feeding; ++id) {
      if (pending[id] && env.Find(Ev::kBgReqFire, id, pushed[id], fe::kBg) >= 0) pending[id] = false;
      if (!pending[id] && env.bg(id).state == fe::BgState::kFree) {
        env.PushBg(id, MakeLpn(lb, static_cast<uint32_t>(id)));
        pending[id] = true;
        pushed[id] = env.cycle();
      }
    }
    env.Tick();
  };
  for (int i = 0; i < 400; ++i) step();
  const uint64_t t0 = env.cycle();
  Expect(env, env.FindLast(Ev::kLkReqFire, -1, t0 - 100, t0, fe::kBg) >= 0, "the background stream is not running");

  // Exclusive request in the middle of the stream
  for (int round = 0; round < 3 && !env.fatal(); ++round) {
    const uint64_t start = env.cycle();
    env.PushExcl(lb, 10);
    int64_t excl = -1;
    int64_t gnt = -1;
    for (int i = 0; i < 2000 && gnt < 0 && !env.fatal(); ++i) {
      step();
      if (excl < 0) excl = env.Find(Ev::kExclReqFire, -1, start);
      gnt = env.Find(Ev::kExclGnt, -1, start);
    }
    if (gnt < 0) {
      env.Fail("exclusive request held off by the background stream");
      break;
    }

    // The grant follows the last unlock on the LB within the stated bound,
    // and background lookups kept coming while the request waited
    const int64_t unlock = env.FindLast(Ev::kUnlockFire, -1, static_cast<uint64_t>(excl), static_cast<uint64_t>(gnt), fe::kBg);
    const int64_t from = std::max(excl, unlock);
    Expect(env, gnt - from <= 16, "exclusive granted " + std::to_string(gnt - from) + " cycles after the last unlock");
    Expect(env, env.FindLast(Ev::kBgReqFire, -1, static_cast<uint64_t>(excl), static_cast<uint64_t>(gnt), fe::kBg) > excl,
           "no background lookup arrived while the exclusive waited");
    printf("  round %d: excl_req at %lld, last unlock %lld, excl_gnt %lld\n", round, static_cast<long long>(excl),
           static_cast<long long>(unlock), static_cast<long long>(gnt));

    // Parked lookups go after the release
    const int64_t rel = WaitFor(env, Ev::kExclRel, static_cast<int>(lb), start, 200);
    for (int i = 0; i < 100; ++i) step();
    Expect(env, env.Find(Ev::kLkReqFire, -1, static_cast<uint64_t>(rel), fe::kBg) >= 0,
           "background stream not resumed after the release");
  }

  feeding = false;
  Finish(env);
  env.PrintCoverage();
  return env.errors();
}

// ---------------------------------------------------------------------------
// Every lock entry in use at once: 64 host lookups, 16 background lookups and
// two exclusives, each on an LB of its own, all held before the first unlock
// ---------------------------------------------------------------------------

int TestLockFull(const Args& a) {
  Knobs k = QuietKnobs();
  k.lb_count = 200;
  k.unlock_delay_min = 600;
  k.unlock_delay_max = 600;
  Env env(a.argc, a.argv, a.seed, k);
  env.Reset(3);
  env.Run(10);
  const uint64_t t0 = env.cycle();

  constexpr uint32_t kExclLbs = 2;
  for (uint32_t lb = 0; lb < kExclLbs; ++lb) env.PushExcl(100 + lb, 800);
  for (int tag = 0; tag < fe::kNumTags; ++tag) env.PushRequest(kLookup, tag, MakeLpn(static_cast<uint32_t>(tag), 1));
  for (int id = 0; id < fe::kNumBgIds; ++id) env.PushBg(id, MakeLpn(static_cast<uint32_t>(fe::kNumTags + id), 2));

  // Each lookup reaches the lookup engine, and no unlock comes before the last
  for (int tag = 0; tag < fe::kNumTags; ++tag) WaitFor(env, Ev::kLkReqFire, tag, t0, 500);
  for (int id = 0; id < fe::kNumBgIds; ++id) WaitFor(env, Ev::kLkReqFire, id, t0, 500, fe::kBg);
  for (int i = 0; i < 500 && env.cov().excl_grants < kExclLbs && !env.fatal(); ++i) env.Tick();
  Expect(env, env.cov().excl_grants == kExclLbs, "the exclusives were not both granted");
  Expect(env, env.Find(Ev::kUnlockFire, -1, t0) < 0 && env.Find(Ev::kUnlockFire, -1, t0, fe::kBg) < 0,
         "a lock was released before every entry was taken");

  Finish(env);
  return env.errors();
}

}  // namespace

int main(int argc, char** argv) {
  std::string test = "fe_random";
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (strncmp(argv[i], "+seed=", 6) == 0) seed = strtoull(argv[i] + 6, nullptr, 10);
  }
  const Args args{argc, argv, seed};

  const std::map<std::string, int (*)(const Args&)> tests = {
      {"fe_random", TestRandom},   {"fe_stress", TestStress},     {"fe_flush", TestFlush},
      {"fe_latency", TestLatency}, {"fe_dr3", TestDr3},           {"fe_background", TestBackground},
      {"fe_errors", TestErrors},   {"fe_reset", TestReset},       {"fe_clock_enable", TestClockEnable},
      {"fe_writes", TestWrites},   {"fe_excl_bound", TestExclBound}, {"fe_lock_full", TestLockFull},
      {"fe_full", TestFull},       {"fe_rewrite_flush", TestRewriteFlush},
  };
  auto it = tests.find(test);
  int errors = 1;
  if (it == tests.end()) {
    printf("unknown test %s\n", test.c_str());
  } else {
    errors = it->second(args);
  }
  printf("%s %s seed=%llu\n", errors == 0 ? "PASS" : "FAIL", test.c_str(), static_cast<unsigned long long>(seed));
  return errors == 0 ? 0 : 1;
}
