// Top-level tests of the free pool, the reserve and drives that run out of space
#include "tests_space.h"

#include <algorithm>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vthb_top.h"
#include "comp_sizes.h"
#include "sys_bench.h"
#include "thb_regs.h"
#include "write_ref.h"

namespace thb::top {

namespace {

using Bench = sys::SysBench;
using sys::Drive;
using sys::lpn_text;
using sys::place;

// The smallest reserve format takes
constexpr uint32_t kMinReserve = 2;
// PBs above RESERVE that format asks for (doc/interface.rst, "Free space")
constexpr uint32_t kMinAboveReserve = 4;

// Register bits of the free-space rules, 0 while the register header lacks them
#ifdef THB_STATUS_CFG_ERR_MASK
constexpr uint32_t kStatusCfgErr = THB_STATUS_CFG_ERR_MASK;
#else
constexpr uint32_t kStatusCfgErr = 0;
#endif
#ifdef THB_STATUS_DRIVE_FULL_MASK
constexpr uint32_t kStatusDriveFull = THB_STATUS_DRIVE_FULL_MASK;
#else
constexpr uint32_t kStatusDriveFull = 0;
#endif
#ifdef THB_IRQ_DRIVE_FULL_MASK
constexpr uint32_t kIrqDriveFull = THB_IRQ_DRIVE_FULL_MASK;
#else
constexpr uint32_t kIrqDriveFull = 0;
#endif

// The cache's write-back stall, STATUS bit 10 and interrupt 16
constexpr uint32_t kStatusWbStall = 1u << 10;
constexpr uint32_t kIrqWbStall = 1u << 16;

bool have_bit(Bench& bench, uint32_t mask, const char* name) {
  if (mask == 0) bench.fail(std::string(name) + " is not in include/thb_regs.h");
  return mask != 0;
}

// Writes of 4,096 bytes round and round the LUs of one LB
void hot_source(Bench& bench, uint32_t lbn, uint64_t count) {
  auto next = std::make_shared<uint64_t>(0);
  bench.set_source(
      [next, lbn](Bench::Ask& ask) {
        ask.op = kWrite;
        ask.lpn = lpn_of(lbn, static_cast<unsigned>((*next)++ % ref::kLusPerLb));
        ask.size = 4096;
        return true;
      },
      count);
}

// Each LU of the LBs once, shuffled, with sizes from the compressor model, so
// that the LBs are page-mapped and scrub takes them
void write_cold(Bench& bench, uint32_t first_lb, uint32_t lbs, ref::CompSizes& sizes) {
  std::vector<uint64_t> lpns;
  for (uint32_t lbn = first_lb; lbn < first_lb + lbs; ++lbn) {
    for (unsigned p = 0; p < ref::kLusPerLb; ++p) lpns.push_back(lpn_of(lbn, p));
  }
  for (size_t i = lpns.size() - 1; i > 0; --i) {
    std::swap(lpns[i], lpns[bench.env.random() % (i + 1)]);
  }
  for (uint64_t lpn : lpns) bench.write(lpn, sizes.size_by_lb(lpn, 0));
}

uint32_t latest_free(const Bench& bench) {
  return bench.free_samples().empty() ? ~0u : bench.free_samples().back().second;
}

bool host_stalled(Bench& bench) {
  return bench.read_reg(THB_REG_STATUS) & THB_STATUS_HOST_STALL_MASK;
}

// Runs until the host waits at the reserve or has nothing left to send. GC
// may end the wait at once, so RESERVE_STALLS tells that one began.
bool run_to_stall(Bench& bench, uint64_t limit) {
  const uint32_t stalls = bench.read_reg(THB_REG_RESERVE_STALLS);
  auto stalled = [&] {
    return host_stalled(bench) || bench.read_reg(THB_REG_RESERVE_STALLS) != stalls;
  };
  const uint64_t end = bench.now() + limit;
  while (bench.now() < end && !bench.host_idle()) {
    bench.tick(2000);
    if (stalled()) return true;
  }
  return stalled();
}

// One program of a stream fails, the first one the stream sends while the pool
// reads at most the reserve
struct ProgramFault {
  unsigned stream = 0;
  bool armed = true;
  bool hit = false;
  FlashCmd cmd;
  uint64_t at = 0;
  std::vector<uint64_t> tokens;  // host writes in the failed PU
};

void arm_program_fault(Bench& bench, ProgramFault& fault,
                       const std::function<bool(const FlashCmd&)>& extra) {
  bench.before_command = [&bench, &fault, extra](const FlashCmd& cmd) {
    const bool program = cmd.op == kFlashProgram && (cmd.id >> 6) == sys::kClientPacker &&
                         cmd.oob.stream == fault.stream;
    if (!fault.armed || fault.hit || !program || latest_free(bench) > bench.drive.reserve) return;
    if (extra && !extra(cmd)) return;
    bench.flash.fail_program_at(cmd.pua);
    fault.hit = true;
    fault.cmd = cmd;
    fault.at = bench.now();
    bench.report("stream " + std::to_string(fault.stream) + " program of " + place(cmd.pua, 0) +
                 " fails, FREE_PBS " + std::to_string(latest_free(bench)));
  };
}

// Every victim GC started on was erased in the end
void check_victims_done(Bench& bench) {
  for (const auto& [pb, victim] : bench.victims()) {
    if (victim.reads != 0 && !victim.erased) {
      bench.fail("GC read PB " + std::to_string(pb) + " from cycle " +
                 std::to_string(victim.first_read) + " and never erased it");
    }
  }
}

void finish(Bench& bench, uint64_t limit) {
  bench.drain(limit);
  bench.poll_free_pbs(false);
  bench.set_scrub(0, bench.drive.scrub_age, bench.drive.scrub_count);
  bench.settle(4000, 2000000);
  check_victims_done(bench);
  bench.set_gc_threshold(0);
  bench.check_invariants();
}

}  // namespace

// ---------------------------------------------------------------------------
// Program failures with the pool at the reserve (W4)
// ---------------------------------------------------------------------------

// The host stream's open PB fails a program once the pool is at the reserve.
// Its LUs must be programmed again in a replacement PB from the reserve.
int test_w4_host(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.reserve = 2;
  drive.watchdog = 300000;
  drive.max_cycles = 850000;
  return sys::run_bench("w4_host", args, drive, [&drive](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.format();
    bench.poll_free_pbs(true);

    ProgramFault fault;
    fault.stream = sys::kStreamHost;
    arm_program_fault(bench, fault, [](const FlashCmd& cmd) { return (cmd.pua & 1023) >= 8; });
    hot_source(bench, 0, 7 * uint64_t{ref::kLusPerLb});
    const bool stalled = run_to_stall(bench, 4000000);
    bench.check(fault.hit, "no host program with the pool at the reserve: the case was not hit");
    bench.check(stalled, "the host never stalled at the reserve");
    if (!fault.hit) return;

    // GC_THRESHOLD is 0, so the retry must not wait for GC: the replacement
    // PB comes from the reserve
    const FlashModel::Unit* failed = bench.flash.unit(fault.cmd.pua);
    if (failed != nullptr) {
      for (unsigned slot = 0; slot < failed->oob.count && slot < 8; ++slot) {
        fault.tokens.push_back(failed->tokens[slot]);
      }
    }
    bench.tick(100000);
    unsigned waiting = 0;
    for (uint64_t token : fault.tokens) waiting += bench.unanswered(token);
    bench.check(waiting == 0, std::to_string(waiting) + " writes of the failed " +
                                  place(fault.cmd.pua, 0) + " still wait " +
                                  std::to_string(bench.now() - fault.at) +
                                  " cycles after the failure, with GC off");

    bench.set_gc_threshold(drive.reserve + 2);
    finish(bench, 4000000);
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == 1, "BAD_BLOCKS is not 1");
  });
}

// GC's stream fails a program while the pool is at the reserve. GC must
// finish its victim and the host must go on.
int test_w4_gc(const Args& args) {
  Drive drive;
  drive.lb_count = 3;
  drive.pb_count = 8;
  drive.reserve = 2;
  drive.watchdog = 300000;
  drive.max_cycles = 850000;
  return sys::run_bench("w4_gc", args, drive, [&drive](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.format();
    bench.poll_free_pbs(true);

    // Cold LBs 1 and 2 interleaved with hot LB 0, so that every victim has
    // about half its LUs to move
    auto next = std::make_shared<uint64_t>(0);
    bench.set_source(
        [next](Bench::Ask& ask) {
          const uint64_t index = (*next)++;
          ask.op = kWrite;
          ask.size = 4096;
          if (index % 2 == 1 && index / 2 < 2 * ref::kLusPerLb) {
            ask.lpn = lpn_of(1, 0) + index / 2;
          } else {
            ask.lpn = lpn_of(0, static_cast<unsigned>(index % ref::kLusPerLb));
          }
          return true;
        },
        8 * uint64_t{ref::kLusPerLb});
    const bool stalled = run_to_stall(bench, 4000000);
    bench.check(stalled, "the host never stalled at the reserve");
    if (!stalled) return;

    ProgramFault fault;
    fault.stream = sys::kStreamGc;
    arm_program_fault(bench, fault, nullptr);
    bench.set_gc_threshold(drive.reserve + 2);
    bench.run_until([&] { return fault.hit; }, 1000000);
    bench.check(fault.hit, "no GC program with the pool at the reserve: the case was not hit");
    finish(bench, 6000000);
    bench.check(bench.gc_erases() >= 1, "GC erased nothing");
  });
}

// The scrub stream fails a program while the pool is at the reserve. Scrub
// must finish or drop its LB, and GC and the host must go on.
int test_w4_scrub(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 10;
  drive.reserve = 3;
  drive.watchdog = 300000;
  drive.max_cycles = 850000;
  return sys::run_bench("w4_scrub", args, drive, [&args, &drive](Bench& bench) {
    ref::CompSizes sizes(args.seed + 300);
    bench.format();
    write_cold(bench, 0, 3, sizes);
    bench.drain(3000000);
    bench.settle(2000, 200000);

    // From the scrub's first read, incompressible passes over LB 3 drain the pool
    bool started = false;
    bench.on_scrub_read = [&](const FlashCmd&) {
      if (started) return;
      started = true;
      hot_source(bench, 3, 5 * uint64_t{ref::kLusPerLb});
    };
    ProgramFault fault;
    fault.stream = sys::kStreamScrub;
    bench.poll_free_pbs(true);
    arm_program_fault(bench, fault, nullptr);
    bench.set_scrub(32, 64, 256);
    if (!bench.run_until([&] { return started; }, 1000000)) {
      bench.fail("scrub read nothing within 1,000,000 cycles");
      return;
    }
    bench.on_scrub_read = nullptr;
    const bool stalled = run_to_stall(bench, 3000000);
    bench.check(stalled, "the host never stalled at the reserve");
    bench.run_until([&] { return fault.hit; }, 400000);
    bench.check(fault.hit, "no scrub program with the pool at the reserve: the case was not hit");
    bench.tick(60000);

    bench.set_gc_threshold(drive.reserve + 2);
    finish(bench, 6000000);
    bench.check(bench.gc_erases() >= 1, "GC erased nothing");
    bench.report("scrub finished " + std::to_string(bench.read_reg(THB_REG_SCRUB_LBS)) +
                 " LBs and dropped " + std::to_string(bench.read_reg(THB_REG_SCRUB_DROPPED)) +
                 " LUs");
  });
}

// Scrub's spare PB opens with the pool at the reserve and the host waiting, and
// its first program fails. The rest of the scrub batch must be dropped rather
// than wait for a PB, so GC's fence goes on and host, GC and scrub all finish.
// We hold scrub's programs near the end of its first PB until the host has
// drained the pool, and GC's OOB reads until the failure has been taken, so
// that no erase can refill the pool in between.
int test_gc_scrub_fail(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 10;
  drive.reserve = 3;
  drive.gc_threshold = 0;
  drive.watchdog = 300000;
  drive.max_cycles = 3000000;
  return sys::run_bench("gc_scrub_fail", args, drive, [](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.format();

    // Five LUs in two PUs, so a scrubbed LB takes about 410 units and the
    // third one crosses the end of scrub's first PB
    const unsigned cold_sizes[] = {1300, 1300, 1300, 2000, 2000};
    std::vector<uint64_t> cold;
    for (uint32_t lbn = 0; lbn < 3; ++lbn) {
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) cold.push_back(lpn_of(lbn, p));
    }
    for (size_t i = cold.size() - 1; i > 0; --i) {
      std::swap(cold[i], cold[bench.env.random() % (i + 1)]);
    }
    for (uint64_t lpn : cold) bench.write(lpn, cold_sizes[(lpn & (ref::kLusPerLb - 1)) % 5]);
    bench.drain(3000000);
    bench.settle(2000, 200000);

    // Hold points
    constexpr unsigned kHoldUnit = 960;
    std::vector<uint64_t> scrub_pbs;
    bool scrub_held = false;
    bool gc_held = false;
    bool released = false;
    auto scrub_program = [](const FlashCmd& cmd) {
      return cmd.op == kFlashProgram && (cmd.id >> 6) == sys::kClientPacker &&
             cmd.oob.stream == sys::kStreamScrub;
    };
    bench.flash.set_hold([&](const FlashCmd& cmd) {
      if (gc_held && (cmd.id >> 6) == sys::kClientGc && cmd.op == kFlashReadOob) return true;
      return scrub_held && scrub_program(cmd) && (cmd.pua >> 10) == scrub_pbs.front() &&
             (cmd.pua & 1023) >= kHoldUnit;
    });

    // The first program into scrub's spare fails. The precondition is judged
    // from the background reads of FREE_PBS and STATUS.
    ProgramFault fault;
    fault.stream = sys::kStreamScrub;
    std::string missed;
    std::vector<FlashCmd> later;
    uint64_t held_lbn = 0;
    bench.before_command = [&](const FlashCmd& cmd) {
      if (!scrub_program(cmd)) return;
      const uint64_t pb = cmd.pua >> 10;
      if (std::find(scrub_pbs.begin(), scrub_pbs.end(), pb) == scrub_pbs.end()) {
        scrub_pbs.push_back(pb);
      }
      if (fault.hit) {
        later.push_back(cmd);
        return;
      }
      if (!scrub_held && !released && scrub_pbs.size() == 1 && (cmd.pua & 1023) >= kHoldUnit) {
        scrub_held = true;
        gc_held = true;
        held_lbn = cmd.oob.slots[0].lpn >> ref::kPosBits;
        bench.report("scrub programs of PB " + std::to_string(pb) + " held from " +
                     place(cmd.pua, 0) + ", LB " +
                     std::to_string(cmd.oob.slots[0].lpn >> ref::kPosBits));
      }
      if (!released || scrub_pbs.size() < 2 || pb != scrub_pbs[1]) return;
      const uint32_t free_pbs = latest_free(bench);
      const uint64_t free_age = bench.free_samples().empty()
                                    ? ~uint64_t{0}
                                    : bench.now() - bench.free_samples().back().first;
      const uint64_t status_age = bench.now() - bench.status_at();
      if (free_pbs > bench.drive.reserve || free_age > 64) {
        missed = "FREE_PBS " + std::to_string(free_pbs) + " read " + std::to_string(free_age) +
                 " cycles before, above the reserve";
      } else if (!(bench.status_sample() & THB_STATUS_HOST_STALL_MASK) || status_age > 64) {
        missed = "the host was not waiting at the reserve";
      } else if ((cmd.pua & 1023) != 0) {
        missed = "scrub's spare was opened before the failure at " + place(cmd.pua, 0);
      }
      bench.flash.fail_program_at(cmd.pua);
      fault.hit = true;
      fault.cmd = cmd;
      fault.at = bench.now();
      bench.report("scrub program of " + place(cmd.pua, 0) + " in its spare fails, FREE_PBS " +
                   std::to_string(free_pbs) + (missed.empty() ? "" : ", " + missed));
    };
    bool failure_taken = false;
    bench.on_completion = [&](const FlashCmd& cmd, unsigned status) {
      if (fault.hit && cmd.pua == fault.cmd.pua && cmd.op == kFlashProgram) {
        failure_taken = true;
        bench.check(status == kFlashProgramFail, "the failed scrub program completed with status " +
                                                     std::to_string(status));
      }
    };
    bench.poll_free_pbs(true);
    bench.poll_status(true);
    bench.set_scrub(32, 64, 256);
    if (!bench.run_until([&] { return scrub_held; }, 1500000)) {
      bench.fail("scrub never reached unit " + std::to_string(kHoldUnit) + " of its first PB");
      return;
    }
    const uint32_t scrub_lbs = bench.read_reg(THB_REG_SCRUB_LBS);

    // Incompressible passes over LB 3 drain the pool to the reserve
    hot_source(bench, 3, 5 * uint64_t{ref::kLusPerLb});
    const bool drained = bench.run_until(
        [&] {
          return latest_free(bench) <= bench.drive.reserve &&
                 (bench.status_sample() & THB_STATUS_HOST_STALL_MASK) &&
                 bench.status_at() > bench.free_samples().back().first - 64;
        },
        1000000);
    bench.check(drained, "the host never drained the pool to the reserve");
    scrub_held = false;
    released = true;
    bench.report("scrub programs released with FREE_PBS " + std::to_string(latest_free(bench)));
    bench.run_until([&] { return failure_taken; }, 400000);
    bench.check(fault.hit, "no scrub program reached scrub's spare: the case was not hit");
    bench.check(failure_taken, "the failed scrub program never completed");
    bench.check(missed.empty(), "the precondition did not hold at the failure: " + missed);
    if (!failure_taken) return;

    // Nothing can refill the pool while GC's reads are held, so the rest of the
    // LB must be dropped, apart from at most three programs already on their
    // way to the failed PB, and scrub must still hand the LB's last LU
    const bool lb_done = bench.run_until(
        [&] { return bench.now() % 1000 == 0 && bench.read_reg(THB_REG_SCRUB_LBS) > scrub_lbs; },
        200000);
    bench.check(lb_done, "scrub did not finish its LB after the failure while GC waited");
    bench.tick(10000);
    unsigned to_failed = 0;
    for (const FlashCmd& cmd : later) {
      if ((cmd.pua >> 10) == (fault.cmd.pua >> 10)) {
        ++to_failed;
      } else {
        bench.fail("scrub program of " + place(cmd.pua, 0) +
                   " after the failure, with no PB it could have been granted");
        break;
      }
    }
    bench.check(to_failed <= 3, std::to_string(to_failed) +
                                    " scrub programs went to the failed PB after its failure");
    gc_held = false;

    finish(bench, 6000000);

    // The copies of the held LB programmed before the failure committed: each
    // such LPN ends there or in a copy made from there
    std::map<uint64_t, std::set<std::pair<uint64_t, unsigned>>> allowed;
    for (const Bench::Copy& copy : bench.copies()) {
      const bool before = copy.at < fault.at && copy.stream == sys::kStreamScrub &&
                          (copy.pua >> 10) == scrub_pbs.front() &&
                          (copy.lpn >> ref::kPosBits) == held_lbn;
      auto chain = allowed.find(copy.lpn);
      const bool onward = copy.at > fault.at && chain != allowed.end() &&
                          chain->second.count({copy.src_pua, copy.src_slot}) != 0;
      if (before || onward) {
        allowed[copy.lpn].insert({copy.pua, copy.slot});
      }
    }
    unsigned lost = 0;
    for (const auto& [lpn, places] : allowed) {
      auto seen = bench.seen().find(lpn);
      const bool kept = seen != bench.seen().end() && seen->second.mapped &&
                        places.count({seen->second.pua, seen->second.slot}) != 0;
      if (!kept && lost++ < 4) {
        bench.fail(lpn_text(lpn) + ", copied by scrub before the failure, does not resolve to "
                   "that copy or a later one");
      }
    }
    bench.check(!allowed.empty(), "no scrub copy of LB " + std::to_string(held_lbn) +
                                      " was programmed before the failure");
    const uint32_t status = bench.read_reg(THB_REG_STATUS);
    bench.check((status & (THB_STATUS_GC_BUSY_MASK | THB_STATUS_SCRUB_BUSY_MASK)) == 0,
                "GC or scrub still busy at the end");
    bench.check(bench.gc_erases() >= 1, "GC erased nothing");
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == 1, "BAD_BLOCKS is not 1");
    bench.report("scrub finished " + std::to_string(bench.read_reg(THB_REG_SCRUB_LBS)) +
                 " LBs, GC erased " + std::to_string(bench.gc_erases()) + " PBs, " +
                 std::to_string(allowed.size()) + " LUs of LB " + std::to_string(held_lbn) +
                 " copied before the failure, " + std::to_string(to_failed) +
                 " scrub programs to the failed PB after it failed");
  });
}

// ---------------------------------------------------------------------------
// Format refusal, drive full and an unreadable victim
// ---------------------------------------------------------------------------

// A format below the smallest legal configuration is refused and touches
// nothing; the smallest legal one then works
int test_format_refuse(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = kMinReserve + kMinAboveReserve;
  drive.reserve = kMinReserve;
  return sys::run_bench("format_refuse", args, drive, [&drive](Bench& bench) {
    if (!have_bit(bench, kStatusCfgErr, "STATUS.CFG_ERR")) return;

    // A directory full of a pattern, which a format would clear
    AxiDram& dram = bench.env.dram();
    const uint64_t dir_base = bench.env.regions().dir_base;
    for (uint32_t lbn = 0; lbn < drive.lb_count; ++lbn) {
      dram.write_word(dir_base + 4 * uint64_t{lbn}, 0x5a5a0000u + lbn);
    }
    auto snapshot = [&dram] {
      std::vector<std::pair<uint64_t, uint32_t>> words;
      for (uint64_t line : dram.lines_present()) {
        for (uint64_t offset = 0; offset < 64; offset += 4) {
          words.push_back({64 * line + offset, dram.read_word(64 * line + offset)});
        }
      }
      return words;
    };

    const std::pair<uint32_t, uint32_t> refused[] = {
        {kMinReserve - 1, 8},            // reserve below the minimum
        {kMinReserve, kMinReserve + kMinAboveReserve - 1},  // too few PBs for the reserve
        {0, 8},
        {5, 6},
    };
    for (const auto& [reserve, pbs] : refused) {
      const std::string what = "format with RESERVE " + std::to_string(reserve) + " and PB_COUNT " +
                               std::to_string(pbs);
      bench.drive.reserve = reserve;
      bench.drive.pb_count = pbs;
      bench.write_config();
      bench.write_reg(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
      const auto before = snapshot();
      const uint64_t commands = bench.flash.stats().commands;
      const uint64_t start = bench.now();
      bench.write_reg(THB_REG_CMD, THB_CMD_FORMAT_MASK);
      uint32_t status = bench.read_reg(THB_REG_STATUS);
      while ((status & THB_STATUS_FORMAT_BUSY_MASK) != 0 && bench.now() - start < 2000) {
        status = bench.read_reg(THB_REG_STATUS);
      }
      const uint64_t took = bench.now() - start;
      bench.check((status & THB_STATUS_FORMAT_BUSY_MASK) == 0,
                  what + ": FORMAT_BUSY still set " + std::to_string(took) + " cycles later");
      bench.tick(2000);
      status = bench.read_reg(THB_REG_STATUS);
      const uint32_t irq = bench.read_reg(THB_REG_IRQ_STATUS);
      bench.check((status & kStatusCfgErr) != 0, what + ": STATUS.CFG_ERR not set");
      bench.check((irq & THB_IRQ_FORMAT_DONE_MASK) != 0, what + ": no FORMAT_DONE interrupt");
      bench.check(bench.flash.stats().commands == commands,
                  what + ": " + std::to_string(bench.flash.stats().commands - commands) +
                      " flash commands issued");
      bench.check(bench.flash.take_erase_log().empty(), what + ": PBs erased");
      const auto after = snapshot();
      bench.check(after == before, what + ": DRAM changed");
      bench.report(what + ": refused within " + std::to_string(took) + " cycles");
    }

    // The smallest legal drive with one PB whose erase fails: the format
    // runs to its end, erasing every PB, and is then refused for its good
    // PBs, with no checkpoint behind it
    bench.drive.reserve = kMinReserve;
    bench.drive.pb_count = kMinReserve + kMinAboveReserve;
    bench.write_config();
    bench.write_reg(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
    bench.flash.fail_erase_of(3);
    {
      const std::string what = "format of " + std::to_string(bench.drive.pb_count) +
                               " PBs with PB 3 bad";
      const uint64_t start = bench.now();
      bench.write_reg(THB_REG_CMD, THB_CMD_FORMAT_MASK);
      uint32_t status = bench.read_reg(THB_REG_STATUS);
      while ((status & THB_STATUS_FORMAT_BUSY_MASK) != 0 && bench.now() - start < 100000) {
        bench.tick(64);
        status = bench.read_reg(THB_REG_STATUS);
      }
      bench.check((status & THB_STATUS_FORMAT_BUSY_MASK) == 0, what + ": FORMAT_BUSY never fell");
      const uint64_t programs = bench.flash.stats().programs;
      bench.tick(2000);
      status = bench.read_reg(THB_REG_STATUS);
      const uint32_t irq = bench.read_reg(THB_REG_IRQ_STATUS);
      bench.check((status & kStatusCfgErr) != 0, what + ": STATUS.CFG_ERR not set");
      bench.check((irq & THB_IRQ_FORMAT_DONE_MASK) != 0, what + ": no FORMAT_DONE interrupt");
      bench.check((status & THB_STATUS_CKPT_BUSY_MASK) == 0 &&
                      bench.flash.stats().programs == programs,
                  what + ": a checkpoint followed the refused format");
      const std::map<uint64_t, unsigned> erased = bench.flash.take_erase_log();
      for (uint64_t pb = 0; pb < bench.drive.pb_count; ++pb) {
        auto found = erased.find(pb);
        bench.check(found != erased.end() && found->second == 1,
                    what + ": PB " + std::to_string(pb) + " not erased once");
      }
      const uint32_t free_pbs = bench.read_reg(THB_REG_FREE_PBS);
      bench.check(free_pbs == bench.drive.pb_count - 1,
                  what + ": FREE_PBS " + std::to_string(free_pbs));
      bench.report(what + ": refused after " + std::to_string(bench.now() - start) +
                   " cycles with FREE_PBS " + std::to_string(free_pbs));
    }

    // The smallest legal drive formats, clears CFG_ERR and takes writes
    bench.format();
    bench.check((bench.read_reg(THB_REG_STATUS) & kStatusCfgErr) == 0,
                "STATUS.CFG_ERR still set after a legal format");
    for (unsigned p = 0; p < 64; ++p) bench.write(lpn_of(0, p));
    bench.drain(400000);
    bench.check_invariants();
  });
}

// Requests to one LPN while the drive is full: a write is refused without
// entering the write path, so a lookup behind it gets the old location
// without waiting for it, and so does one ahead of it
int test_full_same_lpn(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 8;
  drive.reserve = 4;
  drive.gc_threshold = drive.reserve + 1;
  drive.watchdog = 300000;
  drive.max_cycles = 6000000;
  return sys::run_bench("full_same_lpn", args, drive, [](Bench& bench) {
    bench.write_errors.insert(kRspErrFull);
    bench.traffic.size_delay_max = 8;
    bench.format();

    // New LPNs in order fill the drive with live LUs, so GC has nothing to gain
    auto next = std::make_shared<uint64_t>(0);
    const uint64_t lpns = uint64_t{bench.drive.lb_count} * ref::kLusPerLb;
    bench.set_source(
        [next](Bench::Ask& ask) {
          ask.op = kWrite;
          ask.lpn = (*next)++;
          ask.size = 4096;
          return true;
        },
        lpns);

    // Past the PB from the reserve, until the refusals outnumber the writes in flight
    bench.run_until([&] { return bench.refusals().size() >= 2 * kTags || bench.host_idle(); },
                    5000000);
    bench.set_source(nullptr, 0);
    bench.drain(2000000);
    bench.tick(20000);
    const uint32_t status = bench.read_reg(THB_REG_STATUS);
    bench.check(status & kStatusDriveFull, "STATUS.DRIVE_FULL is 0 after " +
                                               std::to_string(bench.refusals().size()) +
                                               " writes were refused");
    if (!(status & kStatusDriveFull)) return;

    // Lookup, write, lookup of each of 32 committed LPNs, all queued at once
    const uint64_t ok_before = bench.writes_ok();
    const size_t refused_before = bench.refusals().size();
    const uint64_t lookups_before = bench.lookups_done();
    const uint32_t free_pbs = bench.read_reg(THB_REG_FREE_PBS);
    const uint64_t start = bench.now();
    std::vector<uint64_t> chosen;
    for (unsigned i = 0; i < 32; ++i) {
      uint64_t lpn = 0;
      do {
        lpn = bench.env.random() % *next;
      } while (!bench.committed(lpn).mapped ||
               std::find(chosen.begin(), chosen.end(), lpn) != chosen.end());
      chosen.push_back(lpn);
      bench.lookup(lpn);
      bench.write(lpn, 4096);
      bench.lookup(lpn);
    }
    bench.drain(200000);
    const uint64_t took = bench.now() - start;

    // Each write refused within 16 cycles, each lookup answered from the old
    // location, which the host model judges, and nothing moved on the drive
    bench.check(bench.writes_ok() == ok_before,
                std::to_string(bench.writes_ok() - ok_before) + " writes taken on a full drive");
    bench.check(bench.refusals().size() == refused_before + chosen.size(),
                "not every write to a full drive was refused");
    for (size_t i = refused_before; i < bench.refusals().size(); ++i) {
      const Bench::Refusal& refusal = bench.refusals()[i];
      bench.check(refusal.status == kRspErrFull, "write to " + lpn_text(refusal.lpn) +
                                                     " refused with " + rsp_name(refusal.status));
      bench.check(refusal.answered - refusal.accepted <= 16,
                  "write to " + lpn_text(refusal.lpn) + " refused " +
                      std::to_string(refusal.answered - refusal.accepted) + " cycles after it");
    }
    bench.check(bench.lookups_done() == lookups_before + 2 * chosen.size(),
                "not every lookup was answered on a full drive");
    bench.check(bench.read_reg(THB_REG_STATUS) & kStatusDriveFull,
                "STATUS.DRIVE_FULL fell on a drive of live LUs");
    bench.check(bench.read_reg(THB_REG_FREE_PBS) == free_pbs, "FREE_PBS moved on a full drive");
    bench.report(std::to_string(chosen.size()) + " LPNs looked up, written and looked up again "
                 "on a full drive in " + std::to_string(took) + " cycles");
    bench.set_gc_threshold(0);
    bench.check_invariants(static_cast<unsigned>(*next));
  });
}

// Writes taken around the cycles in which STATUS.DRIVE_FULL is set and
// clears see the value of the cycle before their transfer. STATUS is read
// back to back all through, so every other cycle's value is known, and each
// write whose previous cycle was read must be refused exactly when that read
// showed DRIVE_FULL.
int test_full_edge(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 6;
  drive.reserve = kMinReserve;
  drive.gc_threshold = kMinReserve + 1;
  drive.watchdog = 300000;
  drive.max_cycles = 12000000;
  return sys::run_bench("full_edge", args, drive, [](Bench& bench) {
    bench.write_errors.insert(kRspErrFull);
    bench.traffic.size_delay_max = 8;
    bench.format();
    for (uint32_t lbn = 0; lbn < 2; ++lbn) {
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) bench.write(lpn_of(lbn, p), 4096);
    }
    bench.drain(3000000);

    // Each write against the read of the cycle before its transfer
    const std::vector<std::pair<uint64_t, uint32_t>>& samples = bench.status_samples();
    auto full_at = [&samples](uint64_t cycle) -> int {
      auto found = std::lower_bound(samples.begin(), samples.end(),
                                    std::make_pair(cycle, uint32_t{0}));
      if (found == samples.end() || found->first != cycle) return -1;
      return (found->second & kStatusDriveFull) != 0;
    };
    unsigned judged = 0;
    unsigned wrong = 0;
    unsigned at_set = 0;
    unsigned at_clear = 0;
    size_t answers_judged = 0;
    auto judge = [&]() {
      const std::vector<Bench::Refusal>& answers = bench.write_answers();
      for (; answers_judged < answers.size(); ++answers_judged) {
        const Bench::Refusal& answer = answers[answers_judged];
        const int full = full_at(answer.accepted);
        if (full < 0) continue;
        ++judged;
        const bool refused = answer.status == kRspErrFull;
        if (refused != (full == 1) && wrong++ < 4) {
          std::string around;
          for (uint64_t cycle = answer.accepted - 8; cycle <= answer.accepted + 8; cycle += 2) {
            const int value = full_at(cycle);
            around += value < 0 ? "?" : std::to_string(value);
          }
          bench.fail("write to " + lpn_text(answer.lpn) + " taken at cycle " +
                     std::to_string(answer.accepted) + " answered " + rsp_name(answer.status) +
                     " with STATUS.DRIVE_FULL " + std::to_string(full) +
                     " the cycle before (reads of every other cycle around it " + around + ")");
        }
        for (uint64_t back = 2; back <= 4; back += 2) {
          const int before = full_at(answer.accepted - back);
          if (before >= 0 && before != full) {
            at_set += full == 1;
            at_clear += full == 0;
            break;
          }
        }
      }
    };

    // Rounds of new LUs of LBs 2 to 7, each followed by an overwrite of LB 0,
    // so that the drive fills, then overwrites of LB 0 alone, which GC can
    // make room for, so the full period ends while refused writes come and go
    // at full rate. How many full periods a round gives depends on when GC
    // and its checkpoints return PBs, so rounds go on until writes were taken
    // next to both edges, at most four.
    auto next = std::make_shared<uint64_t>(0);
    bench.poll_free_pbs(true);
    bench.poll_status(true, true);
    for (unsigned round = 0; round < 4 && (at_set == 0 || at_clear == 0); ++round) {
      bench.set_source(
          [next](Bench::Ask& ask) {
            const uint64_t index = (*next)++;
            ask.op = kWrite;
            ask.size = 4096;
            ask.lpn = index % 2 == 0
                          ? lpn_of(2, 0) + (index / 2) % (6 * uint64_t{ref::kLusPerLb})
                          : lpn_of(0, static_cast<unsigned>((index / 2) % ref::kLusPerLb));
            return true;
          },
          (round == 0 ? 8 : 4) * uint64_t{ref::kLusPerLb});
      bench.run_until([&] { return bench.host_idle(); }, 3500000);
      hot_source(bench, 0, 4 * uint64_t{ref::kLusPerLb});
      bench.run_until([&] { return bench.host_idle(); }, 3500000);
      judge();
    }
    bench.poll_free_pbs(false);
    bench.poll_status(false);
    bench.drain(200000);
    judge();

    unsigned sets = 0;
    unsigned clears = 0;
    for (size_t i = 1; i < samples.size(); ++i) {
      const bool was = samples[i - 1].second & kStatusDriveFull;
      const bool is = samples[i].second & kStatusDriveFull;
      sets += !was && is;
      clears += was && !is;
    }
    bench.report(std::to_string(samples.size()) + " reads of STATUS, DRIVE_FULL set " +
                 std::to_string(sets) + " times and cleared " + std::to_string(clears) + ", " +
                 std::to_string(judged) + " writes judged, " + std::to_string(at_set) +
                 " of them within 4 cycles of a set and " + std::to_string(at_clear) +
                 " of a clear");
    bench.check(sets != 0 && clears != 0, "STATUS.DRIVE_FULL was not both set and cleared");
    bench.check(at_set != 0 && at_clear != 0,
                "no write was taken within 4 cycles of both edges: the case was not hit");
    bench.check(!bench.refusals().empty(), "no write was refused");
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

// A drive whose LBs outgrow its PBs, filled with incompressible LUs until no
// space is left: GC never relocates a victim that frees nothing, writes are
// refused with RspErrFull, and writing resumes once GC frees a PB
int test_drive_full(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 6;
  drive.reserve = kMinReserve;
  drive.gc_threshold = kMinReserve + 1;
  drive.watchdog = 300000;
  drive.max_cycles = 850000;
  return sys::run_bench("drive_full", args, drive, [](Bench& bench) {
    if (!have_bit(bench, kStatusDriveFull, "STATUS.DRIVE_FULL") ||
        !have_bit(bench, kIrqDriveFull, "the DRIVE_FULL interrupt")) {
      return;
    }
    bench.write_errors.insert(kRspErrFull);
    bench.traffic.size_delay_max = 8;
    bench.format();

    // LBs 0 and 1
    for (uint32_t lbn = 0; lbn < 2; ++lbn) {
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) bench.write(lpn_of(lbn, p), 4096);
    }
    bench.drain(3000000);

    // New LUs of LBs 2 to 7, each followed by an overwrite of LB 0, so that
    // the writes in flight when the drive fills leave dead LUs behind them
    auto next = std::make_shared<uint64_t>(0);
    bench.set_source(
        [next](Bench::Ask& ask) {
          const uint64_t index = (*next)++;
          ask.op = kWrite;
          ask.size = 4096;
          ask.lpn = index % 2 == 0 ? lpn_of(2, 0) + index / 2
                                   : lpn_of(0, static_cast<unsigned>((index / 2) % ref::kLusPerLb));
          return true;
        },
        8 * uint64_t{ref::kLusPerLb});

    // The interrupt stays, while STATUS.DRIVE_FULL can fall as soon as the host
    // has its PB from the reserve, so the status is sampled often
    uint64_t full_at = 0;
    bool status_seen = false;
    auto sample = [&] {
      status_seen = status_seen || (bench.read_reg(THB_REG_STATUS) & kStatusDriveFull) != 0;
    };
    const uint64_t end = bench.now() + 8000000;
    while (full_at == 0 && bench.now() < end && !bench.host_idle()) {
      bench.tick(100);
      sample();
      if (bench.read_reg(THB_REG_IRQ_STATUS) & kIrqDriveFull) full_at = bench.now();
    }
    bench.check(full_at != 0, "no DRIVE_FULL interrupt");
    if (full_at == 0) return;
    bench.check(bench.irq(), "irq_o low with DRIVE_FULL pending");

    // Writes go on until the refusals outnumber the writes in flight twice
    bench.run_until(
        [&] {
          sample();
          return bench.refusals().size() >= 2 * kTags || bench.host_idle();
        },
        600000);
    bench.check(status_seen, "STATUS.DRIVE_FULL never read 1");
    const uint32_t relocated = bench.read_reg(THB_REG_GC_RELOCATED);

    // Refusals come within 16 cycles of the request, with rsp_ready always high
    unsigned slow = 0;
    for (const Bench::Refusal& refusal : bench.refusals()) {
      bench.check(refusal.status == kRspErrFull, "write to " + lpn_text(refusal.lpn) +
                                                     " refused with " + rsp_name(refusal.status));
      if (refusal.answered - refusal.accepted > 16 && slow++ < 4) {
        bench.fail("write to " + lpn_text(refusal.lpn) + " refused " +
                   std::to_string(refusal.answered - refusal.accepted) +
                   " cycles after its request");
      }
    }
    bench.check(!bench.refusals().empty(), "no write was refused while the drive was full");

    // Writing resumes: the source's last writes are answered RspOk again
    bench.drain(6000000);
    const uint64_t refused = bench.refusals().size();
    const uint64_t ok_before = bench.writes_ok();
    for (unsigned p = 0; p < 16; ++p) bench.write(lpn_of(0, p), 4096);
    bench.tick(20000);
    bool cleared = false;
    const uint64_t wait_end = bench.now() + 3000000;
    while (!cleared && bench.now() < wait_end) {
      bench.drain(3000000);
      cleared = bench.writes_ok() > ok_before;
      if (!cleared) {
        for (unsigned p = 0; p < 16; ++p) bench.write(lpn_of(0, p), 4096);
        bench.tick(20000);
      }
    }
    bench.check(cleared, "no write was answered RspOk after the drive filled");

    // GC never took a victim whose every LU was live
    unsigned gainless = 0;
    auto judge = [&](uint64_t pb, const Bench::Victim& victim) {
      if (victim.reads == 0 || victim.live_lus < victim.lus) return;
      if (gainless++ < 4) {
        bench.fail("GC took PB " + std::to_string(pb) + " at cycle " +
                   std::to_string(victim.first_read) + " with all " +
                   std::to_string(victim.lus) + " LUs live");
      }
    };
    for (const auto& [pb, victim] : bench.victims()) judge(pb, victim);
    for (const Bench::Victim& victim : bench.history()) judge(~uint64_t{0}, victim);
    bench.report("drive full at cycle " + std::to_string(full_at) + ", " +
                 std::to_string(refused) + " writes refused, GC_RELOCATED " +
                 std::to_string(relocated) + " when full, " + std::to_string(bench.gc_erases()) +
                 " GC erases");
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

// A GC victim whose OOB record reads uncorrectable is retired as bad, and GC
// goes on with the next victim
int test_gc_oob_unc(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.reserve = kMinReserve;
  drive.watchdog = 300000;
  drive.max_cycles = 850000;
  return sys::run_bench("gc_oob_unc", args, drive, [](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.format();

    // LB 0 fills the first host PB, then all but its last 24 LUs are written again
    for (unsigned p = 0; p < ref::kLusPerLb; ++p) bench.write(lpn_of(0, p), 4096);
    bench.drain(2000000);
    const ref::Location last = bench.committed(lpn_of(0, ref::kLusPerLb - 1));
    const uint64_t victim = last.pua >> 10;
    for (unsigned p = 0; p < ref::kLusPerLb - 24; ++p) bench.write(lpn_of(0, p), 4096);
    for (unsigned p = 0; p < 16; ++p) bench.write(lpn_of(1, p), 4096);
    bench.drain(2000000);

    // A dead unit ahead of the live ones turns unreadable
    uint64_t bad_unit = ~uint64_t{0};
    const FlashModel::Pb* block = bench.flash.pb(victim);
    if (block != nullptr) {
      for (const auto& [index, unit] : block->units) {
        if (index < 10 || unit.state != FlashModel::UnitState::kProgrammed) continue;
        if (unit.tokens[0] != bench.latest_token(unit.oob.slots[0].lpn)) {
          bad_unit = (victim << 10) | index;
          break;
        }
      }
    }
    bench.check(bad_unit != ~uint64_t{0} && bench.flash.make_unreadable(bad_unit),
                "no dead unit in PB " + std::to_string(victim) + " to make unreadable");
    bench.write_reg(THB_REG_IRQ_STATUS, THB_IRQ_ALL_MASK);
    const uint32_t bad_before = bench.read_reg(THB_REG_BAD_BLOCKS);

    // GC takes that PB, the only closed one
    bench.set_gc_threshold(bench.drive.pb_count);
    bench.run_until([&] { return bench.victims()[victim].reads != 0; }, 400000);
    bench.check(bench.victims()[victim].reads != 0, "GC never read PB " + std::to_string(victim));
    bench.tick(200000);
    bench.set_gc_threshold(0);
    bench.settle(4000, 1000000);
    bench.check(!bench.erased(victim), "GC erased PB " + std::to_string(victim) +
                                           " past its unreadable " + place(bad_unit, 0));
    const uint32_t irq = bench.read_reg(THB_REG_IRQ_STATUS);
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == bad_before + 1,
                "BAD_BLOCKS did not count the retired victim");
    bench.check(bench.read_reg(THB_REG_READ_UNCORR) >= 1, "READ_UNCORR did not count the read");
    bench.check((irq & THB_IRQ_FLASH_ERR_MASK) != 0, "no FLASH_ERR interrupt");
    bench.check((irq & THB_IRQ_MEM_ERR_MASK) != 0, "no MEM_ERR interrupt");
    bench.retired.insert(victim);

    // The next victim is collected as usual
    for (unsigned p = 0; p < ref::kLusPerLb; ++p) bench.write(lpn_of(1, p), 4096);
    bench.drain(2000000);
    const uint64_t erases = bench.gc_erases();
    bench.set_gc_threshold(bench.drive.pb_count);
    bench.run_until([&] { return bench.gc_erases() > erases; }, 600000);
    bench.check(bench.gc_erases() > erases, "GC erased nothing after the retired victim");
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

// A GC lookup answered with an error. A passing fault costs one more scan and
// the victim is erased. A lasting one parks the victim on list 1,023, and a
// host write to one of its LUs brings it back to GC, which erases it once the
// fault is gone (doc/interface.rst, "Free space").
int test_gc_lookup_err(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 8;
  drive.reserve = kMinReserve;
  drive.watchdog = 300000;
  drive.max_cycles = 1500000;
  return sys::run_bench("gc_lookup_err", args, drive, [](Bench& bench) {
    bench.traffic.size_delay_max = 8;
    bench.format();
    const uint64_t line = bench.env.regions().dir_base & ~uint64_t{63};

    // LBs 0 and 1 fill their first PBs, then all but their last 24 LUs are
    // written again, which leaves two PBs with 24 live LUs each
    auto fill = [&bench](uint32_t lbn, unsigned count) {
      for (unsigned p = 0; p < count; ++p) bench.write(lpn_of(lbn, p), 4096);
      bench.drain(2000000);
    };
    fill(0, ref::kLusPerLb);
    fill(1, ref::kLusPerLb);
    fill(0, ref::kLusPerLb - 24);
    fill(1, ref::kLusPerLb - 24);

    // The directory line of both LBs is clean and resident, and turns
    // uncorrectable at GC's first OOB read
    auto flush = [&bench] {
      bench.write_reg(THB_REG_CMD, THB_CMD_FLUSH_MASK);
      return bench.run_until(
          [&] { return (bench.read_reg(THB_REG_STATUS) & THB_STATUS_FLUSH_BUSY_MASK) == 0; },
          400000);
    };
    bool armed = false;
    bool flipped = false;
    bench.on_gc_read = [&](const FlashCmd&, const Oob&) {
      if (!armed) return;
      armed = false;
      flipped = bench.env.flip_cache_bit(line, 3) && bench.env.flip_cache_bit(line, 200);
    };
    auto arm = [&] {
      bench.lookup(lpn_of(0, 0));
      bench.drain(200000);
      bench.check(flush(), "the flush never ended");
      armed = true;
      flipped = false;
    };
    auto gc_read = [&bench] {
      std::set<uint64_t> pbs;
      for (const auto& [pb, victim] : bench.victims()) {
        if (victim.reads != 0) pbs.insert(pb);
      }
      return pbs;
    };

    // A passing fault: the line is read again from DRAM, and the second scan
    // relocates what the first one skipped
    arm();
    const uint64_t erases = bench.gc_erases();
    bench.set_gc_threshold(bench.drive.pb_count);
    bench.run_until([&] { return bench.gc_erases() > erases; }, 600000);
    bench.check(flipped, "the directory line was not resident at GC's first read");
    bench.check(bench.gc_erases() > erases, "GC erased nothing after a passing lookup error");
    bench.set_gc_threshold(0);
    bench.settle(4000, 1000000);
    for (uint64_t pb : gc_read()) {
      bench.check(bench.erased(pb), "PB " + std::to_string(pb) +
                                        " read by GC around a passing fault was never erased");
    }

    // A lasting fault: every fill of the line fails while the error stays
    fill(0, 200);
    fill(1, 200);
    bench.env.inject_line_error(line, AxiDram::kSlvErr);
    arm();
    const std::set<uint64_t> before = gc_read();
    bench.set_gc_threshold(bench.drive.pb_count);
    bench.run_until([&] { return gc_read() != before; }, 400000);
    bench.tick(200000);
    std::set<uint64_t> parked;
    for (uint64_t pb : gc_read()) {
      if (!bench.erased(pb)) parked.insert(pb);
    }
    bench.check(flipped, "the directory line was not resident at GC's first read");
    bench.check(!parked.empty(), "GC took no PB with live LUs it could not look up");
    bench.check((bench.read_reg(THB_REG_STATUS) & THB_STATUS_GC_BUSY_MASK) == 0,
                "GC still holds a victim 200,000 cycles into a lasting lookup fault");
    bench.set_gc_threshold(0);
    bench.env.clear_line_errors();
    bench.settle(4000, 1000000);

    // A host write to a live LU of each parked PB changes its counts, and GC
    // takes it again
    for (uint64_t pb : parked) {
      const FlashModel::Pb* block = bench.flash.pb(pb);
      bool written = false;
      if (block != nullptr) {
        for (const auto& [index, unit] : block->units) {
          if (written || unit.state != FlashModel::UnitState::kProgrammed) continue;
          for (unsigned slot = 0; slot < unit.oob.count && slot < 8 && !written; ++slot) {
            const uint64_t lpn = unit.oob.slots[slot].lpn;
            if (unit.tokens[slot] != bench.latest_token(lpn)) continue;
            bench.write(lpn, 4096);
            written = true;
          }
        }
      }
      bench.check(written, "parked PB " + std::to_string(pb) + " holds no live LU");
    }
    bench.drain(1000000);
    bench.set_gc_threshold(bench.drive.pb_count);
    bench.run_until(
        [&] {
          for (uint64_t pb : parked) {
            if (!bench.erased(pb)) return false;
          }
          return true;
        },
        600000);
    for (uint64_t pb : parked) {
      bench.check(bench.erased(pb), "parked PB " + std::to_string(pb) +
                                        " was not erased once its counts changed");
    }
    bench.set_gc_threshold(0);
    bench.report(std::to_string(parked.size()) + " PBs parked, " +
                 std::to_string(bench.gc_erases()) + " GC erases");
    check_victims_done(bench);
    bench.check_invariants();
  });
}

// ---------------------------------------------------------------------------
// DRAM refusing every write
// ---------------------------------------------------------------------------

// Every write-back is answered SLVERR while the host writes and looks up 16
// LBs whose directory entries lie 32 KiB apart, so their lines share one set
// of the cache and evict each other. The cache enters its write-back stall,
// every request is still answered, and once DRAM takes writes again the stall
// ends and a flush brings DRAM up to date.
int test_cache_wr_refuse(const Args& args) {
  constexpr uint32_t kSetStride = 8192;  // LBs per 32 KiB of directory
  constexpr uint32_t kLbs = 16;
  Drive drive;
  drive.lb_count = kSetStride * kLbs;
  drive.pb_count = 12;
  drive.reserve = kMinReserve;
  drive.watchdog = 200000;
  drive.max_cycles = 850000;
  return sys::run_bench("cache_wr_refuse", args, drive, [&args](Bench& bench) {
    bench.format();
    bench.write_errors.insert(kRspErrMem);
    bench.lookup_errors.insert(kRspErrMem);
    AxiDram::Config& dram = bench.env.dram().config();
    dram.write_error = 1.0;
    dram.error_resp = AxiDram::kSlvErr;

    // Writes and lookups over the 16 LBs, whose lines evict each other
    const uint64_t requests = sys::plusarg(args, "requests", 6000);
    bench.set_source(
        [&bench](Bench::Ask& ask) {
          ask.op = bench.env.chance(0.6) ? kWrite : kLookup;
          ask.lpn = lpn_of(kSetStride * static_cast<uint32_t>(bench.env.random() % kLbs),
                           static_cast<unsigned>(bench.env.random() % 64));
          ask.size = 0;
          return true;
        },
        requests);
    // The block table waits out the stall, and the write path can wait behind
    // it (doc/cache.rst, "Write-back stall"), so the requests are drained only
    // after DRAM takes writes again
    bool stall_seen = false;
    const uint64_t end = bench.now() + 4000000;
    while (!stall_seen && !bench.host_idle() && bench.now() < end) {
      bench.tick(200);
      stall_seen = (bench.read_reg(THB_REG_STATUS) & kStatusWbStall) != 0;
    }
    bench.tick(20000);
    const uint64_t refused_writes = bench.env.dram().stats().write_errors;
    bench.check(refused_writes > 8, "only " + std::to_string(refused_writes) +
                                        " write-backs were refused, so the slots never filled");
    const uint32_t irq = bench.read_reg(THB_REG_IRQ_STATUS);
    bench.check((irq & THB_IRQ_MEM_ERR_MASK) != 0, "no MEM_ERR interrupt");
    bench.check((irq & kIrqWbStall) != 0, "no WB_STALL interrupt");
    bench.check(stall_seen, "STATUS.WB_STALL never read 1");
    bench.check(bench.read_reg(THB_REG_AXI_ERR) != 0, "AXI_ERR did not count the refusals");
    bench.report(std::to_string(refused_writes) + " write-backs refused, " +
                 std::to_string(bench.refusals().size()) + " writes and " +
                 std::to_string(bench.lookup_errors_seen()) + " lookups answered with errors, " +
                 std::to_string(bench.writes_ok()) + " writes committed");

    // DRAM takes writes again, which ends the stall; a flush writes every failed line
    dram.write_error = 0.0;
    bench.drain(4000000);
    for (unsigned p = 0; p < 64; ++p) bench.lookup(lpn_of(kSetStride * (p % kLbs), p));
    bench.drain(400000);
    const bool ended = bench.run_until(
        [&] { return (bench.read_reg(THB_REG_STATUS) & kStatusWbStall) == 0; }, 200000);
    bench.check(ended, "STATUS.WB_STALL still set 200,000 cycles after DRAM took writes again");
    bench.write_reg(THB_REG_CMD, THB_CMD_FLUSH_MASK);
    const bool flushed = bench.run_until(
        [&] { return (bench.read_reg(THB_REG_STATUS) & THB_STATUS_FLUSH_BUSY_MASK) == 0; },
        400000);
    bench.check(flushed, "the flush never ended");
    bench.check_invariants();
  });
}

// The traffic of cache_wr_refuse, but with DRAM still refusing every write
// the host's requests are all answered within a bound, writes RspOk or
// RspErrMem and lookups with their data or RspErrMem. Once DRAM takes writes
// again the stall ends, every new write commits and a flush brings DRAM up to
// date.
int test_cache_wr_refuse_all(const Args& args) {
  constexpr uint32_t kSetStride = 8192;  // LBs per 32 KiB of directory
  constexpr uint32_t kLbs = 16;
  Drive drive;
  drive.lb_count = kSetStride * kLbs;
  drive.pb_count = 12;
  drive.reserve = kMinReserve;
  drive.watchdog = 200000;
  drive.max_cycles = 1500000;
  return sys::run_bench("cache_wr_refuse_all", args, drive, [&args](Bench& bench) {
    bench.format();
    bench.write_errors.insert(kRspErrMem);
    bench.lookup_errors.insert(kRspErrMem);
    AxiDram::Config& dram = bench.env.dram().config();
    dram.write_error = 1.0;
    dram.error_resp = AxiDram::kSlvErr;
    auto random_lpn = [&bench] {
      return lpn_of(kSetStride * static_cast<uint32_t>(bench.env.random() % kLbs),
                    static_cast<unsigned>(bench.env.random() % 64));
    };

    // Writes and lookups over the 16 LBs, whose lines evict each other
    const uint64_t requests = sys::plusarg(args, "requests", 3000);
    bench.set_source(
        [&bench, random_lpn](Bench::Ask& ask) {
          ask.op = bench.env.chance(0.6) ? kWrite : kLookup;
          ask.lpn = random_lpn();
          ask.size = 0;
          return true;
        },
        requests);
    bool stall_seen = false;
    while (!stall_seen && !bench.host_idle()) {
      bench.tick(200);
      stall_seen = (bench.read_reg(THB_REG_STATUS) & kStatusWbStall) != 0;
    }
    bench.check(stall_seen, "STATUS.WB_STALL never read 1 before the host ran out of requests");
    if (!stall_seen) return;
    const uint64_t stall_start = bench.now();

    // The rest of the requests, answered while DRAM still refuses every write
    bench.drain(800000);
    const uint64_t refused_writes = bench.env.dram().stats().write_errors;
    bench.check(refused_writes > 8, "only " + std::to_string(refused_writes) +
                                        " write-backs were refused, so the slots never filled");
    const uint32_t irq = bench.read_reg(THB_REG_IRQ_STATUS);
    bench.check((irq & THB_IRQ_MEM_ERR_MASK) != 0, "no MEM_ERR interrupt");
    bench.check((irq & kIrqWbStall) != 0, "no WB_STALL interrupt");
    bench.check(bench.read_reg(THB_REG_AXI_ERR) != 0, "AXI_ERR did not count the refusals");

    // Each answer of the stall within the bound, with a code the interface
    // gives for it (the bench has judged every lookup's data already)
    constexpr uint64_t kAnswerBound = 20000;
    uint64_t writes = 0;
    uint64_t write_errors = 0;
    uint64_t lookups = 0;
    uint64_t lookup_errors = 0;
    uint64_t slowest = 0;
    auto judge = [&](const Bench::Refusal& answer, bool write) {
      if (answer.accepted < stall_start) return;
      const uint64_t took = answer.answered - answer.accepted;
      slowest = std::max(slowest, took);
      const std::string what = std::string(write ? "write to " : "lookup of ") +
                               lpn_text(answer.lpn) + " taken at cycle " +
                               std::to_string(answer.accepted);
      bench.check(took <= kAnswerBound, what + " answered " + std::to_string(took) +
                                            " cycles later, during the stall");
      const bool error = answer.status == kRspErrMem;
      if (write) {
        ++writes;
        write_errors += error;
        bench.check(error || answer.status == kRspOk, what + " answered " + rsp_name(answer.status));
      } else {
        ++lookups;
        lookup_errors += error;
        bench.check(error || answer.status == kRspOk || answer.status == kRspUnmapped,
                    what + " answered " + rsp_name(answer.status));
      }
    };
    for (const Bench::Refusal& answer : bench.write_answers()) judge(answer, true);
    for (const Bench::Refusal& answer : bench.lookup_answers()) judge(answer, false);
    bench.report(std::to_string(refused_writes) + " write-backs refused; from the stall on " +
                 std::to_string(writes) + " writes (" + std::to_string(write_errors) +
                 " RspErrMem) and " + std::to_string(lookups) + " lookups (" +
                 std::to_string(lookup_errors) + " RspErrMem), the slowest answered after " +
                 std::to_string(slowest) + " cycles");
    bench.check(writes > 100 && lookups > 100, "too few requests taken during the stall");
    bench.check(write_errors != 0, "no write answered RspErrMem during the stall");
    bench.check(lookup_errors != 0, "no lookup answered RspErrMem during the stall");

    // DRAM takes writes again, which ends the stall, and writing goes on:
    // from here every write must commit
    dram.write_error = 0.0;
    const bool ended = bench.run_until(
        [&] { return (bench.read_reg(THB_REG_STATUS) & kStatusWbStall) == 0; }, 200000);
    bench.check(ended, "STATUS.WB_STALL still set 200,000 cycles after DRAM took writes again");
    bench.write_errors.clear();
    bench.lookup_errors.clear();
    const uint64_t ok_before = bench.writes_ok();
    for (unsigned p = 0; p < 128; ++p) bench.write(random_lpn());
    bench.drain(400000);
    bench.check(bench.writes_ok() == ok_before + 128,
                std::to_string(bench.writes_ok() - ok_before) +
                    " of 128 writes committed after the stall");
    for (unsigned p = 0; p < 64; ++p) bench.lookup(lpn_of(kSetStride * (p % kLbs), p));
    bench.drain(400000);
    bench.write_reg(THB_REG_CMD, THB_CMD_FLUSH_MASK);
    const bool flushed = bench.run_until(
        [&] { return (bench.read_reg(THB_REG_STATUS) & THB_STATUS_FLUSH_BUSY_MASK) == 0; },
        400000);
    bench.check(flushed, "the flush never ended");
    bench.check_invariants();
  });
}

}  // namespace thb::top
