// Top-level tests of batch closing, GC errors, offline tokens, checkpoint retries and bad-PB counts
#include <algorithm>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vthb_top.h"
#include "ckpt_bench.h"
#include "sys_bench.h"
#include "thb_regs.h"

namespace thb::top {

namespace {

using Bench = sys::SysBench;
using sys::lpn_text;
using sys::place;

constexpr unsigned kLuBytes = 4096;

// Every write the host sent was answered, and every write answered RspOk
// resolves to its latest version (the lookups of check_invariants)
void check_all_answered(Bench& bench) {
  const uint64_t answered = bench.writes_ok() + bench.refusals().size();
  bench.check(answered == bench.writes_accepted(),
              std::to_string(bench.writes_accepted()) + " writes accepted, " +
                  std::to_string(answered) + " answered");
}

void finish(Bench& bench) {
  bench.set_gc_threshold(0);
  bench.check_invariants();
  check_all_answered(bench);
}

// Host writes of whole LUs to positions first to last of an LB, in LPN order
void write_range(Bench& bench, uint32_t lbn, unsigned first, unsigned last) {
  for (unsigned p = first; p <= last; ++p) bench.write(lpn_of(lbn, p), kLuBytes);
}

// The PBs the committed LPNs of an LB resolve to, with their counts
std::map<uint64_t, unsigned> pbs_of(const Bench& bench, uint32_t lbn) {
  std::map<uint64_t, unsigned> count;
  for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
    const ref::Location location = bench.committed(lpn_of(lbn, p));
    if (location.mapped) ++count[location.pua >> 10];
  }
  return count;
}

unsigned live_in(const Bench& bench, uint64_t pb, uint32_t lb_count) {
  unsigned live = 0;
  for (uint32_t lbn = 0; lbn < lb_count; ++lbn) {
    for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
      const ref::Location location = bench.committed(lpn_of(lbn, p));
      live += location.mapped && (location.pua >> 10) == pb;
    }
  }
  return live;
}

}  // namespace

// ---------------------------------------------------------------------------
// A held rewrite in a batch that never times out
// ---------------------------------------------------------------------------

// With BATCH_TIMEOUT 0 a host batch closes on 64 LUs, a lookup behind it, a
// checkpoint or GC's close. A second write to an LPN is held from the packer
// until the first commits, so a burst of 64 writes with one rewrite puts only
// 63 LUs in the batch, and the first write to that LPN must still commit.
int test_batch_hold_close(const Args& args) {
  sys::Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 16;
  drive.reserve = 2;
  drive.gc_threshold = 0;
  drive.batch_timeout = 0;
  drive.watchdog = 400000;
  drive.max_cycles = 2000000;
  return sys::run_bench("batch_hold_close", args, drive, [](Bench& bench) {
    bench.traffic.size_delay_min = 1;
    bench.traffic.size_delay_max = 20;
    bench.format();

    // Bound on answering a burst: two batches in turn (the burst and the held
    // rewrite), each at most 64 PUs programmed one after another at the flash
    // model's longest program time of 120 cycles, and 2,000 cycles for the
    // commit of its groups. That is 2 * (64 * 120 + 2,000) = 19,360 cycles.
    constexpr uint64_t kBurstBound = 2 * (64 * 120 + 2000);

    // 64 LUs fill the batch
    uint64_t start = bench.now();
    for (unsigned i = 0; i < 64; ++i) bench.write(1000 + i, kLuBytes);
    if (!bench.run_until([&] { return bench.host_idle(); }, kBurstBound)) {
      bench.fail("a full batch of 64 writes not answered and released within " +
                 std::to_string(kBurstBound) + " cycles");
      throw TestAbort{};
    }
    bench.report("full batch answered and released in " + std::to_string(bench.now() - start) +
                 " cycles");

    // The 41st write goes to LPN 2000 again
    start = bench.now();
    for (unsigned i = 0; i < 64; ++i) bench.write(i == 40 ? 2000 : 2000 + i, kLuBytes);
    if (!bench.run_until([&] { return bench.host_idle(); }, kBurstBound)) {
      const uint32_t status = bench.read_reg(THB_REG_STATUS);
      bench.fail(std::to_string(bench.outstanding()) + " of 64 writes with a rewrite of LPN 2000 " +
                 "not answered within " + std::to_string(kBurstBound) + " cycles (STATUS " +
                 sys::hex(status) + ")");
      throw TestAbort{};
    }
    bench.report("burst with a rewrite answered and released in " +
                 std::to_string(bench.now() - start) + " cycles");
    finish(bench);
  });
}

// ---------------------------------------------------------------------------
// An uncorrectable OOB read in the middle of a scan
// ---------------------------------------------------------------------------

// GC takes B, whose OOB reads complete slowly, and one of them reads
// uncorrectable while later units are still to be read. The reads must stop
// there, B alone is retired, C (emptied during B's scan) is erased without a
// read, and every later victim is read from unit 0.
int test_gc_unc_next(const Args& args) {
  sys::Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 10;
  drive.reserve = 2;
  drive.gc_threshold = 0;
  drive.batch_timeout = 32;
  drive.watchdog = 400000;
  drive.max_cycles = 4000000;
  return sys::run_bench("gc_unc_next", args, drive, [](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.traffic.size_in_order = true;
    bench.format();

    // LBs 0, 1 and 2 in PBs A, B and C
    for (uint32_t lbn = 0; lbn < 3; ++lbn) write_range(bench, lbn, 0, ref::kLusPerLb - 1);
    bench.drain(2000000);
    std::vector<uint64_t> pb_of_lb;
    for (uint32_t lbn = 0; lbn < 3; ++lbn) {
      const std::map<uint64_t, unsigned> pbs = pbs_of(bench, lbn);
      if (pbs.size() != 1) {
        bench.fail("LB " + std::to_string(lbn) + " is not in one PB after its fill");
        throw TestAbort{};
      }
      pb_of_lb.push_back(pbs.begin()->first);
    }
    const uint64_t a = pb_of_lb[0];
    const uint64_t b = pb_of_lb[1];
    const uint64_t c = pb_of_lb[2];

    // B keeps 256 live LUs and A 600
    write_range(bench, 0, 600, ref::kLusPerLb - 1);
    write_range(bench, 1, 0, 767);
    bench.drain(2000000);
    bench.check(live_in(bench, a, 3) == 600 && live_in(bench, b, 3) == 256,
                "PB A keeps " + std::to_string(live_in(bench, a, 3)) + " live LUs and B " +
                    std::to_string(live_in(bench, b, 3)) + ", want 600 and 256");

    // One unit of B between 850 and 950 reads uncorrectable
    const unsigned bad_unit = 850 + static_cast<unsigned>(bench.env.random() % 101);
    const uint64_t bad_pua = (b << 10) | bad_unit;
    if (!bench.flash.make_unreadable(bad_pua)) {
      bench.fail(place(bad_pua, 0) + " holds no program to make unreadable");
      throw TestAbort{};
    }
    bench.report("PBs A " + std::to_string(a) + ", B " + std::to_string(b) + ", C " +
                 std::to_string(c) + "; " + place(bad_pua, 0) + " reads uncorrectable");

    // Every GC read, in order, with the cycle it left
    struct GcRead {
      uint64_t pua;
      uint64_t at;
    };
    std::vector<GcRead> reads;
    uint64_t failed_at = 0;
    unsigned issued_at_failure = 0;  // highest unit of B read when the failure came back
    uint64_t c_erased_at = 0;
    bench.before_command = [&](const FlashCmd& cmd) {
      if ((cmd.id >> 6) == sys::kClientGc && cmd.op == kFlashReadOob) {
        reads.push_back({cmd.pua, bench.now()});
      }
      if ((cmd.id >> 6) == sys::kClientGc && cmd.op == kFlashErase && (cmd.pua >> 10) == c &&
          c_erased_at == 0) {
        c_erased_at = bench.now();
      }
    };
    bench.on_completion = [&](const FlashCmd& cmd, unsigned status) {
      if (cmd.op != kFlashReadOob || cmd.pua != bad_pua || failed_at != 0) return;
      bench.check(status == kFlashUncorrectable,
                  place(bad_pua, 0) + " completed with status " + std::to_string(status));
      failed_at = bench.now();
      for (const GcRead& read : reads) {
        if ((read.pua >> 10) == b) {
          issued_at_failure = std::max(issued_at_failure, static_cast<unsigned>(read.pua & 1023));
        }
      }
    };

    // OOB reads take 1,500 to 2,000 cycles from here on, and GC wants PBs
    bench.flash.config().read_min = 1500;
    bench.flash.config().read_max = 2000;
    const uint32_t bad_before = bench.read_reg(THB_REG_BAD_BLOCKS);
    bench.set_gc_threshold(10);
    auto read_of = [&](uint64_t pb) {
      return std::any_of(reads.begin(), reads.end(),
                         [pb](const GcRead& read) { return (read.pua >> 10) == pb; });
    };
    if (!bench.run_until([&] { return !reads.empty(); }, 400000)) {
      bench.fail("GC read nothing");
      throw TestAbort{};
    }
    bench.check((reads.front().pua >> 10) == b,
                "GC's first victim is PB " + std::to_string(reads.front().pua >> 10) +
                    ", want B (PB " + std::to_string(b) + ")");

    // LB 2 again, so that C empties while B is scanned
    write_range(bench, 2, 0, ref::kLusPerLb - 1);
    bench.drain(2000000);
    const uint64_t lb2_done = bench.now();
    if (!bench.run_until([&] { return failed_at != 0; }, 400000)) {
      bench.fail("the read of " + place(bad_pua, 0) + " never completed");
      throw TestAbort{};
    }
    bench.report("LB 2 rewritten by cycle " + std::to_string(lb2_done) + ", read of " +
                 place(bad_pua, 0) + " failed in cycle " + std::to_string(failed_at) +
                 " with unit " + std::to_string(issued_at_failure) + " of B read");
    bench.check(lb2_done < failed_at, "LB 2 was not rewritten before B's read failed");
    bench.check(issued_at_failure < ref::kLusPerLb - 1,
                "every unit of B was read before the failure came back, so the case was not hit");

    // GC goes on with C and then A
    bench.run_until([&] { return c_erased_at != 0 && bench.erased(a); }, 1500000);
    bench.set_gc_threshold(0);
    bench.settle(4000, 1500000);

    // Reads stop at the failure. Commands already queued at the flash port may
    // still leave, which the flash command unit's two entries and the port
    // register bound to three.
    unsigned late = 0;
    for (const GcRead& read : reads) {
      late += (read.pua >> 10) == b && read.at > failed_at;
    }
    bench.check(late <= 3, std::to_string(late) + " reads of B left after its read failed");
    bench.check(!bench.erased(b), "B (PB " + std::to_string(b) + ") was erased");
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == bad_before + 1,
                "BAD_BLOCKS " + std::to_string(bench.read_reg(THB_REG_BAD_BLOCKS)) + ", want " +
                    std::to_string(bad_before + 1));
    bench.retired.insert(b);
    bench.check(c_erased_at != 0, "C (PB " + std::to_string(c) + ") was never erased");
    bench.check(!read_of(c), "GC read C (PB " + std::to_string(c) + "), whose LUs were all dead");
    bench.check(bench.erased(a), "A (PB " + std::to_string(a) + ") was never collected");

    // Every later victim is read from unit 0
    std::set<uint64_t> started;
    for (const GcRead& read : reads) {
      const uint64_t pb = read.pua >> 10;
      if (pb == b || started.count(pb) != 0) continue;
      started.insert(pb);
      bench.check((read.pua & 1023) == 0, "GC's first read of PB " + std::to_string(pb) +
                                              " is unit " + std::to_string(read.pua & 1023));
    }
    bench.flash.config().read_min = 10;
    bench.flash.config().read_max = 60;
    finish(bench);
  });
}

}  // namespace thb::top
