// Top-level tests of garbage collection on a small formatted drive
#include "tests_gc.h"

#include <cstdio>
#include <memory>

#include "Vthb_top.h"
#include "sys_bench.h"
#include "thb_regs.h"
#include "write_ref.h"

namespace thb::top {

namespace {

using sys::kStreamGc;
using sys::kStreamHost;
using sys::lpn_text;
using sys::place;
using sys::plusarg;
using sys::Traffic;
using Bench = sys::SysBench;

// GC tests run with a slow timestamp
struct Drive : sys::Drive {
  Drive() { ts_prescale = 256; }
};

template <typename Body>
int run_gc_test(const std::string& name, const Args& args, Drive& drive, Body body) {
  return sys::run_bench(name, args, drive, body);
}

// Writes of every LPN of the LBs in order, one size for all (0 draws)
void sequential_source(Bench& bench, uint32_t first_lb, uint32_t lbs, unsigned size) {
  auto next = std::make_shared<uint64_t>(0);
  bench.set_source(
      [next, first_lb, size](Bench::Ask& ask) {
        ask.op = kWrite;
        ask.lpn = lpn_of(first_lb, 0) + (*next)++;
        ask.size = size;
        return true;
      },
      uint64_t{lbs} * ref::kLusPerLb);
}

// Random rewrites and lookups over the LBs
void random_source(Bench& bench, uint32_t lbs, double writes, unsigned size, uint64_t count) {
  bench.set_source(
      [&bench, lbs, writes, size](Bench::Ask& ask) {
        ask.op = bench.env.chance(writes) ? kWrite : kLookup;
        ask.lpn = lpn_of(static_cast<uint32_t>(bench.env.random() % lbs),
                         static_cast<unsigned>(bench.env.random() % ref::kLusPerLb));
        ask.size = size;
        return true;
      },
      count);
}

void report_gc(Bench& bench) {
  const Bench::Races races = bench.races();
  uint64_t live = 0;
  for (const auto& [pb, victim] : bench.victims()) live += victim.erased ? victim.live_lus : 0;
  for (const Bench::Victim& victim : bench.history()) live += victim.live_lus;
  uint64_t relocated = 0;
  for (const Bench::Copy& copy : bench.copies()) relocated += !copy.stale;
  char text[400];
  std::snprintf(text, sizeof(text),
                "%llu victims erased holding %llu live LUs at their first read, %llu GC units "
                "programmed, %zu LUs relocated (%llu already stale), races hit: rewritten between OOB read and lookup %llu, between lookup "
                "and program %llu, between program and commit %llu",
                static_cast<unsigned long long>(bench.gc_erases()),
                static_cast<unsigned long long>(live),
                static_cast<unsigned long long>(bench.gc_units()), bench.copies().size(),
                static_cast<unsigned long long>(bench.copies().size() - relocated),
                static_cast<unsigned long long>(races.read_to_lookup),
                static_cast<unsigned long long>(races.lookup_to_program),
                static_cast<unsigned long long>(races.program_to_commit));
  bench.report(text);
}

}  // namespace

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// Host overwrites aimed at the LUs GC is moving: the host's data always wins
int test_gc_race(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  drive.batch_timeout = 150;
  return run_gc_test("gc_race", args, drive, [&args](Bench& bench) {
    bench.traffic.size_tiny = 0.0;
    bench.traffic.size_medium = 0.3;
    bench.format();

    // Every GC read and relocation draws host rewrites of some of its LPNs
    uint64_t aimed = 0;
    const uint64_t aim_limit = plusarg(args, "aimed", 1000);
    bench.on_gc_read = [&bench, &aimed, aim_limit](const FlashCmd&, const Oob& oob) {
      for (unsigned slot = 0; slot < oob.count && slot < 8; ++slot) {
        if (aimed < aim_limit && bench.env.chance(0.3)) {
          bench.write(oob.slots[slot].lpn, 0, true);
          ++aimed;
        }
      }
    };
    bench.on_program = [&bench, &aimed, aim_limit](const FlashCmd& cmd) {
      if (cmd.oob.stream != kStreamGc) return;
      for (unsigned slot = 0; slot < cmd.oob.count && slot < 8; ++slot) {
        if (aimed < aim_limit && bench.env.chance(0.3)) {
          bench.write(cmd.oob.slots[slot].lpn, 0, true);
          ++aimed;
        }
      }
    };

    sequential_source(bench, 0, 2, 0);
    bench.drain(2000000);
    random_source(bench, 2, 0.85, 0, plusarg(args, "requests", 1500));
    bench.drain(3000000);
    bench.on_gc_read = nullptr;
    bench.on_program = nullptr;

    // The threshold is above what the live data leaves free, so GC would go
    // on copying full victims; it finishes the one in hand and stops
    bench.set_gc_threshold(0);
    bench.check_invariants();

    report_gc(bench);
    bench.report(std::to_string(aimed) + " host writes aimed at LUs GC had just read or relocated");
    const Bench::Races races = bench.races();
    bench.check(bench.gc_erases() >= 2, "GC erased " + std::to_string(bench.gc_erases()) +
                                            " victims, want at least 2");
    bench.check(races.read_to_lookup + races.lookup_to_program + races.program_to_commit > 0,
                "no relocation raced a host rewrite");
  });
}

// DR1: a shared PU cut in the middle keeps every remnant through GC
int test_gc_dr1(const Args& args) {
  Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 8;
  drive.gc_threshold = 0;
  drive.reserve = 2;
  drive.batch_timeout = 100;
  return run_gc_test("gc_dr1", args, drive, [&drive](Bench& bench) {
    bench.traffic.size_in_order = true;
    bench.format();

    // LPNs 10..12 of LB 0 in one PU at slots 0..2
    for (unsigned p = 10; p <= 12; ++p) bench.write(lpn_of(0, p), 1000);
    bench.drain(200000);
    const ref::Location first = bench.committed(lpn_of(0, 10));
    bench.check(first.mapped && first.slot == 0, "LPN 10 not committed at slot 0");
    bool shared = first.mapped && first.slot == 0;
    for (unsigned p = 11; p <= 12; ++p) {
      const ref::Location location = bench.committed(lpn_of(0, p));
      const bool in_place = location.mapped && location.pua == first.pua && location.slot == p - 10;
      bench.check(in_place, "LPN " + std::to_string(p) + " not at slot " + std::to_string(p - 10) +
                                " of the PU of LPN 10");
      shared = shared && in_place;
    }
    if (!shared) return;
    const uint64_t victim = first.pua >> 10;

    // Overwrite 11, then look every remnant up
    bench.write(lpn_of(0, 11), 1000);
    bench.drain(200000);
    for (unsigned p = 10; p <= 12; ++p) bench.lookup(lpn_of(0, p));
    bench.drain(200000);

    // Fill the PB with LB 1 and rewrite it, so only 10 and 12 stay valid
    sequential_source(bench, 1, 1, 4096);
    bench.drain(2000000);
    sequential_source(bench, 1, 1, 4096);
    bench.drain(2000000);
    bench.settle(2000, 200000);

    // GC takes the PB with the lowest valid fraction
    bench.set_gc_threshold(drive.pb_count);
    bench.run_until([&] { return bench.erased(victim); }, 100000);
    bench.check(bench.erased(victim), "PB " + std::to_string(victim) + " was not collected");
    bench.set_gc_threshold(0);

    // Lookups after the erase give the relocated copies
    for (unsigned p = 10; p <= 12; p += 2) {
      const uint64_t lpn = lpn_of(0, p);
      const Bench::Copy* copy = nullptr;
      for (const Bench::Copy& candidate : bench.copies()) {
        if (candidate.lpn == lpn && (candidate.src_pua >> 10) == victim) copy = &candidate;
      }
      if (copy == nullptr) {
        bench.fail("LPN " + std::to_string(p) + " was not relocated out of PB " +
                   std::to_string(victim));
        continue;
      }
      bench.check(copy->src_pua == first.pua && copy->src_slot == p - 10,
                  "relocation of LPN " + std::to_string(p) + " names source " +
                      place(copy->src_pua, copy->src_slot) + ", want " + place(first.pua, p - 10));
      bench.collect(true);
      bench.lookup(lpn);
      bench.drain(200000);
      bench.collect(false);
      auto seen = bench.seen().find(lpn);
      const ref::Location moved{true, copy->pua, copy->slot};
      bench.check(seen != bench.seen().end() && seen->second == moved,
                  "lookup of LPN " + std::to_string(p) +
                      " after the erase does not give its relocated copy at " +
                      place(copy->pua, copy->slot));
    }
    bench.check_invariants();
    report_gc(bench);
  });
}

// DR4: a host batch across a PB end, the pool at the reserve, GC running
int test_gc_dr4(const Args& args) {
  Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 6;
  drive.gc_threshold = 3;
  drive.reserve = 2;
  drive.batch_timeout = 300;
  return run_gc_test("gc_dr4", args, drive, [&args](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.format();

    // Three small LUs first, so that batches of 64 incompressible LUs cross PB ends
    for (unsigned p = 0; p < 3; ++p) bench.write(lpn_of(2, 1000 + p), 900);
    bench.drain(200000);

    // Straddles: a host program to a new PB while writes programmed into the
    // previous one are unanswered
    uint64_t straddles = 0;
    uint64_t last_pb = ~uint64_t{0};
    bench.on_program = [&](const FlashCmd& cmd) {
      if (cmd.oob.stream != kStreamHost) return;
      const uint64_t pb = cmd.pua >> 10;
      if (last_pb != ~uint64_t{0} && pb != last_pb && bench.holds_waiting_write(last_pb)) {
        ++straddles;
      }
      last_pb = pb;
    };

    random_source(bench, 1, 1.0, 4096, plusarg(args, "requests", 4500));
    uint64_t stall_reads = 0;
    uint64_t erases_while_stalled = 0;
    // A stall is followed to its end, and counts when GC erased during it. The
    // erase that frees the host ends the stall, so a fixed window after one
    // STATUS read would see it only by chance.
    const auto host_stalled = [&] {
      return (bench.read_reg(THB_REG_STATUS) & THB_STATUS_HOST_STALL_MASK) != 0;
    };
    while (!bench.host_idle()) {
      bench.tick(256);
      const uint64_t erases = bench.gc_erases();
      if (!host_stalled()) continue;
      ++stall_reads;
      for (uint64_t waited = 0; waited < 400000 && !bench.host_idle(); waited += 256) {
        bench.tick(256);
        if (!host_stalled()) break;
        ++stall_reads;
      }
      erases_while_stalled += bench.gc_erases() > erases;
    }
    bench.on_program = nullptr;
    bench.check_invariants();
    report_gc(bench);
    bench.report(std::to_string(straddles) + " host batches crossed a PB end, " +
                 std::to_string(stall_reads) + " STATUS reads saw HOST_STALL, " +
                 std::to_string(erases_while_stalled) + " GC erases while the host was stalled");
    bench.check(stall_reads > 0, "the host never stalled at the reserve");
    bench.check(straddles > 0, "no host batch crossed a PB end");
    bench.check(erases_while_stalled > 0, "GC never erased while the host was stalled");
  });
}

// DR8: response backpressure and late releases while GC collects the PB the
// lookups point into
int test_gc_dr8(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  drive.batch_timeout = 150;
  drive.watchdog = 100000;
  return run_gc_test("gc_dr8", args, drive, [&args](Bench& bench) {
    bench.traffic.size_tiny = 0.0;
    bench.format();
    sequential_source(bench, 0, 1, 0);
    bench.drain(2000000);

    // Lookups of the LPNs GC has just read from its victim
    bench.on_gc_read = [&bench](const FlashCmd&, const Oob& oob) {
      for (unsigned slot = 0; slot < oob.count && slot < 8; ++slot) {
        if (bench.env.chance(0.25)) bench.lookup(oob.slots[slot].lpn, true);
      }
    };
    bench.traffic.rsp_ready = 0.5;
    bench.traffic.stall_start = 0.0005;
    bench.traffic.stall_min = 200;
    bench.traffic.stall_max = 3000;
    bench.traffic.release_min = 100;
    bench.traffic.release_max = 3000;
    random_source(bench, 2, 0.7, 0, plusarg(args, "requests", 1500));
    bench.drain(4000000);
    bench.on_gc_read = nullptr;
    bench.set_gc_threshold(0);

    // Lookups into a victim that were answered before its erase and released
    // after its first relocation: the fence had to wait for them
    bench.check_invariants();
    report_gc(bench);
    bench.report(std::to_string(bench.fenced()) + " lookups into a victim were released after its "
                 "first relocation and before its erase");
    bench.check(bench.gc_erases() >= 1, "GC erased no victim");
    bench.check(bench.fenced() >= 1, "no lookup into a victim was held across its relocation");
  });
}

// DR9: a victim whose every PU keeps two non-consecutive live LUs
int test_gc_dr9(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 8;
  drive.gc_threshold = 0;
  drive.reserve = 2;
  drive.batch_timeout = 400;
  return run_gc_test("gc_dr9", args, drive, [&drive](Bench& bench) {
    bench.traffic.size_in_order = true;
    bench.traffic.size_delay_max = 4;
    bench.format();

    // 4,096 LUs of 1,000 bytes: four to a PU, the first PB exactly
    sequential_source(bench, 0, 4, 1000);
    bench.drain(3000000);
    std::map<uint64_t, std::vector<uint64_t>> units;  // PUA to LPNs by slot
    uint64_t victim = ~uint64_t{0};
    for (const FlashCmd& cmd : bench.programs()) {
      if (victim == ~uint64_t{0}) victim = cmd.pua >> 10;
      if ((cmd.pua >> 10) != victim) continue;
      for (unsigned slot = 0; slot < cmd.oob.count; ++slot) {
        units[cmd.pua].push_back(cmd.oob.slots[slot].lpn);
      }
    }
    bench.check(units.size() == kUnitsPerPb,
                "the first PB holds " + std::to_string(units.size()) + " PUs");

    // Keep slots 0 and 2 of every PU, rewrite the rest elsewhere
    uint64_t kept = 0;
    uint64_t two_kept = 0;
    for (const auto& [pua, lpns] : units) {
      two_kept += lpns.size() >= 3;
      for (unsigned slot = 0; slot < lpns.size(); ++slot) {
        if (slot == 0 || slot == 2) {
          ++kept;
        } else {
          bench.write(lpns[slot], 1000);
        }
      }
    }
    bench.drain(3000000);
    bench.settle(2000, 200000);
    bench.report(std::to_string(two_kept) + " of " + std::to_string(units.size()) +
                 " PUs of PB " + std::to_string(victim) + " keep two non-consecutive LUs, " +
                 std::to_string(kept) + " survivors in all");
    bench.check(two_kept == units.size(), "not every PU of the victim keeps two LUs");

    // Collect it
    const uint64_t units_before = bench.gc_units();
    bench.set_gc_threshold(drive.pb_count);
    bench.run_until([&] { return bench.erased(victim); }, 400000);
    bench.check(bench.erased(victim), "PB " + std::to_string(victim) + " was not collected");
    bench.set_gc_threshold(0);
    bench.check_invariants();

    // Expected: the packing rule puts four of the 1,000-byte survivors in a PU
    const uint64_t used = bench.gc_units() - units_before;
    const uint64_t ideal = (kept + 3) / 4;
    const unsigned freed = bench.erased(victim) ? 1 : 0;
    const double gain = freed - static_cast<double>(used) / kUnitsPerPb;
    char text[240];
    std::snprintf(text, sizeof(text),
                  "net free-block gain %.3f PB per victim (%u PB erased, %llu GC units "
                  "for %llu survivors, %.3f PB; the packing rule needs %llu units, gain %.3f)",
                  gain, freed, static_cast<unsigned long long>(used),
                  static_cast<unsigned long long>(kept),
                  static_cast<double>(used) / kUnitsPerPb, static_cast<unsigned long long>(ideal),
                  1.0 - static_cast<double>(ideal) / kUnitsPerPb);
    bench.report(text);
    bench.check(used * 10 <= ideal * 11, "relocation took " + std::to_string(used) +
                                             " units, the packing rule needs " +
                                             std::to_string(ideal));
    if (freed != 0) bench.check(gain > 0.0, "GC of the victim consumed more than it freed");
  });
}

// The smallest legal drive (RESERVE 2, four PBs more) with GC_THRESHOLD 0:
// GC runs whenever the host waits at the reserve, so no write waits for good,
// also with lookups holding translations into the PBs GC wants (R2). GC's two
// PBs leave the host about one PB, so writes may be refused with RspErrFull
// while GC frees space, but overwrites must keep committing.
int test_gc_r2(const Args& args) {
  Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 6;
  drive.gc_threshold = 0;
  drive.reserve = 2;
  drive.batch_timeout = 100;
  drive.watchdog = 300000;
  return run_gc_test("gc_r2", args, drive, [&drive](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.traffic.max_outstanding = 40;
    bench.write_errors.insert(kRspErrFull);
    bench.format();

    // LB 1 p 0..15 stay valid; LB 0 is written over and over, far past the pool
    for (unsigned p = 0; p < 16; ++p) bench.write(lpn_of(1, p), 4096);
    bench.drain(200000);
    auto next = std::make_shared<uint64_t>(0);
    auto overwrite_lb0 = [next](Bench::Ask& ask) {
      ask.op = kWrite;
      ask.lpn = lpn_of(0, static_cast<unsigned>((*next)++ % ref::kLusPerLb));
      ask.size = 4096;
      return true;
    };
    bench.set_source(overwrite_lb0, 5 * uint64_t{kUnitsPerPb});
    if (!bench.run_until([&] { return bench.host_idle(); }, 3000000)) {
      std::string states;
      for (uint64_t pb = 0; pb < drive.pb_count; ++pb) {
        const uint64_t entry = bench.env.drive_config().block_base + 32 * pb;
        const uint32_t word0 = bench.env.coherent_word(entry);
        const uint32_t word1 = bench.env.coherent_word(entry + 4);
        states += " PB " + std::to_string(pb) + " state " + std::to_string((word1 >> 16) & 7) +
                  " curpgs " + std::to_string(word0 & 0x3fff) + ",";
      }
      bench.report("stuck after " + std::to_string(bench.gc_erases()) + " GC erases and " +
                   std::to_string(bench.writes_ok()) + " writes: FREE_PBS " +
                   std::to_string(bench.read_reg(THB_REG_FREE_PBS)) + ", HOST_STALL " +
                   std::to_string((bench.read_reg(THB_REG_STATUS) & THB_STATUS_HOST_STALL_MASK) !=
                                  0) +
                   "," + states);
      bench.fail("the overwrites of LB 0 never completed with GC_THRESHOLD 0");
      return;
    }
    bench.check(bench.read_reg(THB_REG_RESERVE_STALLS) >= 1,
                "the host never waited at the reserve");
    bench.check(bench.gc_erases() >= 1, "GC erased nothing");
    bench.check(bench.writes_ok() >= 2 * uint64_t{kUnitsPerPb},
                "only " + std::to_string(bench.writes_ok()) + " of " +
                    std::to_string(5 * kUnitsPerPb + 16) + " writes committed, " +
                    std::to_string(bench.refusals().size()) + " refused");
    bench.traffic.max_outstanding = kTags;

    // Lookups that hold translations into LB 1's PB, overwrites that need GC
    // again, and a write and a lookup of one LPN behind them
    bench.traffic.release_min = 3000;
    bench.traffic.release_max = 6000;
    for (unsigned p = 0; p < 16; ++p) bench.lookup(lpn_of(1, p));
    bench.run_until([&] { return bench.lookups_done() >= 16; }, 20000);
    const uint64_t erases = bench.gc_erases();
    bench.set_source(overwrite_lb0, 2 * uint64_t{kUnitsPerPb});
    const uint64_t target = lpn_of(2, 5);
    bench.write(target, 4096);
    bench.lookup(target);
    if (!bench.run_until([&] { return bench.host_idle(); }, 3000000)) {
      bench.fail("the write and the lookup behind the overwrites never completed");
      return;
    }

    // A refused write is sent again until it commits
    for (unsigned attempt = 0; attempt < 16 && bench.latest_token(target) == 0; ++attempt) {
      bench.tick(20000);
      bench.write(target, 4096);
      bench.drain(1000000);
    }
    bench.check(bench.latest_token(target) != 0, "the write of " + lpn_text(target) +
                                                     " never committed");
    bench.check(bench.gc_erases() > erases, "GC erased nothing while the lookups held their tags");
    bench.traffic.release_min = 0;
    bench.traffic.release_max = 20;
    bench.check_invariants();
    report_gc(bench);
  });
}

// Everything at once on a small drive, then the three invariants
int test_gc_soak(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  drive.batch_timeout = 200;
  return run_gc_test("gc_soak", args, drive, [&args](Bench& bench) {
    Traffic& traffic = bench.traffic;
    traffic.issue = 0.9;
    traffic.rsp_ready = 0.8;
    traffic.rel_valid = 0.8;
    traffic.release_max = 100;
    traffic.size_delay_max = 60;
    traffic.size_valid = 0.8;
    traffic.size_tiny = 0.1;
    traffic.size_medium = 0.2;
    traffic.stall_start = 0.0002;
    traffic.stall_min = 50;
    traffic.stall_max = 400;
    bench.flash.config().cmd_ready = 0.7;
    bench.flash.config().cpl_valid = 0.8;
    bench.format();

    // Hot LPNs get a quarter of the writes
    bench.set_source(
        [&bench](Bench::Ask& ask) {
          ask.op = bench.env.chance(0.65) ? kWrite : kLookup;
          const bool hot = bench.env.chance(0.25);
          const uint32_t lb = static_cast<uint32_t>(bench.env.random() % 2);
          const uint64_t span = hot ? 32 : ref::kLusPerLb;
          const unsigned p = static_cast<unsigned>(bench.env.random() % span);
          ask.lpn = lpn_of(hot ? 0 : lb, p);
          return true;
        },
        plusarg(args, "requests", 3000));
    bench.drain(6000000);
    bench.set_gc_threshold(0);
    bench.check_invariants();
    report_gc(bench);
    bench.check(bench.gc_erases() >= 1, "GC erased no victim");
  });
}

}  // namespace thb::top
