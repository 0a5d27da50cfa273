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
using sys::place;

constexpr unsigned kLuBytes = 4096;

// Every write taken was answered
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

// PBs holding the answered writes of an LB, with their counts
std::map<uint64_t, unsigned> pbs_of(const Bench& bench, uint32_t lbn) {
  std::map<uint64_t, unsigned> count;
  for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
    const ref::Location location = bench.committed(lpn_of(lbn, p));
    if (location.mapped) ++count[location.pua >> 10];
  }
  return count;
}

// Answered writes that went to the PB and were not overwritten since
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

// CMD.FLUSH on an idle block, then every block table entry read from DRAM,
// bad PBs included. The LUs are counted where the end check's lookups found
// each LPN's latest data, because GC moves them from where their writes went.
void check_table_in_dram(Bench& bench) {
  bench.write_reg(THB_REG_CMD, THB_CMD_FLUSH_MASK);
  bool busy = true;
  const uint64_t end = bench.now() + 400000;
  while (busy && bench.now() < end) {
    bench.tick(32);
    busy = bench.read_reg(THB_REG_STATUS) & THB_STATUS_FLUSH_BUSY_MASK;
  }
  if (busy) {
    bench.fail("flush still busy after 400,000 cycles");
    throw TestAbort{};
  }
  bench.run_until([&] { return bench.env.dram().idle(); }, 20000);

  std::map<uint64_t, unsigned> referenced;
  for (const auto& [lpn, location] : bench.seen()) {
    if (location.mapped) ++referenced[location.pua >> 10];
  }
  bench.check(bench.seen().size() == bench.written().size(),
              "the end check looked up " + std::to_string(bench.seen().size()) + " of " +
                  std::to_string(bench.written().size()) + " written LPNs");
  const uint64_t base = bench.env.drive_config().block_base;
  for (uint64_t pb = 0; pb < bench.drive.pb_count; ++pb) {
    const uint32_t word0 = bench.env.dram().read_word(base + 32 * pb);
    const uint32_t word1 = bench.env.dram().read_word(base + 32 * pb + 4);
    const unsigned curpgs = word0 & 0x3fff;
    const unsigned maxpgs = (word0 >> 16) & 0x3fff;
    const unsigned pending = word1 & 0x3fff;
    const unsigned state = (word1 >> 16) & 7;
    const FlashModel::Pb* block = bench.flash.pb(pb);
    const unsigned want = referenced.count(pb) != 0 ? referenced[pb] : 0;
    const uint64_t lus = block == nullptr ? 0 : block->lus;
    const std::string at = "PB " + std::to_string(pb) + " in DRAM after the flush (state " +
                           std::to_string(state) + ")";
    bench.check(curpgs == want, at + ": curpgs " + std::to_string(curpgs) + ", " +
                                    std::to_string(want) + " LPNs resolve to it");
    if (block == nullptr || !block->bad) {
      bench.check(maxpgs == lus, at + ": maxpgs " + std::to_string(maxpgs) + ", " +
                                     std::to_string(lus) + " LUs programmed since its erase");
    }
    bench.check(pending == 0, at + ": pending " + std::to_string(pending) + " at idle");
  }
}

// Writes of 4,096 bytes to every LPN (or every n-th) whose answered write went to the PB
unsigned rewrite_lpns_in(Bench& bench, uint64_t pb, unsigned every = 1) {
  unsigned count = 0;
  unsigned seen = 0;
  for (uint64_t lpn : bench.written()) {
    const ref::Location location = bench.committed(lpn);
    if (!location.mapped || (location.pua >> 10) != pb) continue;
    if (seen++ % every != 0) continue;
    bench.write(lpn, kLuBytes);
    ++count;
  }
  return count;
}

using ckpt::CkptBench;

void check_all_answered(CkptBench& bench) {
  const uint64_t answered = bench.writes_ok() + bench.write_errors();
  bench.check(answered == bench.writes_accepted(),
              std::to_string(bench.writes_accepted()) + " writes accepted, " +
                  std::to_string(answered) + " answered");
}

// Polls STATUS until none of the bits reads 1
bool wait_clear(CkptBench& bench, uint32_t bits, uint64_t limit) {
  const uint64_t end = bench.now() + limit;
  while (bench.read_reg(THB_REG_STATUS) & bits) {
    if (bench.now() >= end) return false;
    bench.tick(16);
  }
  return true;
}

bool is_ckpt_program(const FlashCmd& cmd) {
  return (cmd.id >> 6) == ckpt::kClientCkpt &&
         (cmd.op == kFlashProgram || cmd.op == kFlashProgramDram);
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

// ---------------------------------------------------------------------------
// Counts of bad PBs
// ---------------------------------------------------------------------------

// A host program fails in the middle of a PB while later programs of that PB
// are in flight. Those later LUs commit in the bad PB, and later writes
// overwrite every LU left there, so its entry must end with curpgs 0, maxpgs
// the LUs programmed and nothing pending, like any other PB.
int test_bad_pb_counts(const Args& args) {
  sys::Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 16;
  drive.reserve = 2;
  drive.gc_threshold = 0;
  drive.watchdog = 300000;
  drive.max_cycles = 4000000;
  return sys::run_bench("bad_pb_counts", args, drive, [](Bench& bench) {
    bench.format();
    bench.flash.config().program_min = 150;
    bench.flash.config().program_max = 300;

    // The first host program past unit 100 of a PB, after 300 host programs,
    // fails, and its completion waits until a later program of the PB is out
    unsigned host_programs = 0;
    uint64_t failing = kFlashPuaNull;
    bool later_out = false;
    bool failed_with_later = false;
    bench.before_command = [&](const FlashCmd& cmd) {
      if (cmd.op != kFlashProgram || cmd.oob.stream != sys::kStreamHost) return;
      ++host_programs;
      if (failing == kFlashPuaNull && host_programs > 300 && (cmd.pua & 1023) > 100) {
        failing = cmd.pua;
        bench.flash.fail_program_at(cmd.pua);
      } else if (failing != kFlashPuaNull && (cmd.pua >> 10) == (failing >> 10) &&
                 cmd.pua > failing) {
        later_out = true;
      }
    };
    bench.flash.set_hold([&](const FlashCmd& cmd) { return cmd.pua == failing && !later_out; });
    bench.on_completion = [&](const FlashCmd& cmd, unsigned status) {
      if (cmd.pua != failing || status != kFlashProgramFail) return;
      const FlashModel::Pb* block = bench.flash.pb(failing >> 10);
      for (const auto& [index, unit] : block->units) {
        failed_with_later = failed_with_later ||
                            (index > (failing & 1023) && unit.state == FlashModel::UnitState::kPending);
      }
    };

    // Random writes over the eight LBs
    bench.set_source(
        [&bench](Bench::Ask& ask) {
          ask.op = kWrite;
          ask.lpn = bench.env.random() % (uint64_t{8} << ref::kPosBits);
          return true;
        },
        4000);
    bench.drain(3000000);
    bench.flash.set_hold(nullptr);
    if (failing == kFlashPuaNull || !failed_with_later) {
      bench.fail("no host program failed while a later program of its PB was in flight");
      throw TestAbort{};
    }
    const uint64_t bad = failing >> 10;
    const unsigned left = live_in(bench, bad, 8);
    bench.report(place(failing, 0) + " failed; " + std::to_string(left) +
                 " committed LUs stay in PB " + std::to_string(bad));
    bench.check(left != 0, "no committed LU stayed in the failed PB");

    // Every LU left in the bad PB is overwritten
    bench.flash.config().program_min = 20;
    bench.flash.config().program_max = 120;
    rewrite_lpns_in(bench, bad);
    bench.drain(3000000);
    finish(bench);
    check_table_in_dram(bench);
  });
}

// GC relocates some LUs of its victim, then one of the victim's OOB reads
// fails and the victim is retired. The relocations and later host writes move
// its curpgs, which must end equal to the LPNs still resolving to it.
int test_bad_pb_counts_gc(const Args& args) {
  sys::Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 8;
  drive.reserve = 2;
  drive.gc_threshold = 0;
  drive.watchdog = 300000;
  drive.max_cycles = 4000000;
  return sys::run_bench("bad_pb_counts_gc", args, drive, [](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.traffic.size_in_order = true;
    bench.format();

    // Three full PBs, then the odd LUs of LB 0 and LB 1 and 100 LUs of LB 2
    // again, so that A and B each keep every other unit live
    for (uint32_t lbn = 0; lbn < 3; ++lbn) write_range(bench, lbn, 0, ref::kLusPerLb - 1);
    for (uint32_t lbn = 0; lbn < 2; ++lbn) {
      for (unsigned p = 1; p < ref::kLusPerLb; p += 2) bench.write(lpn_of(lbn, p), kLuBytes);
    }
    write_range(bench, 2, 0, 99);
    bench.drain(3000000);

    // Once GC has relocated LUs of its victim, its next OOB read past unit 300
    // reads uncorrectable
    uint64_t victim = kFlashPuaNull;
    uint64_t bad_pua = kFlashPuaNull;
    uint64_t relocated = 0;
    bench.before_command = [&](const FlashCmd& cmd) {
      if ((cmd.id >> 6) != sys::kClientGc || cmd.op != kFlashReadOob) return;
      const uint64_t pb = cmd.pua >> 10;
      if (victim == kFlashPuaNull) victim = pb;
      if (pb != victim || bad_pua != kFlashPuaNull || (cmd.pua & 1023) < 300) return;
      relocated = bench.victims()[pb].relocated;
      if (relocated != 0 && bench.flash.make_unreadable(cmd.pua)) bad_pua = cmd.pua;
    };
    const uint32_t bad_before = bench.read_reg(THB_REG_BAD_BLOCKS);
    bench.set_gc_threshold(4);
    if (!bench.run_until([&] { return bad_pua != kFlashPuaNull; }, 1000000)) {
      bench.fail("GC relocated nothing of its victim before unit 1,023, or took no victim");
      throw TestAbort{};
    }
    bench.report("victim PB " + std::to_string(victim) + ": " + place(bad_pua, 0) +
                 " reads uncorrectable after " + std::to_string(relocated) + " relocations");
    bench.tick(100000);
    bench.set_gc_threshold(0);
    bench.settle(4000, 1500000);
    bench.check(!bench.erased(victim), "the victim was erased past its unreadable unit");
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == bad_before + 1,
                "BAD_BLOCKS did not count the retired victim once");
    bench.retired.insert(victim);

    // Every other LPN whose answered write went to the victim is written
    // again. Some of them have moved with GC, which costs a write only.
    const unsigned again = rewrite_lpns_in(bench, victim, 2);
    bench.report(std::to_string(again) + " LPNs written to the victim are written again");
    bench.drain(3000000);
    finish(bench);
    check_table_in_dram(bench);
  });
}

// ---------------------------------------------------------------------------
// Tokens while the block is offline
// ---------------------------------------------------------------------------

// The timers' tokens keep running with ENABLE cleared, and the scrub engine
// and the checkpoint unit must ignore them then. Once the work taken before
// the clear has ended, nothing of scrub or a periodic checkpoint may start.
int test_offline_tokens(const Args& args) {
  ckpt::Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 12;
  drive.ckpt_on = true;
  drive.heap_size = 0x10000;
  drive.ts_prescale = 0;
  drive.ckpt_period = 3000;
  drive.scrub_period = 500;
  drive.max_cycles = 6000000;
  return ckpt::run_ckpt_test("offline_tokens", args, drive, [](CkptBench& bench) {
    bench.format();
    bench.enable(false);
    bench.write_reg(THB_REG_SCRUB_AGE, 4000);
    bench.write_reg(THB_REG_SCRUB_COUNT, 1);
    bench.write_reg(THB_REG_SCRUB_SCAN, 2);
    bench.enable(true);

    // Scrub and checkpoint programs, counted from here on
    uint64_t scrub_programs = 0;
    uint64_t ckpt_programs = 0;
    bench.on_command = [&](const FlashCmd& cmd) {
      if (cmd.op == kFlashProgram && cmd.oob.stream == sys::kStreamScrub) ++scrub_programs;
      if (is_ckpt_program(cmd)) ++ckpt_programs;
    };

    constexpr uint32_t kEngines =
        THB_STATUS_GC_BUSY_MASK | THB_STATUS_SCRUB_BUSY_MASK | THB_STATUS_CKPT_BUSY_MASK;
    ckpt::sequential_writes(bench, 0, 0, ref::kLusPerLb, 0);
    bench.drain();
    if (!wait_clear(bench, kEngines, 2000000)) {
      bench.fail("GC, scrub or a checkpoint still busy 2,000,000 cycles after LB 0 was written");
      throw TestAbort{};
    }
    for (unsigned i = 0; i < 8; ++i) {
      bench.write(lpn_of(0, static_cast<unsigned>(bench.env.random() % ref::kLusPerLb)), kLuBytes);
    }
    bench.drain();

    // Offline, once the checkpoint and scrub work taken before has ended. The
    // 1,100 cycles cover a retry delay of 2^10 steps that a skipped periodic
    // request may have started, after which its request starts at once.
    bench.enable(false);
    bool quiet = wait_clear(bench, THB_STATUS_CKPT_BUSY_MASK, 400000);
    bench.tick(1100);
    quiet = quiet && wait_clear(bench, THB_STATUS_CKPT_BUSY_MASK | THB_STATUS_SCRUB_BUSY_MASK, 400000);
    if (!quiet) {
      bench.fail("scrub or a checkpoint still busy 400,000 cycles after ENABLE was cleared");
      throw TestAbort{};
    }
    const uint64_t scrub_before = scrub_programs;
    const uint64_t ckpt_before = ckpt_programs;
    const uint64_t start = bench.now();
    bench.tick(16000);
    const uint64_t scrub_offline = scrub_programs - scrub_before;
    const uint64_t ckpt_offline = ckpt_programs - ckpt_before;
    bench.report("cycles " + std::to_string(start) + " to " + std::to_string(bench.now()) +
                 " offline: " + std::to_string(scrub_offline) + " scrub programs, " +
                 std::to_string(ckpt_offline) + " checkpoint programs");
    bench.check(scrub_offline == 0, std::to_string(scrub_offline) +
                                        " scrub-stream programs in 16,000 cycles with ENABLE 0");
    bench.check(ckpt_offline == 0, std::to_string(ckpt_offline) +
                                       " checkpoint programs in 16,000 cycles with ENABLE 0");

    // Online again, the drive still works
    bench.enable(true);
    ckpt::random_source(bench, 2, 0.6, 0, 400);
    bench.drain();
    bench.enable(false);
    bench.write_reg(THB_REG_SCRUB_PERIOD, 0);
    bench.write_reg(THB_REG_CKPT_PERIOD, 0);
    bench.enable(true);
    bench.check_invariants();
    check_all_answered(bench);
  });
}

// ---------------------------------------------------------------------------
// Checkpoint retry delay after skips
// ---------------------------------------------------------------------------

namespace {

// Steps of the retry delay after the n-th failure in a row (doc/checkpoint.rst)
uint64_t retry_steps(unsigned failures) { return uint64_t{1} << std::min(9 + failures, 24u); }

// Cycles allowed from a failed image program's completion to the ckpt_fail
// pulse: the attempt's programs still in flight, each within the flash model's
// longest program time, and their block-table operations
constexpr uint64_t kFailSlack = 600;

}  // namespace

// A periodic request that finds nothing new is skipped, and a skip is not a
// failure, so it must not lengthen the retry delay. After skips, the first
// failure waits 2^10 steps and the second in a row 2^11. After a long idle
// stretch of skips, a checkpoint follows new writes within one delay of 2^10
// steps and one period.
int test_ckpt_retry_skip(const Args& args) {
  ckpt::Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 12;
  drive.ckpt_on = true;
  drive.ts_prescale = 0;
  drive.ckpt_period = 150;
  drive.max_cycles = 6000000;
  return ckpt::run_ckpt_test("ckpt_retry_skip", args, drive, [](CkptBench& bench) {
    const uint64_t period = bench.drive.ckpt_period;
    bench.format();

    // The next first image program into a data PB fails when armed
    bool armed = false;
    uint64_t failing = kFlashPuaNull;
    uint64_t failed_at = 0;
    uint64_t first_image = 0;  // cycle of the latest checkpoint's first image program
    bool image_seen = false;
    bench.before_command = [&](const FlashCmd& cmd) {
      if ((cmd.id >> 6) != ckpt::kClientCkpt || cmd.op != kFlashProgramDram ||
          (cmd.pua >> 10) >= bench.drive.pb_count) {
        return;
      }
      if (!image_seen) {
        image_seen = true;
        first_image = bench.now();
      }
      if (armed) {
        armed = false;
        failing = cmd.pua;
        bench.flash.fail_program_at(cmd.pua);
      }
    };
    bench.on_completion = [&](const FlashCmd& cmd, unsigned status, const uint32_t*) {
      if (cmd.pua == failing && cmd.op == kFlashProgramDram && status == kFlashProgramFail) {
        failed_at = bench.now();
      }
    };

    // Cycle at which CKPT_BUSY next reads 1 after reading 0, polled back to back
    auto next_start = [&bench](uint64_t limit) -> uint64_t {
      if (!wait_clear(bench, THB_STATUS_CKPT_BUSY_MASK, 400000)) return 0;
      const uint64_t end = bench.now() + limit;
      while (bench.now() < end) {
        if (bench.read_reg(THB_REG_STATUS) & THB_STATUS_CKPT_BUSY_MASK) return bench.now();
      }
      return 0;
    };

    // Writes and a commit, then idle periods whose requests are skipped
    ckpt::sequential_writes(bench, 0, 0, 64, 0);
    bench.drain();
    bench.checkpoint(true);
    bench.tick(8 * period);

    // 40 writes, and the next checkpoint's first image program fails, then
    // the retry's as well
    const uint32_t fails_before = bench.read_reg(ckpt::kRegCkptFails);
    const uint32_t generation_before = bench.generation();
    uint64_t prev_fail = 0;
    for (unsigned failures = 1; failures <= 2; ++failures) {
      failed_at = 0;
      armed = true;
      if (failures == 1) {
        // A checkpoint may start while the writes are still going in
        ckpt::random_source(bench, 2, 1.0, 0, 40);
        bench.drain();
      }
      if (!bench.run_until([&] { return failed_at != 0; }, 200000)) {
        bench.fail("no checkpoint image program after failure " + std::to_string(failures - 1));
        throw TestAbort{};
      }
      if (prev_fail != 0) {
        bench.report("attempt after failure " + std::to_string(failures - 1) + " failed " +
                     std::to_string(failed_at - prev_fail) + " cycles after it");
      }
      const uint64_t start = next_start(200000);
      if (start == 0) {
        bench.fail("no checkpoint started within 200,000 cycles of failure " +
                   std::to_string(failures));
        throw TestAbort{};
      }
      const uint64_t steps = retry_steps(failures);
      const uint64_t gap = start - failed_at;
      bench.report("failure " + std::to_string(failures) + " in a row in cycle " +
                   std::to_string(failed_at) + ", next checkpoint " + std::to_string(gap) +
                   " cycles later, want " + std::to_string(steps) + " to " +
                   std::to_string(steps + period + kFailSlack));
      bench.check(gap >= steps, "checkpoint started " + std::to_string(gap) + " steps after failure " +
                                    std::to_string(failures) + ", inside its delay of " +
                                    std::to_string(steps));
      bench.check(gap <= steps + period + kFailSlack,
                  "checkpoint started " + std::to_string(gap) + " steps after failure " +
                      std::to_string(failures) + ", want at most " +
                      std::to_string(steps + period + kFailSlack) + " (2^" +
                      std::to_string(9 + failures) + " steps, a period and the end of the attempt)");
      prev_fail = failed_at;
    }
    // The third attempt commits
    if (!wait_clear(bench, THB_STATUS_CKPT_BUSY_MASK, 400000)) {
      bench.fail("the checkpoint after two failures still busy after 400,000 cycles");
      throw TestAbort{};
    }
    bench.check(bench.generation() > generation_before,
                "no record committed after the two failures");
    bench.check(bench.read_reg(ckpt::kRegCkptFails) == fails_before + 2,
                "CKPT_FAILS did not count the two failures");
    bench.write_reg(THB_REG_IRQ_STATUS, ckpt::kIrqCkptDone | ckpt::kIrqCkptFail);

    // A long idle stretch of skipped requests, then writes
    bench.tick(60000);
    uint64_t first_program = 0;
    bench.on_command = [&](const FlashCmd& cmd) {
      if (first_program == 0 && cmd.op == kFlashProgram && cmd.oob.stream == ckpt::kStreamHost) {
        first_program = bench.now();
      }
    };
    image_seen = false;
    ckpt::random_source(bench, 2, 1.0, 0, 40);
    uint64_t rise = 0;
    bool busy = false;
    const uint64_t end = bench.now() + 200000;
    while (!image_seen && bench.now() < end) {
      const bool now_busy = bench.read_reg(THB_REG_STATUS) & THB_STATUS_CKPT_BUSY_MASK;
      if (now_busy && !busy) rise = bench.now();
      busy = now_busy;
    }
    bench.on_command = nullptr;
    if (!image_seen || first_program == 0) {
      bench.fail("no checkpoint within 200,000 cycles of the writes after the idle stretch");
      throw TestAbort{};
    }
    const uint64_t bound = retry_steps(1) + period;
    const uint64_t gap = rise > first_program ? rise - first_program : 0;
    bench.report("after 60,000 idle cycles the checkpoint started " + std::to_string(gap) +
                 " cycles after the first new program, want at most " + std::to_string(bound));
    bench.check(gap <= bound, "checkpoint started " + std::to_string(gap) +
                                  " steps after the first program following 60,000 idle cycles, "
                                  "want at most " + std::to_string(bound) +
                                  " (a delay of 2^10 steps and a period)");
    bench.drain();
    bench.enable(false);
    bench.write_reg(ckpt::kRegCkptPeriod, 0);
    bench.enable(true);
    bench.check_invariants();
    check_all_answered(bench);
  });
}

}  // namespace thb::top
