// Top-level tests: every answered write comes back after a power loss
#include "tests_recovery.h"

#include <algorithm>
#include <map>
#include <optional>
#include <set>
#include <string>

#include "ckpt_bench.h"
#include "vpi_user.h"

namespace thb::top {

using namespace ckpt;

namespace {

// Configuration refusal, until the register header names them
constexpr uint32_t kStatusCfgErr = 1u << 9;
constexpr uint32_t kIrqCfgErr = 1u << 15;

void wait_ckpt_idle(CkptBench& bench) {
  const uint64_t start = bench.now();
  while (bench.read_reg(THB_REG_STATUS) & kStatusCkptBusy) {
    if (bench.now() - start > 2000000) {
      bench.fail("STATUS.CKPT_BUSY still set 2,000,000 cycles on");
      throw TestAbort{};
    }
    bench.tick(64);
  }
}

// The one write an LPN can resolve to, 0 while it has a choice
uint64_t answered_token(const CkptBench& bench, uint64_t lpn) {
  const std::set<uint64_t> tokens = bench.possible(lpn);
  return tokens.size() == 1 ? *tokens.begin() : 0;
}

std::optional<uint64_t> unit_of_token(const CkptBench& bench, uint64_t token) {
  if (token == 0) return std::nullopt;
  for (const auto& [pbn, block] : bench.flash.pbs()) {
    for (const auto& [index, unit] : block.units) {
      if (unit.state != FlashModel::UnitState::kProgrammed) continue;
      for (unsigned slot = 0; slot < unit.oob.count && slot < 8; ++slot) {
        if (unit.tokens[slot] == token) return (pbn << 10) | index;
      }
    }
  }
  return std::nullopt;
}

// Answered LPNs of positions 0 to count - 1 of an LB whose data lies in the
// PB above the given unit
unsigned answered_above(const CkptBench& bench, uint32_t lbn, unsigned count, uint64_t pb,
                        unsigned unit) {
  unsigned found = 0;
  for (unsigned p = 0; p < count; ++p) {
    const std::optional<uint64_t> pua = unit_of_token(bench, answered_token(bench, lpn_of(lbn, p)));
    if (pua && (*pua >> 10) == pb && (*pua & 1023) > unit) ++found;
  }
  return found;
}

unsigned programmed_between(const CkptBench& bench, uint64_t pb, unsigned first, unsigned last) {
  const FlashModel::Pb* block = bench.flash.pb(pb);
  unsigned count = 0;
  for (unsigned unit = first; block != nullptr && unit <= last; ++unit) {
    auto found = block->units.find(unit);
    count += found != block->units.end() &&
             found->second.state == FlashModel::UnitState::kProgrammed;
  }
  return count;
}

// Until the held command is the only one open, for 3,000 cycles in a row
void wait_only_held(CkptBench& bench, uint64_t limit) {
  const uint64_t end = bench.now() + limit;
  uint64_t since = bench.now();
  while (bench.now() - since < 3000) {
    if (bench.now() >= end) {
      bench.fail("the flash still had " + std::to_string(bench.flash.outstanding()) +
                 " commands open beside the held one");
      throw TestAbort{};
    }
    bench.tick();
    if (bench.flash.outstanding() != 1) since = bench.now();
  }
}

bool host_program(const FlashCmd& cmd) {
  return (cmd.id >> 6) == kClientPacker && cmd.op == kFlashProgram && cmd.oob.stream == kStreamHost;
}

// A drive with LB 0 written over 100 units and a checkpoint taken after them,
// so the host's open PB continues at unit 100 under the new floors
int64_t open_after_checkpoint(CkptBench& bench) {
  bench.format();
  wait_ckpt_idle(bench);
  sequential_writes(bench, 0, 0, 100, kPuBytes);
  bench.settle();
  bench.checkpoint();
  const int64_t pb = host_open_pb(bench);
  if (pb < 0) {
    bench.fail("no open host PB after 100 units");
    throw TestAbort{};
  }
  return pb;
}

// Power loss with no checkpoint since the given generation, then recovery
void power_loss(CkptBench& bench, uint32_t generation) {
  bench.check(bench.generation() == generation,
              "a checkpoint of generation " + std::to_string(bench.generation()) +
                  " was taken before the power loss, want none after " +
                  std::to_string(generation));
  bench.power_cycle();
  bench.recover();
  bench.check_answered();
}

Drive small_drive() {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 10;
  drive.reserve = 2;
  return drive;
}

}  // namespace

// The first PU of a host batch fails while its other PUs complete, and a
// checkpoint is taken once the retry is out and before the batch commits.
// The retry's sequence number lies above the other PUs, which must still be
// replayed.
int test_ckpt_retry_order(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("ckpt_retry_order", args, drive, [](CkptBench& bench) {
    const int64_t x = open_after_checkpoint(bench);
    const unsigned first = static_cast<unsigned>(bench.flash.pb(static_cast<uint64_t>(x))->last_unit + 1);
    const uint64_t failing = (static_cast<uint64_t>(x) << 10) | first;

    // Failure held until the later PUs complete, retry held until the
    // checkpoint has been asked for
    bool failure_held = true;
    bool retry_held = false;
    bool retry_issued = false;
    uint32_t retry_seq = 0;
    bench.flash.fail_program_at(failing);
    bench.flash.set_hold([&](const FlashCmd& cmd) {
      if (cmd.pua == failing) return failure_held;
      return retry_held && host_program(cmd) && (cmd.pua >> 10) != static_cast<uint64_t>(x);
    });
    bench.on_command = [&](const FlashCmd& cmd) {
      if (host_program(cmd) && cmd.pua != failing && cmd.oob.slots[0].lpn == lpn_of(1, 0)) {
        retry_issued = true;
        retry_seq = cmd.oob.seq;
      }
    };
    bench.traffic.size_delay_max = 4;
    sequential_writes(bench, 1, 0, 16, kPuBytes);
    wait_only_held(bench, 500000);
    const unsigned later = programmed_between(bench, static_cast<uint64_t>(x), first + 1, first + 15);
    bench.report(std::to_string(later) + " later PUs of the batch completed in PB " +
                 std::to_string(x) + " while the failure of unit " + std::to_string(first) +
                 " was held");
    if (later == 0) {
      bench.fail("no later PU of the batch completed ahead of the failed one");
      throw TestAbort{};
    }

    retry_held = true;
    failure_held = false;
    if (!bench.run_until([&retry_issued] { return retry_issued; }, 200000)) {
      bench.fail("the failed PU was never programmed again");
      throw TestAbort{};
    }
    const uint32_t generation = bench.generation();
    bench.start_checkpoint();
    bench.tick(200);
    retry_held = false;
    bench.wait_checkpoint(true);
    bench.flash.set_hold(nullptr);
    bench.drain();
    const std::optional<CkptBench::Record> record = bench.newest();
    if (record) {
      const RecordFields::Start host = record_fields(record->oob).start[kStreamHost];
      bench.report("retry seq " + std::to_string(retry_seq) + ", host start seq " +
                   std::to_string(host.seq) + " slot " + std::to_string(host.slot));
    }
    const unsigned gap = answered_above(bench, 1, 16, static_cast<uint64_t>(x), first);
    bench.report(std::to_string(gap) + " answered LPNs lie in PB " + std::to_string(x) +
                 " above the failed unit");
    bench.check(gap > 0, "no answered write lies in the PB above the failed unit");
    power_loss(bench, generation + 1);
    bench.check_invariants();
  });
}

// A program in the middle of a PB fails while later units of the PB
// complete, and the batch is answered. A power loss before the next
// checkpoint must keep the later units.
int test_recover_w3_gap(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("recover_w3_gap", args, drive, [](CkptBench& bench) {
    const int64_t x = open_after_checkpoint(bench);
    const uint32_t generation = bench.generation();
    const unsigned first = static_cast<unsigned>(bench.flash.pb(static_cast<uint64_t>(x))->last_unit + 1);
    const unsigned failing_unit = first + 8;
    const uint64_t failing = (static_cast<uint64_t>(x) << 10) | failing_unit;
    bool failure_held = true;
    bench.flash.fail_program_at(failing);
    bench.flash.set_hold([&](const FlashCmd& cmd) { return failure_held && cmd.pua == failing; });
    bench.traffic.size_delay_max = 4;
    sequential_writes(bench, 1, 0, 24, kPuBytes);
    wait_only_held(bench, 500000);
    const unsigned later = programmed_between(bench, static_cast<uint64_t>(x), failing_unit + 1, 1023);
    bench.report(std::to_string(later) + " units after unit " + std::to_string(failing_unit) +
                 " of PB " + std::to_string(x) + " completed ahead of its failure");
    if (later == 0) {
      bench.fail("no later unit of the PB completed ahead of the failed one");
      throw TestAbort{};
    }
    failure_held = false;
    bench.drain();
    bench.flash.set_hold(nullptr);
    const unsigned gap = answered_above(bench, 1, 24, static_cast<uint64_t>(x), failing_unit);
    bench.report(std::to_string(gap) + " answered LPNs lie after the failed unit");
    bench.check(gap > 0, "no answered write lies after the failed unit");
    power_loss(bench, generation);
    bench.check_invariants();
  });
}

// The checkpoint that ends a recovery fails on an image program. Recovery
// still ends with RECOVER_DONE, the failed PB is retired, that attempt's
// generation stays used, and the next checkpoint commits the one after it.
// A later power loss must load that checkpoint.
int test_recover_ckpt_fail(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("recover_ckpt_fail", args, drive, [](CkptBench& bench) {
    open_after_checkpoint(bench);
    const uint32_t generation = bench.generation();
    sequential_writes(bench, 1, 0, 40, kPuBytes);
    bench.settle();

    // Fail a program in the middle of the first image PB after the power loss
    bool armed = false;
    int64_t failed_pb = -1;
    bench.on_command = [&armed, &failed_pb, &bench](const FlashCmd& cmd) {
      if (armed && (cmd.id >> 6) == kClientCkpt && cmd.op == kFlashProgramDram &&
          bench.anchor_of(cmd.pua >> 10) < 0 && (cmd.pua & 1023) == 0) {
        failed_pb = static_cast<int64_t>(cmd.pua >> 10);
        bench.flash.fail_program_at(cmd.pua | ((bench.image.size() / 2) & 1023));
        armed = false;
      }
    };
    bench.check(bench.generation() == generation, "a checkpoint was taken before the power loss");
    bench.power_cycle();
    const uint32_t fails = bench.read_reg(kRegCkptFails);
    const uint32_t bad = bench.read_reg(THB_REG_BAD_BLOCKS);
    armed = true;
    bench.recovery_ckpt_fails = true;
    bench.recover();
    bench.recovery_ckpt_fails = false;
    bench.on_command = nullptr;
    if (failed_pb < 0) {
      bench.fail("the checkpoint after recovery programmed no image PB");
      throw TestAbort{};
    }
    bench.report("the image program in PB " + std::to_string(failed_pb) + " failed");
    bench.check(bench.read_reg(kRegCkptFails) == fails + 1, "CKPT_FAILS did not count the failure");
    bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) == bad + 1,
                "BAD_BLOCKS did not count PB " + std::to_string(failed_pb));
    bench.check(bench.read_reg(kRegCkptGen) == generation,
                "CKPT_GEN moved although no checkpoint committed");
    bench.check_answered();

    // Writes, then a checkpoint that skips the failed attempt's generation
    sequential_writes(bench, 2, 0, 40, kPuBytes);
    bench.settle();
    bench.checkpoint();
    bench.check(bench.generation() == generation + 2,
                "the checkpoint after the failed one committed generation " +
                    std::to_string(bench.generation()) + ", want " +
                    std::to_string(generation + 2));
    const std::optional<CkptBench::Record> newest = bench.newest();
    bench.check(newest && std::find(newest->pbs.begin(), newest->pbs.end(),
                                    static_cast<uint64_t>(failed_pb)) == newest->pbs.end(),
                "the retired PB holds the new image");

    sequential_writes(bench, 3, 0, 40, kPuBytes);
    bench.settle();
    power_loss(bench, generation + 2);
    bench.check_invariants();
  });
}

// A unit in the middle of a PB written since the checkpoint reads
// uncorrectable at recovery. Its data was overwritten later in the same PB,
// so every answered write is still readable.
int test_recover_w3_unc(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("recover_w3_unc", args, drive, [](CkptBench& bench) {
    const int64_t x = open_after_checkpoint(bench);
    const uint32_t generation = bench.generation();
    sequential_writes(bench, 1, 0, 64, kPuBytes);
    bench.drain();
    const uint64_t lpn = lpn_of(1, 25);
    const std::optional<uint64_t> old_unit = unit_of_token(bench, answered_token(bench, lpn));
    sequential_writes(bench, 1, 20, 10, kPuBytes);
    bench.settle();
    if (!old_unit || (*old_unit >> 10) != static_cast<uint64_t>(x)) {
      bench.fail("the first write of LPN " + lpn_text(lpn) + " is not in PB " + std::to_string(x));
      throw TestAbort{};
    }
    bench.check(unit_of_token(bench, answered_token(bench, lpn)) != old_unit,
                "the rewrite of LPN " + lpn_text(lpn) + " did not move it");
    bench.check(bench.flash.make_unreadable(*old_unit), "unit of the first write not programmed");
    const unsigned gap = answered_above(bench, 1, 64, static_cast<uint64_t>(x),
                                        static_cast<unsigned>(*old_unit & 1023));
    bench.report("unit " + std::to_string(*old_unit & 1023) + " of PB " + std::to_string(x) +
                 " reads uncorrectable, " + std::to_string(gap) + " answered LPNs lie after it");
    power_loss(bench, generation);
    bench.check_invariants();
  });
}

// Unit 0 of a PB opened since the checkpoint reads uncorrectable at
// recovery; its LUs were overwritten in later units of the PB
int test_recover_w3_unc0(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("recover_w3_unc0", args, drive, [](CkptBench& bench) {
    bench.format();
    wait_ckpt_idle(bench);
    const uint32_t generation = bench.generation();
    sequential_writes(bench, 0, 0, 64, kPuBytes);
    bench.drain();
    const std::optional<uint64_t> first_unit = unit_of_token(bench, answered_token(bench, lpn_of(0, 0)));
    sequential_writes(bench, 0, 0, 4, kPuBytes);
    bench.settle();
    if (!first_unit || (*first_unit & 1023) != 0) {
      bench.fail("the first write of LB 0 is not in unit 0 of a PB");
      throw TestAbort{};
    }
    const uint64_t x = *first_unit >> 10;
    for (unsigned p = 0; p < 64; ++p) {
      const std::optional<uint64_t> unit = unit_of_token(bench, answered_token(bench, lpn_of(0, p)));
      bench.check(unit && *unit != *first_unit, "LPN " + lpn_text(lpn_of(0, p)) + " still in unit 0");
    }
    bench.check(bench.flash.make_unreadable(*first_unit), "unit 0 not programmed");
    bench.report("unit 0 of PB " + std::to_string(x) + " reads uncorrectable, " +
                 std::to_string(answered_above(bench, 0, 64, x, 0)) + " answered LPNs lie after it");
    power_loss(bench, generation);
    bench.check_invariants();
  });
}

// Two units written since the checkpoint read uncorrectable at recovery, unit
// 0 of one PB and a unit in mid-PB, both overwritten later so nothing is
// lost. Recovery must read both, count its uncorrectable reads in
// READ_UNCORR and raise the interrupt.
int test_recover_unc_count(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("recover_unc_count", args, drive, [](CkptBench& bench) {
    bench.format();
    wait_ckpt_idle(bench);
    const uint32_t generation = bench.generation();
    sequential_writes(bench, 0, 0, 64, kPuBytes);
    bench.drain();
    const std::optional<uint64_t> first = unit_of_token(bench, answered_token(bench, lpn_of(0, 0)));
    sequential_writes(bench, 1, 0, 64, kPuBytes);
    bench.drain();
    const std::optional<uint64_t> middle =
        unit_of_token(bench, answered_token(bench, lpn_of(1, 25)));
    sequential_writes(bench, 0, 0, 4, kPuBytes);
    sequential_writes(bench, 1, 20, 10, kPuBytes);
    bench.settle();
    if (!first || (*first & 1023) != 0 || !middle || (*middle & 1023) == 0) {
      bench.fail("the first writes of LB 0 and LB 1 are not at unit 0 and in mid-PB");
      throw TestAbort{};
    }
    bench.check(unit_of_token(bench, answered_token(bench, lpn_of(0, 0))) != first &&
                    unit_of_token(bench, answered_token(bench, lpn_of(1, 25))) != middle,
                "the rewrites did not move the LPNs");
    bench.check(bench.flash.make_unreadable(*first), "unit 0 not programmed");
    bench.check(bench.flash.make_unreadable(*middle), "the unit in mid-PB not programmed");
    bench.report(place(*first, 0) + " and " + place(*middle, 0) + " read uncorrectable");

    // Uncorrectable reads of recovery as the flash port shows them
    std::map<uint64_t, unsigned> failed_reads;
    bench.on_completion = [&](const FlashCmd& cmd, unsigned status, const uint32_t*) {
      if ((cmd.id >> 6) == kClientCkpt && cmd.op == kFlashReadOob &&
          status == kFlashUncorrectable) {
        ++failed_reads[cmd.pua];
      }
    };
    power_loss(bench, generation);
    bench.on_completion = nullptr;
    unsigned reads = 0;
    for (const auto& [pua, count] : failed_reads) reads += count;
    const uint32_t counted = bench.read_reg(THB_REG_READ_UNCORR);
    bench.check(failed_reads.count(*first) != 0 && failed_reads.count(*middle) != 0,
                "recovery did not read both unreadable units");
    bench.check(counted == reads, "READ_UNCORR " + std::to_string(counted) + " after recovery, " +
                                      std::to_string(reads) + " uncorrectable reads at the port");
    bench.report("READ_UNCORR " + std::to_string(counted) + ", " + place(*first, 0) + " read " +
                 std::to_string(failed_reads[*first]) + " times, " + place(*middle, 0) + " " +
                 std::to_string(failed_reads[*middle]) + " times");
    bench.check(bench.recovery_irq() & THB_IRQ_READ_UNCORR_MASK,
                "IRQ_STATUS.READ_UNCORR not set by the recovery");
    bench.check_invariants();
  });
}

// A host write answered with an error (heap exhausted) keeps the LPN's old
// mapping until a power loss, and after recovery the LPN shows that mapping or
// the failed write
int test_recover_err_write(const Args& args) {
  Drive drive;
  drive.lb_count = 32;
  drive.pb_count = 12;
  drive.heap_size = 16384;
  return run_ckpt_test("recover_err_write", args, drive, [](CkptBench& bench) {
    bench.accept_write_errors = true;
    bench.traffic.size_tiny = 0.6;
    bench.traffic.size_medium = 0.4;
    bench.format();
    wait_ckpt_idle(bench);
    const uint32_t generation = bench.generation();
    random_source(bench, 32, 0.8, 0, 1500);
    bench.drain();
    bench.report(std::to_string(bench.write_errors()) + " writes answered with an error, " +
                 std::to_string(bench.writes_ok()) + " with RspOk");
    if (bench.write_errors() == 0) {
      bench.fail("the heap never ran out");
      throw TestAbort{};
    }
    bench.settle();
    power_loss(bench, generation);
    bench.accept_write_errors = false;
    bench.check_invariants();
  });
}

// The example of "Power loss" in doc/interface.rst on one LPN: write A is
// answered RspOk, write B RspErrHeap, and write C is programmed but not
// answered at the power loss. After recovery a lookup may return A, B or C
// and nothing else.
int test_recover_err_open(const Args& args) {
  Drive drive;
  drive.lb_count = 32;
  drive.pb_count = 12;
  drive.heap_size = 16384;
  return run_ckpt_test("recover_err_open", args, drive, [](CkptBench& bench) {
    bench.accept_write_errors = true;
    bench.traffic.size_tiny = 0.6;
    bench.traffic.size_medium = 0.4;
    bench.format();
    wait_ckpt_idle(bench);
    const uint32_t generation = bench.generation();
    const uint64_t lpn = lpn_of(0, 5);

    // A, then LBs 1 to 31 written at random until the heap runs out
    bench.write(lpn, kPuBytes);
    bench.drain();
    bench.set_source(
        [&bench](CkptBench::Ask& ask) {
          ask.op = kWrite;
          ask.lpn = lpn_of(1 + static_cast<uint32_t>(bench.env.random() % 31),
                           static_cast<unsigned>(bench.env.random() % ref::kLusPerLb));
          return true;
        },
        1500);
    bench.drain();
    if (bench.write_errors() == 0) {
      bench.fail("the heap never ran out");
      throw TestAbort{};
    }

    // B: waves of 64 scattered LUs of LB 0 with the LPN among them grow the
    // descriptor until its group is refused
    auto last = [&bench, lpn] { return bench.writes_to(lpn).back(); };
    std::set<unsigned> used{5};
    for (unsigned wave = 0; wave < 8 && !(last().state == 2); ++wave) {
      bench.write(lpn);
      for (unsigned i = 0; i < 63; ++i) {
        unsigned p = 0;
        do {
          p = static_cast<unsigned>(bench.env.random() % ref::kLusPerLb);
        } while (!used.insert(p).second);
        bench.write(lpn_of(0, p));
      }
      bench.drain();
    }
    const std::vector<CkptBench::WriteState> before = bench.writes_to(lpn);
    uint64_t token_a = 0;
    for (const CkptBench::WriteState& write : before) {
      if (write.state == 1) token_a = write.token;
    }
    const CkptBench::WriteState write_b = before.back();
    bench.check(token_a != 0, "no write of " + lpn_text(lpn) + " was answered RspOk");
    if (write_b.state != 2 || write_b.status != kRspErrHeap) {
      bench.fail("no write of " + lpn_text(lpn) + " was refused with RspErrHeap after one "
                 "answered RspOk: the case was not hit");
      throw TestAbort{};
    }

    // C goes out in one batch with a write of the next LPN, whose program is
    // held, so C is programmed and never answered
    const uint64_t other = lpn + 1;
    auto holds = [](const FlashCmd& cmd, uint64_t target) {
      if (!host_program(cmd)) return false;
      for (unsigned slot = 0; slot < cmd.oob.count && slot < 8; ++slot) {
        if (cmd.oob.slots[slot].lpn == target) return true;
      }
      return false;
    };
    bool programmed = false;
    bool held = false;
    bench.flash.set_hold([&](const FlashCmd& cmd) { return holds(cmd, other); });
    bench.on_command = [&](const FlashCmd& cmd) { held = held || holds(cmd, other); };
    bench.on_completion = [&](const FlashCmd& cmd, unsigned status, const uint32_t*) {
      programmed = programmed || (holds(cmd, lpn) && status == kFlashOk);
    };
    bench.write(lpn, kPuBytes);
    bench.write(other, kPuBytes);
    bench.run_until([&] { return programmed && held; }, 100000);
    bench.tick(2000);
    bench.on_command = nullptr;
    bench.on_completion = nullptr;
    const CkptBench::WriteState write_c = bench.writes_to(lpn).back();
    bench.check(programmed, "write C was not programmed");
    bench.check(held, "the program of the write beside C never reached the flash");
    bench.check(write_c.state == 0, "write C was answered before the power loss");

    // The held program is cut by the power loss
    bench.flash.set_hold(nullptr);
    bench.accept_write_errors = false;
    power_loss(bench, generation);
    const std::set<uint64_t> seen = bench.possible(lpn);
    const uint64_t token = seen.size() == 1 ? *seen.begin() : 0;
    const char* name = token == token_a   ? "A (RspOk)"
                       : token == write_b.token ? "B (RspErrHeap)"
                       : token == write_c.token ? "C (not answered)"
                                                : "none of them";
    bench.report(lpn_text(lpn) + " resolves to " + name + " after recovery");
    bench.check_invariants();
  });
}

namespace {

// Near a full heap, a host write programmed ahead of GC's relocations of LB L
// is held in flash until they have committed, so the update engine takes the
// relocation groups first and each finds a free half chunk. At a replay from
// the checkpoint before them, the host write comes first by sequence number
// and splits that half, and every relocation group finds the heap exhausted.
// L's LUs then keep the image's mapping into the victim, so the victim must
// still hold them: GC may erase it only under a newer record. With a heap of
// 8 KiB per LB and five chunks more (sized), the heap cannot run out and the
// erase may come at any time.
void run_gc_heap(CkptBench& bench, bool sized) {
  const uint32_t lb_l = 1;
  const uint64_t host_lpn = lpn_of(2, 0);
  bench.format();
  wait_ckpt_idle(bench);

  // Pairs of positions of L with a gap of two after each, written twice,
  // 1,024 units that fill the victim
  for (unsigned pass = 0; pass < 2; ++pass) {
    for (unsigned p = 0; p < 1024; p += 4) {
      bench.write(lpn_of(lb_l, p), kPuBytes);
      bench.write(lpn_of(lb_l, p + 1), kPuBytes);
    }
    bench.drain();
  }
  bench.settle();
  const int64_t victim = pb_of_token(bench, answered_token(bench, lpn_of(lb_l, 1021)));
  const FlashModel::Pb* block =
      victim < 0 ? nullptr : bench.flash.pb(static_cast<uint64_t>(victim));
  if (block == nullptr || block->last_unit != 1023 ||
      pb_of_token(bench, answered_token(bench, lpn_of(lb_l, 0))) != victim) {
    bench.fail("L's LUs do not fill one PB");
    throw TestAbort{};
  }

  // L's descriptor must take half the chunk, so that two copies fit and
  // nothing else does
  bench.flush();
  const ref::Regions& regions = bench.env.regions();
  AxiDram& dram = bench.env.dram();
  const uint32_t entry = dram.read_word(regions.dir_base + 4 * uint64_t{lb_l});
  const uint64_t start = regions.heap_base + 16 * uint64_t{entry};
  const ref::Parsed parsed = ref::parse_descriptor(
      [&dram, start](uint64_t index) { return dram.read_word(start + 4 * index); });
  bench.report("victim PB " + std::to_string(victim) + ", L's descriptor of class " +
               std::to_string(parsed.header.size_class) + " with " +
               std::to_string(parsed.header.num_ppa) + " ppa entries");
  if (entry == 0 || parsed.header.size_class != 8) {
    bench.fail("L's descriptor is not of class 8");
    throw TestAbort{};
  }

  bench.checkpoint();
  const uint32_t generation = bench.generation();

  // The host write is programmed first and held
  bool holding = true;
  bool host_issued = false;
  bool erased = false;
  uint32_t generation_at_erase = 0;
  unsigned relocated = 0;
  bench.flash.set_hold([&holding, host_lpn](const FlashCmd& cmd) {
    return holding && host_program(cmd) && cmd.oob.count != 0 && cmd.oob.slots[0].lpn == host_lpn;
  });
  bench.on_command = [&](const FlashCmd& cmd) {
    if (host_program(cmd) && cmd.oob.count != 0 && cmd.oob.slots[0].lpn == host_lpn) {
      host_issued = true;
    }
    // GC erases with checkpoints off; with them on the checkpoint's release
    // erases the victim GC set aside
    if (((cmd.id >> 6) == kClientGc || (cmd.id >> 6) == kClientCkpt) && cmd.op == kFlashErase &&
        (cmd.pua >> 10) == static_cast<uint64_t>(victim)) {
      erased = true;
      generation_at_erase = bench.generation();
    }
  };
  bench.on_completion = [&](const FlashCmd& cmd, unsigned status, const uint32_t*) {
    if ((cmd.id >> 6) == kClientPacker && cmd.op == kFlashProgram &&
        cmd.oob.stream == kStreamGc && status == kFlashOk) {
      relocated += cmd.oob.count;
    }
  };
  bench.write(host_lpn, kPuBytes);
  if (!bench.run_until([&host_issued] { return host_issued; }, 100000)) {
    bench.fail("the host write was never programmed");
    throw TestAbort{};
  }

  // GC relocates L's 512 live LUs and commits them while the host write waits
  bench.set_gc_threshold(bench.drive.pb_count - 2);
  if (!bench.run_until([&relocated] { return relocated >= 512; }, 3000000)) {
    bench.fail("GC relocated " + std::to_string(relocated) + " of L's 512 LUs");
    throw TestAbort{};
  }
  // The hold ends well inside the watchdog, since a checkpoint may have to
  // wait for it. Whether and when the victim is erased is up to GC, but
  // never under the record that its relocations postdate.
  bench.run_until([&erased] { return erased; }, 30000);
  bench.report(std::string("relocations programmed, victim ") +
               (erased ? "erased" : "not erased") + " while the host write was held");
  holding = false;
  bench.run_until([&erased] { return erased; }, 300000);
  bench.set_gc_threshold(0);
  bench.drain();
  bench.settle();
  if (erased && !sized) {
    bench.check(generation_at_erase > generation,
                "GC erased the victim under record " + std::to_string(generation_at_erase) +
                    ", which its relocations postdate");
  }

  // A replay from the older record must not lose L
  bench.power_cycle();
  bench.recover();
  bench.report("HEAP_EXHAUSTED " + std::to_string(bench.read_reg(THB_REG_HEAP_EXHAUSTED)) +
               " after recovery from generation " + std::to_string(bench.generation()));
  bench.check_answered();
  bench.check_invariants();
}

}  // namespace

int test_recover_gc_heap(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 10;
  drive.reserve = 2;
  drive.heap_size = 16384;  // one chunk of 8 KiB in use
  return run_ckpt_test("recover_gc_heap", args, drive,
                       [](CkptBench& bench) { run_gc_heap(bench, false); });
}

int test_recover_gc_heap_sized(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 10;
  drive.reserve = 2;
  drive.heap_size = 8192 * (4 + 5);
  return run_ckpt_test("recover_gc_heap_sized", args, drive,
                       [](CkptBench& bench) { run_gc_heap(bench, true); });
}

namespace {

// X is written after checkpoint 1 and GC then moves it away from its PB P
// and sets P aside, which the release of a newer checkpoint erases. The
// newest record is then made unreadable in one copy (both copies in
// recover_w5_both) before a power loss. Recovery must load it from the other copy and find every
// answered write, or, with no readable copy, fail, because checkpoint 1's
// floors no longer protect P.
void run_w5(CkptBench& bench, bool both_copies) {
  bench.format();
  wait_ckpt_idle(bench);
  bench.checkpoint();
  const uint32_t generation = bench.generation();
  const uint64_t x = lpn_of(2, 7);
  bench.write(x, kPuBytes);
  bench.drain();
  sequential_writes(bench, 0, 0, 1023, kPuBytes);
  bench.settle();
  const uint64_t token = answered_token(bench, x);
  const int64_t pb_p = pb_of_token(bench, token);
  if (pb_p < 0) {
    bench.fail("X is not in flash");
    throw TestAbort{};
  }

  bool erased = false;
  unsigned eraser = 0;
  uint32_t generation_at_erase = 0;
  bench.on_command = [&](const FlashCmd& cmd) {
    const unsigned client = cmd.id >> 6;
    if ((client == kClientGc || client == kClientCkpt) && cmd.op == kFlashErase &&
        (cmd.pua >> 10) == static_cast<uint64_t>(pb_p)) {
      erased = true;
      eraser = client;
      generation_at_erase = bench.generation();
    }
  };
  sequential_writes(bench, 0, 0, 1023, kPuBytes);
  bench.drain();
  bench.set_gc_threshold(bench.drive.pb_count - 2);

  // GC only sets P aside, and on an idle drive with few victims nothing asks
  // for the checkpoint whose release erases it. We ask each time GC has gone
  // quiet, so the commit comes after P was emptied.
  for (unsigned round = 0; round < 4 && !erased; ++round) {
    bench.settle();
    if (!erased) bench.checkpoint();
    bench.run_until([&erased] { return erased; }, 200000);
  }
  if (!erased) {
    bench.fail("PB " + std::to_string(pb_p) + " was never erased");
    throw TestAbort{};
  }
  bench.set_gc_threshold(0);
  bench.settle();
  bench.on_command = nullptr;
  bench.check(eraser == kClientCkpt, "GC erased P itself with checkpoints on");
  bench.check(generation_at_erase > generation, "P was erased under the record that X postdates");
  const int64_t moved = pb_of_token(bench, token, pb_p);
  bench.check(moved >= 0, "X was not relocated before P's erase");

  // Copy 0 of the newest record, and copy 1 if there is one
  const std::optional<CkptBench::Record> newest = bench.newest();
  if (!newest) throw TestAbort{};
  const uint64_t copy0 = newest->copy_pua[0];
  const uint64_t copy1 = newest->copy_pua[1];
  bench.check(bench.flash.make_unreadable(copy0), "the newest record is not on the flash");
  const bool second = copy1 != 0 && bench.flash.unit(copy1) != nullptr;
  if (both_copies && second) bench.flash.make_unreadable(copy1);
  bench.report("X relocated from PB " + std::to_string(pb_p) + " to PB " + std::to_string(moved) +
               ", record of generation " + std::to_string(newest->oob.seq) + " in anchor " +
               std::to_string(newest->anchor) + (second ? " has two copies, " : " has one copy, ") +
               (both_copies && second ? "both" : "the first") + " made uncorrectable");
  bench.power_cycle();
  if (both_copies) {
    bench.recover(false);
    return;
  }
  // With a readable second copy the newest record can still be loaded
  if (second) {
    bench.recover();
  } else if (!bench.recover_either()) {
    bench.report("recovery refused to go back to the older record");
    return;
  }
  bench.check_answered();
  bench.check_invariants();
}

}  // namespace

int test_recover_w5_record(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("recover_w5_record", args, drive,
                       [](CkptBench& bench) { run_w5(bench, false); });
}

int test_recover_w5_both(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("recover_w5_both", args, drive,
                       [](CkptBench& bench) { run_w5(bench, true); });
}

// ---------------------------------------------------------------------------
// Failed checkpoints while GC waits for its set-aside victims
// ---------------------------------------------------------------------------

namespace {

enum class CkptFault { kErase, kProgram, kFlush };

// After the format's checkpoint the host rewrites LB 0 whole, round after
// round, so every PB it fills is written after the newest checkpoint. GC must
// ask for a checkpoint before it can erase any of them, and that checkpoint
// meets the fault. The host needs more PBs than the drive has above the
// reserve, so the rounds complete only if GC asks again and erases.
int run_w1(const char* name, const Args& args, CkptFault fault) {
  // The smallest drive with a one-PB image and one PB more, which the erase
  // and program faults retire
  Drive drive = small_drive();
  drive.pb_count = 10;
  drive.ts_prescale = 16;
  drive.watchdog = 300000;
  return run_ckpt_test(name, args, drive, [fault](CkptBench& bench) {
    bench.format();
    wait_ckpt_idle(bench);
    const std::optional<CkptBench::Record> newest = bench.newest();
    if (!newest) throw TestAbort{};
    const uint32_t generation = bench.generation();
    const uint32_t fails = bench.read_reg(kRegCkptFails);
    const uint32_t bad_before = bench.read_reg(THB_REG_BAD_BLOCKS);

    // The erase fault hits the release of the image the next record
    // replaces, and the program fault unit image.size() / 2 of the next image
    std::vector<uint64_t> lines;
    bool program_armed = false;
    switch (fault) {
      case CkptFault::kErase:
        bench.flash.fail_erase_of(newest->pbs[0]);
        break;
      case CkptFault::kProgram:
        program_armed = true;
        break;
      case CkptFault::kFlush: {
        const DriveConfig& config = bench.env.drive_config();
        for (uint64_t addr = config.block_base;
             addr < config.block_base + 32 * uint64_t{bench.drive.pb_count}; addr += 64) {
          lines.push_back(addr);
          bench.env.dram().inject_error(addr, AxiDram::kSlvErr, AxiDram::kWrite);
        }
        break;
      }
    }
    unsigned gc_erases = 0;
    // A victim is erased by GC, or with checkpoints on by the release of the
    // checkpoint that let it go
    bench.on_command = [&gc_erases, &program_armed, &bench](const FlashCmd& cmd) {
      const uint64_t pb = cmd.pua >> 10;
      const auto* block = bench.flash.pb(pb);
      const auto first = block ? block->units.find(0) : decltype(block->units.end()){};
      const bool data = block && first != block->units.end() && first->second.oob.stream != kStreamCkpt;
      gc_erases += cmd.op == kFlashErase &&
                   ((cmd.id >> 6) == kClientGc || ((cmd.id >> 6) == kClientCkpt && bench.anchor_of(pb) < 0 && data));
      if (program_armed && (cmd.id >> 6) == kClientCkpt && cmd.op == kFlashProgramDram &&
          bench.anchor_of(cmd.pua >> 10) < 0 && (cmd.pua & 1023) == 0) {
        bench.flash.fail_program_at(cmd.pua | ((bench.image.size() / 2) & 1023));
        program_armed = false;
      }
    };
    bench.set_gc_threshold(bench.drive.pb_count - 2);
    for (unsigned round = 0; round < 6; ++round) sequential_writes(bench, 0, 0, 1024, kPuBytes);

    // Flush errors last 150,000 cycles after the first failure, in which the
    // retry delay allows at most four more attempts (16,384, 32,768 and
    // 65,536 cycles at TS_PRESCALE 16). Then they end and the retry commits.
    bool failed = false;
    bool cleared = lines.empty();
    bool irq = false;
    uint64_t failed_at = 0;
    const uint64_t start = bench.now();
    while (!bench.host_idle() || (failed && !cleared)) {
      if (bench.now() - start > 6000000) {
        bench.fail("the host's rounds are still open after 6,000,000 cycles, " +
                   std::to_string(gc_erases) + " GC erases");
        throw TestAbort{};
      }
      bench.tick(2000);
      if (!failed && bench.read_reg(kRegCkptFails) != fails) {
        failed = true;
        failed_at = bench.now();
        irq = bench.read_reg(THB_REG_IRQ_STATUS) & kIrqCkptFail;
      }
      if (failed && !cleared && bench.now() - failed_at > 150000) {
        const uint32_t attempts = bench.read_reg(kRegCkptFails) - fails;
        bench.report(std::to_string(attempts) + " checkpoints failed while the flush met errors");
        bench.check(attempts <= 6, std::to_string(attempts) +
                                       " failed checkpoints in 150,000 cycles, the retry delay allows 5");
        for (uint64_t addr : lines) bench.env.dram().clear_injected_error(addr);
        cleared = true;
      }
    }
    bench.tick(4);
    bench.on_command = nullptr;
    bench.report(std::to_string(bench.read_reg(kRegCkptFails) - fails) + " checkpoints failed, " +
                 std::to_string(gc_erases) + " GC erases, newest generation " +
                 std::to_string(bench.generation()));

    // A failed release erase retires its PB and fails no checkpoint
    if (fault != CkptFault::kErase) bench.check(failed, "the checkpoint GC asked for did not fail");
    if (fault == CkptFault::kErase) {
      bench.check(!failed, "a failed release erase failed a checkpoint");
      bench.check(bench.read_reg(THB_REG_BAD_BLOCKS) > bad_before,
                  "the image PB whose release erase failed was not retired");
    }
    if (failed) bench.check(irq, "IRQ_STATUS.CKPT_FAIL not set after the failed checkpoint");
    bench.check(gc_erases > 0, "GC never erased");
    bench.check(bench.generation() > generation, "no checkpoint committed after the fault");
    bench.set_gc_threshold(0);
    bench.settle();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();
    bench.check_invariants();
  });
}

}  // namespace

int test_ckpt_w1_erase(const Args& args) { return run_w1("ckpt_w1_erase", args, CkptFault::kErase); }

int test_ckpt_w1_program(const Args& args) {
  return run_w1("ckpt_w1_program", args, CkptFault::kProgram);
}

int test_ckpt_w1_flush(const Args& args) { return run_w1("ckpt_w1_flush", args, CkptFault::kFlush); }

// A drive with no room for two images and the spare beyond the reserve is
// refused. A 4 MiB heap gives 1,034 image units in two PBs, so with RESERVE 2
// the drive needs 11 PBs: with 10, enabling, format and recovery get PSLVERR,
// change nothing and set CFG_ERR.
int test_ckpt_w1_size(const Args& args) {
  Drive drive;
  drive.heap_size = 4 << 20;
  drive.pb_count = 11;
  return run_ckpt_test("ckpt_w1_size", args, drive, [](CkptBench& bench) {
    bench.report(std::to_string(bench.image.size()) + " image units");
    bench.configure();
    bench.write_reg(THB_REG_PB_COUNT, 10);
    bench.write_reg(THB_REG_IRQ_STATUS, kIrqAll);
    const uint64_t erases = bench.flash.stats().erases;
    const ApbResult format = bench.apb(true, THB_REG_CMD, kCmdFormat);
    bench.tick(2000);
    const ApbResult recover = bench.apb(true, THB_REG_CMD, kCmdRecover);
    bench.tick(2000);
    const ApbResult enable = bench.apb(true, THB_REG_CTRL, THB_CTRL_ENABLE_MASK);
    const uint32_t status = bench.read_reg(THB_REG_STATUS);
    const uint32_t irq = bench.read_reg(THB_REG_IRQ_STATUS);
    bench.check(format.slverr, "CMD.FORMAT taken with no room for two images");
    bench.check(recover.slverr, "CMD.RECOVER taken with no room for two images");
    bench.check(enable.slverr, "CTRL.ENABLE taken with no room for two images");
    bench.check(!(status & THB_STATUS_ONLINE_MASK), "the block went online");
    bench.check(status & kStatusCfgErr, "STATUS.CFG_ERR not set");
    bench.check(irq & kIrqCfgErr, "IRQ_STATUS.CFG_ERR not set");
    bench.check(bench.flash.stats().erases == erases, "the refused configuration erased flash");

    bench.power_cycle();
    bench.format();
    wait_ckpt_idle(bench);
    bench.check(!(bench.read_reg(THB_REG_STATUS) & kStatusCfgErr),
                "STATUS.CFG_ERR still set after a format that was taken");
    bench.check(bench.generation() == 1, "no checkpoint after the format with 11 PBs");
    random_source(bench, 8, 0.8, 0, 300);
    bench.settle();
    bench.checkpoint();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();
    bench.check_invariants();
  });
}

// Sequence numbers and serials preset just below their wrap through the
// commit record, then writes across both wraps, power losses, checkpoints
// and GC
int test_recover_w2_wrap(const Args& args) {
  Drive drive = small_drive();
  return run_ckpt_test("recover_w2_wrap", args, drive, [](CkptBench& bench) {
    bench.format();
    wait_ckpt_idle(bench);
    const std::optional<CkptBench::Record> record = bench.newest();
    if (!record) {
      bench.fail("no record after the format");
      throw TestAbort{};
    }
    const uint32_t seq_next = 0u - 300u;
    RecordFields fields = record_fields(record->oob);
    fields.seq_next = seq_next;
    for (unsigned s = 0; s < kStreams; ++s) {
      fields.start[s] = RecordFields::Start{};
      fields.start[s].seq = seq_next;
      fields.serial_next[s] = (uint64_t{s} << (kSerialBits - 2)) | kSerialCount;
    }
    bench.forge_record(fields);
    bench.power_cycle();
    bench.recover();

    // Across the wrap of the sequence number and then of the host serial
    const uint32_t generation = bench.generation();
    sequential_writes(bench, 0, 0, 1024, kPuBytes);
    sequential_writes(bench, 1, 0, 300, kPuBytes);
    bench.settle();
    bool seq_wrapped = false;
    bool serial_wrapped = false;
    for (const auto& [pbn, block] : bench.flash.pbs()) {
      if (pbn >= bench.drive.pb_count) continue;
      serial_wrapped = serial_wrapped || (block.has_serial && (block.serial & kSerialCount) == 0);
      for (const auto& [index, unit] : block.units) {
        seq_wrapped = seq_wrapped || (unit.state == FlashModel::UnitState::kProgrammed &&
                                      (unit.oob.seq & 0xffffffffull) < 100000);
      }
    }
    bench.check(seq_wrapped, "no data unit carries a sequence number past the wrap");
    bench.check(serial_wrapped, "no PB was opened with a serial past the wrap");
    power_loss(bench, generation);

    // GC and checkpoints after the wrap
    bench.set_gc_threshold(bench.drive.pb_count - 3);
    for (unsigned round = 0; round < 2; ++round) {
      random_source(bench, 2, 0.8, kPuBytes, 500);
      bench.drain();
      bench.checkpoint();
    }
    random_source(bench, 2, 0.8, kPuBytes, 200);
    bench.drain();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

namespace {

// Whether the heap allocator has given up its free lists, read through VPI
// only to tell that the test hit its case
bool heap_lists_given_up() {
  for (const char* path : {"thb_top.u_heap.u_seq.broken_q", "TOP.thb_top.u_heap.u_seq.broken_q"}) {
    vpiHandle object = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path), nullptr);
    if (object == nullptr) continue;
    s_vpi_value value;
    value.format = vpiIntVal;
    vpi_get_value(object, &value);
    return value.value.integer != 0;
  }
  return false;
}

}  // namespace

// A failed DRAM read makes the heap give up its free lists, and writes go on
// from its head caches and the bump region. The writes answered after the
// next checkpoint must come back after a power loss, so the heap loaded at
// recovery must still hand out blocks for the replay, and the drive must take
// writes after it.
int test_recover_heap_lists(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 12;
  drive.heap_size = 0x40000;
  return run_ckpt_test("recover_heap_lists", args, drive, [](CkptBench& bench) {
    bench.accept_write_errors = true;
    bench.accept_lookup_errors = true;
    bench.format();
    wait_ckpt_idle(bench);

    // Overwrites free old copies, and the checkpoint's spill leaves them on
    // the free lists in DRAM
    random_source(bench, 8, 0.9, 0, 1500);
    bench.drain();
    bench.settle();
    bench.checkpoint();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();

    // Recovery left the cache empty, so the first refill from a list reads
    // its head block from DRAM, where every heap line fails on its first
    // eight reads, more than the heap tries a refill or a write
    const ref::Regions& regions = bench.env.regions();
    for (uint64_t line = 0; line < regions.heap_size / 64; ++line) {
      bench.env.dram().inject_error(regions.heap_base + 64 * line, AxiDram::kSlvErr, AxiDram::kRead,
                                    8);
    }
    random_source(bench, 8, 0.9, 0, 600);
    bench.drain();
    bench.env.dram().clear_injected_errors();
    if (!heap_lists_given_up()) {
      bench.fail("the heap kept its free lists: the case was not hit");
      throw TestAbort{};
    }

    // Writes on the lost lists, a checkpoint, and writes answered after it
    random_source(bench, 8, 0.9, 0, 400);
    bench.drain();
    bench.settle();
    bench.checkpoint();
    const uint32_t generation = bench.generation();
    const uint64_t before = bench.writes_ok();
    random_source(bench, 8, 0.9, 0, 400);
    bench.drain();
    bench.check(bench.writes_ok() > before, "no write after the checkpoint was answered RspOk");
    bench.settle();
    power_loss(bench, generation);

    // The loaded heap still takes writes
    const uint64_t recovered = bench.writes_ok();
    random_source(bench, 8, 0.9, 0, 300);
    bench.drain();
    bench.check(bench.writes_ok() > recovered, "no write after the recovery was answered RspOk");
    bench.settle();
    bench.check_invariants();
  });
}

// Buddy lines that fail on every read. Recovery leaves the cache empty, so a
// refill from a free list reads its chunk's buddy line from DRAM, where every
// chunk's line now answers SLVERR. After four such refills in a row the heap
// gives its lists up, and the writes waiting for a block are answered, from
// the bump region or with RspErrHeap, instead of waiting for good.
int test_heap_refill_err(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 12;
  drive.heap_size = 0x40000;
  return run_ckpt_test("heap_refill_err", args, drive, [](CkptBench& bench) {
    constexpr uint64_t kWriteBound = 1000000;
    bench.accept_write_errors = true;
    bench.accept_lookup_errors = true;
    bench.format();
    wait_ckpt_idle(bench);

    // Overwrites leave freed blocks on the lists in DRAM
    random_source(bench, 8, 0.9, 0, 1500);
    bench.drain();
    bench.settle();
    bench.checkpoint();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();

    // Every chunk's buddy line fails, the state line (line 0) does not
    const DriveConfig& config = bench.env.drive_config();
    const uint64_t chunks = bench.env.regions().heap_size >> 13;
    for (uint64_t chunk = 1; chunk < chunks; ++chunk) {
      bench.env.dram().inject_error(config.heap_meta_base + 64 * chunk, AxiDram::kSlvErr, AxiDram::kRead);
    }
    const uint32_t mem_errors = bench.read_reg(THB_REG_MEM_ERR);
    const uint32_t exhausted = bench.read_reg(THB_REG_HEAP_EXHAUSTED);
    const uint64_t ok_before = bench.writes_ok();
    const uint64_t errors_before = bench.write_errors();
    const uint64_t start = bench.now();
    random_source(bench, 8, 0.9, 0, 600);
    bench.drain(kWriteBound);
    const uint32_t failed_reads = bench.read_reg(THB_REG_MEM_ERR) - mem_errors;
    bench.report("600 requests answered in " + std::to_string(bench.now() - start) + " cycles: " +
                 std::to_string(bench.writes_ok() - ok_before) + " writes RspOk, " +
                 std::to_string(bench.write_errors() - errors_before) + " with an error, MEM_ERR " +
                 std::to_string(failed_reads) + ", HEAP_EXHAUSTED " +
                 std::to_string(bench.read_reg(THB_REG_HEAP_EXHAUSTED) - exhausted));
    bench.check(heap_lists_given_up(), "the heap kept its free lists: the case was not hit");
    bench.check(failed_reads >= 4, "only " + std::to_string(failed_reads) + " failed DRAM reads");
    bench.check(bench.writes_ok() + bench.write_errors() == bench.writes_accepted(),
                std::to_string(bench.writes_accepted()) + " writes accepted, " +
                    std::to_string(bench.writes_ok() + bench.write_errors()) + " answered");
    bench.env.dram().clear_injected_errors();

    // The drive goes on from the bump region, through a checkpoint
    random_source(bench, 8, 0.9, 0, 300);
    bench.drain();
    bench.settle();
    bench.checkpoint();
    bench.check_invariants();
  });
}

namespace {

// The heap's cache port through VPI, to plant a DRAM error under one of its
// writes. Field positions follow thb_cache_req_t and thb_cache_rsp_t.
class HeapPortProbe {
 public:
  HeapPortProbe() {
    for (const char* name :
         {"cache_req_valid_o", "cache_req_ready_i", "cache_req_o", "cache_rsp_valid_i", "cache_rsp_i"}) {
      vpiHandle object = nullptr;
      for (const char* scope : {"thb_top.u_heap.", "TOP.thb_top.u_heap."}) {
        const std::string path = std::string(scope) + name;
        object = vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
        if (object != nullptr) break;
      }
      handles_.push_back(object);
    }
  }

  bool ready() const { return std::count(handles_.begin(), handles_.end(), nullptr) == 0; }

  // Line of a masked write the cache takes from the heap this cycle
  std::optional<uint64_t> masked_write() {
    if (bit(0, 0) == 0 || bit(1, 0) == 0) return std::nullopt;
    if (field(2, kReqOp, 3) != kCacheWriteMask) return std::nullopt;
    return field(2, kReqLine, 34);
  }

  // A write answered with an error this cycle
  bool write_failed() {
    return bit(3, 0) != 0 && field(4, kRspId, 8) == kIdWrite && field(4, kRspStatus, 2) != 0;
  }

 private:
  static constexpr unsigned kReqLine = 644;
  static constexpr unsigned kReqOp = 686;
  static constexpr unsigned kRspStatus = 513;
  static constexpr unsigned kRspId = 515;
  static constexpr uint64_t kCacheWriteMask = 1;
  static constexpr uint64_t kIdWrite = 0x80;

  uint64_t bit(size_t index, unsigned position) { return field(index, position, 1); }

  uint64_t field(size_t index, unsigned low, unsigned width) {
    s_vpi_value value;
    value.format = vpiVectorVal;
    vpi_get_value(static_cast<vpiHandle>(handles_[index]), &value);
    uint64_t result = 0;
    for (unsigned i = 0; i < width; ++i) {
      const unsigned position = low + i;
      result |= static_cast<uint64_t>((value.value.vector[position / 32].aval >> (position % 32)) & 1) << i;
    }
    return result;
  }

  std::vector<vpiHandle> handles_;
};

}  // namespace

// One heap write refused by DRAM. After a recovery the cache is empty, so
// the writes of the next checkpoint's spill into the lists miss, and a
// one-shot read error is planted under each masked write the heap sends into
// its heap region until one fails its fill. The heap must keep its free
// lists, so overwrites and checkpoints go on in a heap that only just holds
// them, with no write refused for want of heap, also across a power loss.
int test_heap_write_err(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 12;
  drive.heap_size = 0x20000;
  return run_ckpt_test("heap_write_err", args, drive, [](CkptBench& bench) {
    bench.accept_write_errors = true;
    bench.accept_lookup_errors = true;
    bench.format();
    wait_ckpt_idle(bench);

    // Overwrites leave freed blocks on the lists in DRAM
    random_source(bench, 8, 0.9, 0, 1500);
    bench.drain();
    bench.settle();
    bench.checkpoint();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();

    HeapPortProbe probe;
    if (!probe.ready()) {
      bench.fail("the heap's cache port is not visible through VPI");
      throw TestAbort{};
    }
    const ref::Regions& regions = bench.env.regions();
    const uint64_t heap_first = regions.heap_base >> 6;
    const uint64_t heap_end = (regions.heap_base + regions.heap_size) >> 6;
    std::vector<uint64_t> planted;
    bool failed = false;
    uint64_t failed_at = 0;
    random_source(bench, 8, 0.9, 0, 600);
    bench.drain();
    random_source(bench, 8, 0.9, 0, 3000);
    bench.start_checkpoint();
    bench.run_until(
        [&] {
          if (probe.write_failed()) {
            failed = true;
            failed_at = bench.now();
            return true;
          }
          const std::optional<uint64_t> line = probe.masked_write();
          if (line && *line >= heap_first && *line < heap_end) {
            bench.env.dram().inject_error(*line << 6, AxiDram::kSlvErr, AxiDram::kRead, 1);
            planted.push_back(*line);
          }
          return bench.host_idle();
        },
        3000000);
    bench.env.dram().clear_injected_errors();
    if (!failed) {
      bench.fail("no heap write failed under " + std::to_string(planted.size()) + " planted errors");
      throw TestAbort{};
    }
    bench.wait_checkpoint(true);
    bench.drain();
    bench.report("heap write refused at cycle " + std::to_string(failed_at) + ", " + std::to_string(planted.size()) +
                 " errors planted");
    bench.settle();

    // Overwrites and checkpoints with DRAM answering again
    const uint32_t exhausted = bench.read_reg(THB_REG_HEAP_EXHAUSTED);
    const uint64_t errors = bench.write_errors();
    const uint64_t ok = bench.writes_ok();
    for (unsigned round = 0; round < 6; ++round) {
      random_source(bench, 8, 0.9, 0, 800);
      bench.drain();
      bench.settle();
      bench.checkpoint();
    }
    random_source(bench, 8, 0.9, 0, 400);
    bench.drain();
    bench.settle();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();
    random_source(bench, 8, 0.9, 0, 800);
    bench.drain();
    bench.settle();
    bench.checkpoint();

    const uint32_t refused = bench.read_reg(THB_REG_HEAP_EXHAUSTED) - exhausted;
    bench.report(std::to_string(bench.writes_ok() - ok) + " writes RspOk after the error, " +
                 std::to_string(bench.write_errors() - errors) + " with an error, HEAP_EXHAUSTED " +
                 std::to_string(refused));
    bench.check(refused == 0, "HEAP_EXHAUSTED counted " + std::to_string(refused) + " after the failed write");
    bench.check(bench.write_errors() == errors,
                std::to_string(bench.write_errors() - errors) + " writes answered with an error after the failed write");
    bench.check(bench.writes_ok() + bench.write_errors() == bench.writes_accepted(),
                std::to_string(bench.writes_accepted()) + " writes accepted, " +
                    std::to_string(bench.writes_ok() + bench.write_errors()) + " answered");
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

// Host writes and lookups, GC, scrub and periodic checkpoints at once, with
// program and erase failures, DRAM read errors, backpressure on every port
// and power losses at random points
int test_soak_recover(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 10;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  drive.ts_prescale = 16;
  drive.ckpt_period = 600;
  drive.scrub_period = 3000;
  drive.watchdog = 200000;
  drive.max_cycles = 20000000;
  return run_ckpt_test("soak_recover", args, drive, [&args](CkptBench& bench) {
    bench.accept_write_errors = true;
    bench.accept_lookup_errors = true;
    bench.traffic.issue = 0.8;
    bench.traffic.rsp_ready = 0.6;
    bench.traffic.rel_valid = 0.7;
    bench.traffic.release_max = 200;
    bench.traffic.size_tiny = 0.1;
    bench.traffic.size_medium = 0.3;
    bench.flash.config().cmd_ready = 0.6;
    bench.flash.config().cpl_valid = 0.6;
    bench.env.dram().set_backpressure(0.7, 0.7);
    bench.format();
    bench.flash.config().program_fail = 0.002;

    const ref::Regions& regions = bench.env.regions();
    const unsigned cycles = static_cast<unsigned>(plusarg(args, "power_cycles", 2));
    const uint64_t span = plusarg(args, "span", 20000);
    unsigned erase_faults = 0;
    for (unsigned i = 0; i < cycles; ++i) {
      random_source(bench, 2, 0.6, 0, 1000000000);
      for (unsigned k = 0; k < 3; ++k) {
        const uint64_t line = bench.env.random() % (regions.heap_size / 64);
        bench.env.dram().inject_error(regions.heap_base + 64 * line, AxiDram::kSlvErr,
                                      AxiDram::kRead, 1);
      }
      // A host program a few units ahead of the open PB's last one fails, so
      // that later units of the PB may complete before the failure is seen
      const int64_t open = host_open_pb(bench);
      int64_t planted = -1;
      if (open >= 0) {
        const int last = bench.flash.pb(static_cast<uint64_t>(open))->last_unit;
        const uint64_t unit = static_cast<uint64_t>(last) + 4 + bench.env.random() % 16;
        if (unit < kUnitsPerPb) {
          planted = static_cast<int64_t>((static_cast<uint64_t>(open) << 10) | unit);
          bench.flash.fail_program_at(static_cast<uint64_t>(planted));
        }
      }
      if (erase_faults < 2 && bench.env.chance(0.5)) {
        bench.flash.fail_erase_of(bench.env.random() % bench.drive.pb_count);
        ++erase_faults;
      }
      bench.tick(span + bench.env.random() % span);

      // No program failures in the recovery and its checkpoint, which the
      // recovery checks expect to commit. A planted failure that the host never
      // reached is taken back too, because it outlives the erase of its PB and
      // would fail the image program of whichever checkpoint takes that PB.
      bench.flash.config().program_fail = 0.0;
      if (planted >= 0 && bench.flash.cancel_program_fail(static_cast<uint64_t>(planted))) {
        bench.report("planted program failure at PB " + std::to_string(planted >> 10) + " unit " +
                     std::to_string(planted & 1023) + " not reached before the power cycle");
      }
      bench.power_cycle();
      bench.recover();
      bench.set_source(nullptr, 0);
      bench.check_answered();
      bench.flash.config().program_fail = 0.002;
    }
    random_source(bench, 2, 0.6, 0, 1000000000);
    bench.tick(span);
    bench.set_source(nullptr, 0);
    bench.flash.config().program_fail = 0.0;
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

}  // namespace thb::top
