// Top-level tests of GC's set-aside victims
#include <algorithm>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "ckpt_bench.h"
#include "vpi_user.h"

namespace thb::top {

using namespace ckpt;

namespace {

constexpr uint64_t kNever = ~uint64_t{0};
constexpr unsigned kAsideBatch = 16;

// Longest wait we allow for the answer of a write on the smallest drive. The
// slowest legal path is a victim's relocation followed by a one-PB checkpoint
// and its release, a few tens of thousands of cycles, and no checkpoint may
// fail in these tests, so no retry delay is involved.
constexpr uint64_t kAnswerBound = 500000;
constexpr uint32_t kOrderLbs = 2;

// When each data PB lost its last mapped LU, and the checks of every erase of
// a victim against the records committed before it. A relocation or an
// overwrite commits only after its program has completed, so the completion is
// a lower bound on the cycle at which the old location stopped being mapped.
// The image copy of a checkpoint begins after its quiet point, so a record
// whose copy began after that bound is the weakest record the rule allows.
class VictimLog {
 public:
  struct Erase {
    uint64_t pb = 0;
    uint64_t at = 0;
    uint64_t unmapped = 0;
    uint64_t release = 0;  // generation of the newest commit before the erase
  };

  explicit VictimLog(CkptBench& bench) : bench_(bench) {
    const auto completion = bench.on_completion;
    bench.on_completion = [this, completion](const FlashCmd& cmd, unsigned status, const uint32_t* words) {
      if (completion) completion(cmd, status, words);
      if (cmd.op == kFlashProgram && status == kFlashOk) programmed(cmd);
    };
    const auto before = bench.before_command;
    bench.before_command = [this, before](const FlashCmd& cmd) {
      if (before) before(cmd);
      if (armed && cmd.op == kFlashErase) erasing(cmd.pua >> 10);
    };
  }

  bool armed = false;
  std::vector<Erase> erases;
  unsigned uncovered = 0;

  // Programs completed after the record recovery loads are replayed, so their
  // commits come again at the earliest with the power-up
  void power_cycle() {
    const std::optional<CkptBench::Record> loaded = bench_.loadable();
    const uint64_t from = loaded ? loaded->start : 0;
    const uint64_t now = bench_.now();
    for (auto& [lpn, versions] : written_) {
      for (auto& [token, at] : versions) {
        if (at >= from) at = now;
      }
    }
    for (auto& [slot, at] : moved_) {
      if (at >= from) at = now;
    }
  }

  // Victims erased per releasing commit, from the given erase on
  std::map<uint64_t, unsigned> per_release(size_t first = 0) const {
    std::map<uint64_t, unsigned> count;
    for (size_t i = first; i < erases.size(); ++i) ++count[erases[i].release];
    return count;
  }

 private:
  static uint64_t slot_key(uint64_t pua, unsigned slot) { return (pua << 3) | slot; }

  void programmed(const FlashCmd& cmd) {
    const uint64_t pb = cmd.pua >> 10;
    if (pb >= bench_.drive.pb_count || cmd.oob.stream >= kStreams) return;
    const FlashModel::Unit* unit = bench_.flash.unit(cmd.pua);
    if (unit == nullptr || unit->state != FlashModel::UnitState::kProgrammed) return;
    const uint64_t now = bench_.now();
    for (unsigned slot = 0; slot < cmd.oob.count && slot < 8; ++slot) {
      const OobSlot& entry = cmd.oob.slots[slot];
      if (cmd.oob.stream == kStreamHost) {
        written_[entry.lpn].emplace(unit->tokens[slot], now);
      } else {
        moved_.emplace(slot_key(entry.src_pua, entry.src_slot), now);
      }
    }
  }

  // The earliest program that took this copy's LPN away from it, by moving it
  // or by writing a newer version, or kNever
  uint64_t lost_at(uint64_t pua, unsigned slot, uint64_t lpn, uint64_t token) const {
    uint64_t at = kNever;
    auto moved = moved_.find(slot_key(pua, slot));
    if (moved != moved_.end()) at = moved->second;
    auto versions = written_.find(lpn);
    if (versions != written_.end()) {
      for (auto it = versions->second.upper_bound(token); it != versions->second.end(); ++it) {
        at = std::min(at, it->second);
      }
    }
    return at;
  }

  void erasing(uint64_t pb) {
    if (pb >= bench_.drive.pb_count) return;
    const FlashModel::Pb* block = bench_.flash.pb(pb);
    if (block == nullptr) return;
    bool data = false;
    uint64_t unmapped = 0;
    for (const auto& [index, unit] : block->units) {
      if (unit.state != FlashModel::UnitState::kProgrammed || unit.oob.stream >= kStreams) continue;
      data = true;
      const uint64_t pua = (pb << 10) | index;
      for (unsigned slot = 0; slot < unit.oob.count && slot < 8; ++slot) {
        // A copy nothing took away was never mapped, or still is, which the
        // bench's own erase check catches
        const uint64_t at = lost_at(pua, slot, unit.oob.slots[slot].lpn, unit.tokens[slot]);
        if (at != kNever) unmapped = std::max(unmapped, at);
      }
    }
    if (!data) return;

    Erase erase{pb, bench_.now(), unmapped, 0};
    const CkptBench::Record* newest = nullptr;
    bool covered = false;
    for (const CkptBench::Record& record : bench_.records()) {
      if (record.done == 0 || record.done >= erase.at) continue;
      newest = &record;
      covered = covered || record.start > unmapped;
    }
    if (newest != nullptr) erase.release = newest->oob.seq;
    if (!covered) {
      ++uncovered;
      bench_.fail("victim PB " + std::to_string(pb) + " erased, its last mapped LU left at cycle " +
                  std::to_string(unmapped) + " and no record whose copy began after that had committed" +
                  (newest ? " (newest: generation " + std::to_string(newest->oob.seq) + ", copy began at " +
                                std::to_string(newest->start) + ", committed at " + std::to_string(newest->done) + ")"
                          : " (none since the format)"));
    }
    erases.push_back(erase);
  }

  CkptBench& bench_;
  std::unordered_map<uint64_t, std::map<uint64_t, uint64_t>> written_;  // LPN, token, first completion
  std::unordered_map<uint64_t, uint64_t> moved_;                         // source slot, first completion
};

// Periods can only change while the block is offline
void set_ckpt_period(CkptBench& bench, uint32_t period) {
  bench.enable(false);
  bench.write_reg(kRegCkptPeriod, period);
  bench.enable(true);
}

void run_until_idle(CkptBench& bench, uint64_t limit) {
  if (!bench.run_until([&bench] { return bench.host_idle(); }, limit)) {
    bench.fail("the host's writes were not all answered within " + std::to_string(limit) + " cycles");
    throw TestAbort{};
  }
}

std::string release_text(const std::map<uint64_t, unsigned>& releases) {
  std::string text;
  for (const auto& [generation, victims] : releases) {
    text += (text.empty() ? "" : " ") + std::to_string(generation) + ":" + std::to_string(victims);
  }
  return text;
}

Drive order_drive() {
  Drive drive;
  drive.lb_count = kOrderLbs;
  drive.pb_count = 40;
  drive.reserve = 2;
  drive.gc_threshold = 36;
  drive.ts_prescale = 16;
  drive.watchdog = 300000;
  drive.max_cycles = 60000000;
  return drive;
}

}  // namespace

// Random overwrites of two LBs on 40 PBs, first with periodic checkpoints and
// then with GC's requests alone until GC has had one. Every erased victim must
// follow a commit whose copy began after its last LU left, and without the
// timer GC must batch.
int test_aside_order(const Args& args) {
  Drive drive = order_drive();
  const uint32_t period = static_cast<uint32_t>(plusarg(args, "period", 2000));
  const uint64_t writes = plusarg(args, "writes", kAsideBatch * uint64_t{kUnitsPerPb});
  const uint64_t timed_writes = plusarg(args, "timed_writes", writes / 8);
  return run_ckpt_test("aside_order", args, drive, [&](CkptBench& bench) {
    VictimLog log(bench);
    bench.format();
    log.armed = true;
    for (uint32_t lb = 0; lb < kOrderLbs; ++lb) sequential_writes(bench, lb, 0, ref::kLusPerLb, kPuBytes);
    run_until_idle(bench, 20000000);

    // Timer and GC
    set_ckpt_period(bench, period);
    uint32_t commits = bench.read_reg(kRegCkpts);
    random_source(bench, kOrderLbs, 1.0, kPuBytes, timed_writes);
    run_until_idle(bench, 40000000);
    const size_t timed_victims = log.erases.size();
    const uint32_t timed_commits = bench.read_reg(kRegCkpts) - commits;
    bench.report("timer and GC: " + std::to_string(timed_victims) + " victims erased, " +
                 std::to_string(timed_commits) + " commits, victims by generation " +
                 release_text(log.per_release()));
    bench.check(timed_victims >= 2, "fewer than two victims erased with the timer running");

    // GC alone
    set_ckpt_period(bench, 0);
    bench.settle();
    commits = bench.read_reg(kRegCkpts);
    const uint32_t stalls = bench.read_reg(THB_REG_RESERVE_STALLS);
    const uint32_t fails = bench.read_reg(kRegCkptFails);
    const size_t first = log.erases.size();
    const uint64_t newest_before = bench.generation();
    // The phase ends once GC has had its first checkpoint, because the
    // writes after it only repeat the batch at a high cost in run time
    random_source(bench, kOrderLbs, 1.0, kPuBytes, writes);
    const uint64_t phase_end = bench.now() + 40000000;
    while (!bench.host_idle() && bench.now() < phase_end) {
      bench.tick(20000);
      if (bench.read_reg(kRegCkpts) != commits) bench.set_source(nullptr, 0);
    }
    run_until_idle(bench, 40000000);
    bench.settle();
    const uint32_t gc_commits = bench.read_reg(kRegCkpts) - commits;
    const uint32_t gc_stalls = bench.read_reg(THB_REG_RESERVE_STALLS) - stalls;
    std::map<uint64_t, unsigned> releases = log.per_release(first);
    releases.erase(newest_before);
    unsigned released = 0;
    unsigned smallest = ~0u;
    for (const auto& [generation, victims] : releases) {
      released += victims;
      smallest = std::min(smallest, victims);
    }
    bench.report("GC alone: " + std::to_string(gc_commits) + " commits, " + std::to_string(released) +
                 " victims released by them (generation:victims " + release_text(releases) + "), " +
                 std::to_string(gc_stalls) + " reserve stalls");
    bench.check(bench.read_reg(kRegCkptFails) == fails, "a checkpoint failed");
    // A PB of writes empties about one victim, so a long enough phase must
    // see GC ask for its batch
    if (writes >= kAsideBatch * uint64_t{kUnitsPerPb}) bench.check(gc_commits >= 1, "GC asked for no checkpoint");
    bench.check(gc_commits <= released / kAsideBatch + gc_stalls,
                std::to_string(gc_commits) + " commits for " + std::to_string(released) + " victims and " +
                    std::to_string(gc_stalls) + " reserve stalls, want at most one per " +
                    std::to_string(kAsideBatch) + " victims plus one per stall");
    if (gc_stalls == 0 && !releases.empty()) {
      bench.check(smallest >= kAsideBatch, "a commit GC asked for released " + std::to_string(smallest) +
                                               " victims with the host never at the reserve");
    }

    // The rest of the list goes with a commanded checkpoint
    bench.set_gc_threshold(0);
    bench.settle();
    bench.checkpoint();
    bench.settle();
    bench.report(std::to_string(log.erases.size()) + " victims erased in all, " + std::to_string(log.uncovered) +
                 " before a covering commit");
    bench.check_invariants();
  });
}

// The traffic of aside_order with periodic checkpoints, cut by power losses at
// random cycles. After each recovery every answered write is looked up, and
// victims erased after the loaded record must be mapped by nothing.
int test_aside_power(const Args& args) {
  Drive drive = order_drive();
  drive.ckpt_period = static_cast<uint32_t>(plusarg(args, "period", 2000));
  const unsigned losses = static_cast<unsigned>(plusarg(args, "power_cycles", 3));
  return run_ckpt_test("aside_power", args, drive, [&](CkptBench& bench) {
    VictimLog log(bench);
    bench.accept_write_errors = false;
    bench.format();
    log.armed = true;
    for (uint32_t lb = 0; lb < kOrderLbs; ++lb) sequential_writes(bench, lb, 0, ref::kLusPerLb, kPuBytes);
    run_until_idle(bench, 20000000);

    unsigned exposed = 0;
    for (unsigned loss = 0; loss < losses; ++loss) {
      random_source(bench, kOrderLbs, 0.9, kPuBytes, 1000000000);
      bench.tick(100000 + bench.env.random() % 400000);
      const std::optional<CkptBench::Record> loaded = bench.loadable();
      unsigned after = 0;
      for (const VictimLog::Erase& erase : log.erases) after += loaded && erase.at > loaded->done;
      exposed += after;
      bench.report("power loss " + std::to_string(loss + 1) + ": " + std::to_string(log.erases.size()) +
                   " victims erased so far, " + std::to_string(after) + " after the record recovery loads (generation " +
                   std::to_string(loaded ? loaded->oob.seq : 0) + ")");
      log.power_cycle();
      bench.power_cycle();
      bench.set_source(nullptr, 0);
      bench.recover();
      bench.check_answered();
    }
    random_source(bench, kOrderLbs, 0.9, kPuBytes, 2 * kUnitsPerPb);
    run_until_idle(bench, 20000000);
    bench.set_source(nullptr, 0);
    bench.report(std::to_string(exposed) + " victims were erased after the record a recovery loaded");
    bench.check(log.erases.size() >= 2, "fewer than two victims erased in the run");
    bench.set_gc_threshold(0);
    bench.settle();
    bench.checkpoint();
    bench.check_invariants();
  });
}

// The smallest drive with a one-PB image, filled and overwritten, with one GC
// program failure and one host program failure on the way. Every write must
// be answered in bounded time, with RspOk or RspErrFull. One LB only, because
// a bad PB takes the drive below its smallest size and two LBs then no longer
// fit, so that every later write is refused and no host program is left to fail.
int test_aside_small(const Args& args) {
  Drive drive;
  drive.lb_count = 1;
  drive.reserve = 2;
  drive.pb_count = drive.reserve + 5 + 2 * 1;
  drive.gc_threshold = 0;
  drive.ts_prescale = 16;
  drive.watchdog = 300000;
  drive.max_cycles = 60000000;
  const unsigned rounds = static_cast<unsigned>(plusarg(args, "rounds", 6));
  const uint64_t bound = plusarg(args, "answer_bound", kAnswerBound);
  return run_ckpt_test("aside_small", args, drive, [&](CkptBench& bench) {
    VictimLog log(bench);
    bench.accept_write_errors = true;
    bench.format();
    log.armed = true;
    bench.check(bench.image_pbs() == 1, "the image takes " + std::to_string(bench.image_pbs()) + " PBs, want 1");

    bool gc_armed = false;
    bool host_armed = false;
    std::optional<uint64_t> gc_failed;
    std::optional<uint64_t> host_failed;
    const auto before = bench.before_command;
    bench.before_command = [&](const FlashCmd& cmd) {
      if (before) before(cmd);
      if (cmd.op != kFlashProgram || (cmd.id >> 6) != kClientPacker) return;
      if (gc_armed && cmd.oob.stream == kStreamGc) {
        bench.flash.fail_program_at(cmd.pua);
        gc_armed = false;
        gc_failed = cmd.pua;
      }
      if (host_armed && cmd.oob.stream == kStreamHost) {
        bench.flash.fail_program_at(cmd.pua);
        host_armed = false;
        host_failed = cmd.pua;
      }
    };

    // Every unanswered write, with the cycle we first saw it waiting
    std::map<uint64_t, uint64_t> waiting;
    uint64_t longest = 0;
    auto watch = [&](uint64_t cycles) {
      const uint64_t end = bench.now() + cycles;
      while (bench.now() < end) {
        bench.tick(2000);
        std::map<uint64_t, uint64_t> next;
        for (uint32_t lb = 0; lb < drive.lb_count; ++lb) {
          for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
            for (const CkptBench::WriteState& write : bench.writes_to(lpn_of(lb, p))) {
              if (write.state != 0) continue;
              auto seen = waiting.find(write.token);
              next[write.token] = seen == waiting.end() ? bench.now() : seen->second;
            }
          }
        }
        waiting.swap(next);
        for (const auto& [token, since] : waiting) {
          longest = std::max(longest, bench.now() - since);
          if (bench.now() - since > bound) {
            bench.fail("write " + std::to_string(token) + " waits unanswered since cycle " + std::to_string(since));
            throw TestAbort{};
          }
        }
        if (bench.host_idle()) return;
      }
    };

    // Fill, then overwrite half of the drive per round
    for (uint32_t lb = 0; lb < drive.lb_count; ++lb) sequential_writes(bench, lb, 0, ref::kLusPerLb, kPuBytes);
    watch(20000000);
    for (unsigned round = 0; round < rounds; ++round) {
      if (round == 1) gc_armed = true;
      if (round == 3) host_armed = true;
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
        const uint32_t lb = static_cast<uint32_t>(bench.env.random() % drive.lb_count);
        bench.write(lpn_of(lb, static_cast<unsigned>(bench.env.random() % ref::kLusPerLb)), kPuBytes);
      }
      watch(20000000);
      bench.check(bench.host_idle(), "round " + std::to_string(round) + ": the host's writes did not finish");
      if (!bench.host_idle()) throw TestAbort{};
      bench.report("round " + std::to_string(round) + ": " + std::to_string(bench.writes_ok()) + " RspOk, " +
                   std::to_string(bench.write_errors()) + " errors, " + std::to_string(log.erases.size()) +
                   " victims erased, BAD_BLOCKS " + std::to_string(bench.read_reg(THB_REG_BAD_BLOCKS)));
    }

    // Answers: RspOk, or RspErrFull once a bad PB took the drive below its size
    unsigned full = 0;
    for (uint32_t lb = 0; lb < drive.lb_count; ++lb) {
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
        for (const CkptBench::WriteState& write : bench.writes_to(lpn_of(lb, p))) {
          if (write.state != 2) continue;
          bench.check(write.status == kRspErrFull, "write " + std::to_string(write.token) + " answered with status " +
                                                       std::to_string(write.status));
          ++full;
        }
      }
    }
    bench.report(std::to_string(bench.writes_ok()) + " writes answered RspOk, " + std::to_string(full) +
                 " RspErrFull, longest wait " + std::to_string(longest) + " cycles, " +
                 std::to_string(log.erases.size()) + " victims erased, GC failure at " +
                 (gc_failed ? place(*gc_failed, 0) : "none") + ", host failure at " +
                 (host_failed ? place(*host_failed, 0) : "none") + ", BAD_BLOCKS " +
                 std::to_string(bench.read_reg(THB_REG_BAD_BLOCKS)));
    bench.check(gc_failed.has_value(), "no GC program was failed");
    bench.check(host_failed.has_value(), "no host program was failed");
    bench.check(!log.erases.empty(), "no victim erased");
    bench.check(bench.read_reg(kRegCkptFails) == 0, "a checkpoint failed");
    bench.checkpoint();
    bench.check_invariants();
  });
}

namespace {

// Reads the state field of a PB's block-table entry from DRAM, after a flush
unsigned table_state(CkptBench& bench, uint64_t pb) {
  const uint64_t entry = bench.env.drive_config().block_base + 32 * pb;
  return (bench.env.dram().read_word(entry + 4) >> 16) & 7;
}

// Rounds of overwrites after the image programs of GC's first two checkpoints
// fail. Round k overwrites LB k mod lbs, the even positions in even rounds and
// the odd ones in odd rounds, and each round is answered before the next.
// Every write must be answered RspOk, and GC's set-aside PBs must come back
// through a commit after the failures.
int run_image_faults(const char* name, const Args& args, uint32_t lbs, uint32_t pbs, unsigned default_rounds) {
  Drive drive;
  drive.lb_count = lbs;
  drive.pb_count = pbs;
  drive.reserve = 2;
  drive.gc_threshold = 5;
  drive.heap_size = 64 * 1024;
  drive.batch_timeout = 32;
  drive.ts_prescale = 0;
  drive.ckpt_period = 0;
  drive.watchdog = 2000000;
  drive.max_cycles = 200000000;
  const unsigned rounds = static_cast<unsigned>(plusarg(args, "rounds", default_rounds));
  const uint64_t round_limit = plusarg(args, "round_limit", 6000000);
  return run_ckpt_test(name, args, drive, [&](CkptBench& bench) {
    bench.accept_write_errors = true;
    bench.format();
    const uint32_t first_generation = bench.generation();

    // The first image program of the next two attempts fails
    std::set<uint64_t> failed_pbs;
    unsigned armed = 0;
    uint32_t armed_generation = 0;
    const auto before = bench.before_command;
    bench.before_command = [&](const FlashCmd& cmd) {
      if (before) before(cmd);
      if (armed == 0 || (cmd.id >> 6) != kClientCkpt || cmd.op != kFlashProgramDram) return;
      if (bench.anchor_of(cmd.pua >> 10) >= 0 || cmd.oob.seq == armed_generation) return;
      bench.flash.fail_program_at(cmd.pua);
      failed_pbs.insert(cmd.pua >> 10);
      armed_generation = cmd.oob.seq;
      --armed;
    };

    for (uint32_t lb = 0; lb < lbs; ++lb) sequential_writes(bench, lb, 0, ref::kLusPerLb, kPuBytes);
    run_until_idle(bench, 20000000);
    armed = 2;

    const uint32_t fails = bench.read_reg(kRegCkptFails);
    uint32_t failed_generation = 0;
    for (unsigned round = 0; round < rounds; ++round) {
      const uint32_t lb = round % lbs;
      for (unsigned p = round % 2; p < ref::kLusPerLb; p += 2) bench.write(lpn_of(lb, p), kPuBytes);
      const bool done = bench.run_until([&bench] { return bench.host_idle(); }, round_limit);
      const uint32_t status = bench.read_reg(THB_REG_STATUS);
      bench.report("round " + std::to_string(round) + ": " + std::to_string(bench.writes_ok()) + " RspOk, " +
                   std::to_string(bench.write_errors()) + " errors, FREE_PBS " +
                   std::to_string(bench.read_reg(THB_REG_FREE_PBS)) + ", STATUS " + hex(status) + ", CKPT_FAILS " +
                   std::to_string(bench.read_reg(kRegCkptFails) - fails) + ", generation " +
                   std::to_string(bench.generation()));
      if (failed_generation == 0 && failed_pbs.size() == 2) failed_generation = armed_generation;
      if (!done) {
        bench.fail("round " + std::to_string(round) + " not answered within " + std::to_string(round_limit) +
                   " cycles");
        throw TestAbort{};
      }
    }

    bench.check(failed_pbs.size() == 2, std::to_string(failed_pbs.size()) + " image programs failed, want 2");
    bench.check(bench.read_reg(kRegCkptFails) - fails >= 2, "fewer than two checkpoints failed");
    bench.check(bench.write_errors() == 0, std::to_string(bench.write_errors()) + " writes answered with an error");
    bench.check(failed_generation != 0 && bench.generation() > failed_generation,
                "no checkpoint committed after the second failed image program (newest generation " +
                    std::to_string(bench.generation()) + ", first " + std::to_string(first_generation) + ")");
    bench.check(!(bench.read_reg(THB_REG_STATUS) & THB_STATUS_DRIVE_FULL_MASK), "STATUS.DRIVE_FULL still set");

    // Table after a flush, for the report
    armed = 0;
    bench.flush();
    std::string states;
    for (uint64_t pb = 0; pb < pbs; ++pb) states += std::to_string(table_state(bench, pb));
    bench.report("block table states by PB " + states + ", failed image PBs " + std::to_string(*failed_pbs.begin()) +
                 (failed_pbs.size() > 1 ? " and " + std::to_string(*failed_pbs.rbegin()) : ""));
    bench.set_gc_threshold(0);
    bench.settle();
    bench.checkpoint();
    bench.check_invariants();
  });
}

}  // namespace

// One LB on ten PBs, the smallest drive with a one-PB image and one PB more
int test_aside_image_fail(const Args& args) { return run_image_faults("aside_image_fail", args, 1, 10, 24); }

// Four LBs on 24 PBs
int test_aside_image_fail4(const Args& args) { return run_image_faults("aside_image_fail4", args, 4, 24, 48); }

namespace {

// A signal of the design by its name below the top, or -1 when it is not there
int64_t probe(const std::string& name) {
  static std::map<std::string, vpiHandle> handles;
  auto found = handles.find(name);
  if (found == handles.end()) {
    vpiHandle object = nullptr;
    for (const char* scope : {"thb_top.", "TOP.thb_top."}) {
      const std::string path = std::string(scope) + name;
      object = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
      if (object != nullptr) break;
    }
    found = handles.emplace(name, object).first;
  }
  if (found->second == nullptr) return -1;
  s_vpi_value value;
  value.format = vpiIntVal;
  vpi_get_value(found->second, &value);
  return value.value.integer;
}

// The bucket list of a PB's counts, as the block table computes it
unsigned list_of_counts(uint32_t curpgs, uint32_t maxpgs) {
  if (maxpgs == 0 || curpgs == 0) return 0;
  if (curpgs >= maxpgs) return 1023;
  const uint32_t index = (1024 * curpgs + maxpgs - 1) / maxpgs;
  return index == 0 ? 0 : index - 1;
}

constexpr int64_t kGcScan = 4;
constexpr int64_t kGcPollWait = 5;
constexpr int64_t kGcFence = 8;

}  // namespace

// A checkpoint whose quiet point comes while GC's emptied victim waits at its
// erase fence, so the image holds it as a victim with curpgs 0 and the bucket
// GC took it from. Host lookups held for 20,000 to 30,000 cycles keep the
// fence up. After a power loss and recovery the victim must be listed on the
// list of its counts, list 0.
int test_aside_rebuild_list(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 12;
  drive.reserve = 2;
  drive.gc_threshold = 3;
  drive.heap_size = 64 * 1024;
  drive.ts_prescale = 16;
  drive.watchdog = 400000;
  drive.max_cycles = 100000000;
  return run_ckpt_test("aside_rebuild_list", args, drive, [&](CkptBench& bench) {
    bench.format();
    for (uint32_t lb = 0; lb < drive.lb_count; ++lb) sequential_writes(bench, lb, 0, ref::kLusPerLb, kPuBytes);
    run_until_idle(bench, 20000000);
    if (probe("u_gc.state_q") < 0 || probe("u_gc.pbn_q") < 0 || probe("u_gc.last_curpgs_q") < 0) {
      bench.fail("GC's state, victim or poll answer cannot be read");
      throw TestAbort{};
    }

    // Overwrites and lookups until a victim that a poll saw with two or more
    // live LUs, so that it was taken from list 1 or above, waits at its fence.
    // The long releases start once GC scans its first victim.
    random_source(bench, drive.lb_count, 0.7, kPuBytes, 1000000);
    int64_t victim = -1;
    int64_t tracked = -1;
    int64_t most = 0;
    const uint64_t limit = bench.now() + 20000000;
    while (victim < 0 && bench.now() < limit) {
      bench.tick(64);
      const int64_t state = probe("u_gc.state_q");
      const int64_t pbn = probe("u_gc.pbn_q");
      if (state >= kGcScan && bench.traffic.release_min == 0) {
        bench.traffic.release_min = 20000;
        bench.traffic.release_max = 30000;
      }
      if (pbn != tracked) {
        tracked = pbn;
        most = 0;
      }
      if (state == kGcPollWait) most = std::max(most, probe("u_gc.last_curpgs_q"));
      if (state == kGcFence && most >= 2) victim = pbn;
    }
    bench.set_source(nullptr, 0);
    if (victim < 0) {
      bench.fail("no victim polled with two or more live LUs reached its fence within 20,000,000 cycles");
      throw TestAbort{};
    }
    bench.report("victim PB " + std::to_string(victim) + " at its fence, polled with up to " + std::to_string(most) +
                 " live LUs");
    bench.start_checkpoint();
    bench.wait_checkpoint(true);

    // Power loss, then recovery with GC kept off the rebuilt lists
    bench.set_gc_threshold(0);
    bench.power_cycle();
    bench.traffic.release_min = 0;
    bench.traffic.release_max = 20;
    bench.recover();
    bench.flush();
    const uint64_t entry = bench.env.drive_config().block_base + 32 * static_cast<uint64_t>(victim);
    const uint32_t counts = bench.env.dram().read_word(entry);
    const uint32_t status = bench.env.dram().read_word(entry + 4);
    const uint32_t curpgs = counts & 0x3fff;
    const uint32_t maxpgs = (counts >> 16) & 0x3fff;
    const unsigned state = (status >> 16) & 7;
    const unsigned bucket = (status >> 20) & 0x3ff;
    const unsigned want = list_of_counts(curpgs, maxpgs);
    bench.report("after recovery PB " + std::to_string(victim) + " is in state " + std::to_string(state) +
                 " on list " + std::to_string(bucket) + " with curpgs " + std::to_string(curpgs) + " of " +
                 std::to_string(maxpgs));
    bench.check(state == 3, "the victim is in state " + std::to_string(state) + " after recovery, want 3 (listed)");
    bench.check(bucket == want, "the victim is listed on list " + std::to_string(bucket) + ", its counts give list " +
                                    std::to_string(want));
    bench.check_answered();
    bench.check_invariants();
  });
}

}  // namespace thb::top
