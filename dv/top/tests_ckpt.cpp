// Top-level tests of checkpoints, power cycles and recovery
#include "tests_ckpt.h"

#include <algorithm>
#include <functional>
#include <optional>
#include <set>

#include "ckpt_bench.h"

namespace thb::top {

using namespace ckpt;

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------

// A checkpoint of an idle drive, its image and record checked field by field,
// a second one appended after it in the same anchor, then a power cycle and
// recovery
int test_ckpt_basic(const Args& args) {
  Drive drive;
  return run_ckpt_test("ckpt_basic", args, drive, [](CkptBench& bench) {
    bench.format();
    random_source(bench, 4, 1.0, 0, 400);
    bench.settle();
    bench.checkpoint();

    const std::optional<CkptBench::Record> first = bench.newest();
    if (!first) throw TestAbort{};
    const Oob& oob = first->oob;
    bench.check(bench.records().front().oob.seq == 1,
                "first record after the format has generation " +
                    std::to_string(bench.records().front().oob.seq));
    bench.report(std::to_string(bench.records().size()) +
                 " records since the format, the requested checkpoint went to anchor " +
                 std::to_string(first->anchor) + ", " + std::to_string(bench.image.size()) +
                 " image units");

    // Nothing uncommitted: the host start names the next unit of its open PB
    const RecordFields fields = record_fields(oob);
    const RecordFields::Start& host = fields.start[kStreamHost];
    bench.check(host.seq == fields.seq_next && host.slot == 0,
                "idle drive: host start seq " + std::to_string(host.seq) + " slot " +
                    std::to_string(host.slot) + ", want seq_next " +
                    std::to_string(fields.seq_next) + " slot 0");
    const int64_t open = host_open_pb(bench);
    if (open >= 0) {
      const uint32_t serial = bench.flash.pb(static_cast<uint64_t>(open))->serial;
      bench.check(host.valid && host.serial == serial,
                  "host start serial " + hex(host.serial) + ", the open PB " +
                      std::to_string(open) + " has serial " + hex(serial));
      bench.check((fields.serial_next[kStreamHost] & kSerialCount) > (serial & kSerialCount),
                  "host serial_next " + hex(fields.serial_next[kStreamHost]) +
                      " not above the open PB's");
    }
    const FlashModel::Unit* stored = bench.flash.unit(first->copy_pua[0]);
    bench.check(stored != nullptr && stored->state == FlashModel::UnitState::kProgrammed &&
                    stored->oob.seq == oob.seq && stored->oob.stream == kStreamCkpt &&
                    first->copy_pua[1] == first->copy_pua[0] + 1,
                "the flash does not hold the record's two copies side by side in its anchor");

    // A second checkpoint follows in the next units, and the first image's PBs
    // go back to the pool
    random_source(bench, 4, 0.8, 0, 300);
    bench.settle();
    bench.checkpoint();
    const std::optional<CkptBench::Record> second = bench.newest();
    bench.check(second && second->oob.seq == oob.seq + 1 && second->anchor == first->anchor &&
                    second->copy_pua[0] == first->copy_pua[1] + 1,
                "the second checkpoint did not append the next generation after the first");
    bench.settle();
    for (uint64_t pb : first->pbs) {
      bench.check(bench.image_held().count(pb) == 0,
                  "PB " + std::to_string(pb) + " of the replaced image was not released");
    }

    bench.power_cycle();
    bench.recover();
    random_source(bench, 4, 0.5, 0, 200);
    bench.check_invariants();
  });
}

// Answered writes after the checkpoint, and a power cycle in mid-traffic
int test_ckpt_after(const Args& args) {
  Drive drive;
  return run_ckpt_test("ckpt_after", args, drive, [](CkptBench& bench) {
    bench.format();
    random_source(bench, 4, 1.0, 0, 300);
    bench.settle();
    bench.checkpoint();
    random_source(bench, 4, 0.7, 0, 600);
    bench.drain();
    random_source(bench, 4, 0.7, 0, 100000);
    bench.tick(2000 + bench.env.random() % 4000);
    bench.power_cycle();
    bench.set_source(nullptr, 0);
    bench.recover();
    random_source(bench, 4, 0.5, 0, 300);
    bench.check_invariants();
  });
}

// Power cycles while a checkpoint programs its image, with copy 0 in flight
// and with copy 1 in flight: recovery loads the older record, or the new one
// once its copy 0 completed
int test_ckpt_reset_during(const Args& args) {
  Drive drive;
  return run_ckpt_test("ckpt_reset_during", args, drive, [](CkptBench& bench) {
    bench.format();
    random_source(bench, 4, 1.0, 0, 300);
    bench.settle();
    bench.checkpoint();
    const char* points[] = {"during the image programs", "with copy 0 in flight",
                            "with copy 1 in flight"};
    for (unsigned point = 0; point < 3; ++point) {
      random_source(bench, 4, 0.8, 0, 200);
      bench.drain();
      const uint32_t generation = bench.generation();
      bench.start_checkpoint();
      std::function<bool()> reached;
      if (point == 0) reached = [&bench] { return bench.image_issued() >= (bench.image.size() + 1) / 2; };
      if (point == 1) reached = [&bench] { return bench.record_in_flight() && !bench.copy0_done(); };
      if (point == 2) reached = [&bench] { return bench.copy0_done() && bench.record_in_flight(); };
      if (!bench.run_until(reached, 1000000)) {
        bench.fail(std::string("the checkpoint never got to the point ") + points[point]);
        throw TestAbort{};
      }
      bench.check(bench.generation() == generation, "a record committed before the power cycle");
      bench.report(std::string("power cycle ") + points[point]);
      bench.power_cycle();
      bench.recover();
    }
    random_source(bench, 4, 0.5, 0, 200);
    bench.check_invariants();
  });
}

// A checkpoint while GC relocations are being programmed (DR5)
int test_ckpt_dr5(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 9;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  return run_ckpt_test("ckpt_dr5", args, drive, [](CkptBench& bench) {
    bench.traffic.size_tiny = 0.05;
    bench.traffic.size_medium = 0.15;
    bench.format();
    bool relocating = false;
    bench.on_command = [&bench, &relocating](const FlashCmd& cmd) {
      if ((cmd.id >> 6) == kClientPacker && cmd.op == kFlashProgram && cmd.oob.stream == kStreamGc) {
        relocating = true;
      }
    };
    random_source(bench, 2, 0.8, 0, 100000);
    if (!bench.run_until([&relocating] { return relocating; }, 2000000)) {
      bench.fail("GC never programmed a relocation");
      throw TestAbort{};
    }
    bench.checkpoint();
    const std::optional<CkptBench::Record> record = bench.newest();
    const bool gc_start = record && record_fields(record->oob).start[kStreamGc].valid;
    bench.report(std::string("checkpoint with a GC program in flight, GC start ") +
                 (gc_start ? "valid" : "not valid"));
    bench.tick(2000 + bench.env.random() % 8000);
    bench.power_cycle();
    bench.recover();
    bench.tick(5000 + bench.env.random() % 10000);
    bench.set_source(nullptr, 0);
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

// A host batch across the end of PB A, programmed and not committed at the
// checkpoint, answered after it, survives a power cycle; and GC does not
// erase A before a later checkpoint commits
int test_ckpt_case1(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 10;
  drive.reserve = 2;
  return run_ckpt_test("ckpt_case1", args, drive, [](CkptBench& bench) {
    bench.format();
    sequential_writes(bench, 0, 0, 1000, kPuBytes);
    bench.settle();
    const int64_t pb_a = host_open_pb(bench);
    if (pb_a < 0) {
      bench.fail("no open host PB after 1,000 units");
      throw TestAbort{};
    }
    const FlashModel::Pb* block = bench.flash.pb(static_cast<uint64_t>(pb_a));
    bench.check(block->last_unit == 999, "PB A holds " + std::to_string(block->last_unit + 1) +
                                             " units, want 1,000");

    // The batch; the checkpoint starts with its first program
    bool batch_started = false;
    uint32_t first_seq = 0;
    bench.on_command = [&](const FlashCmd& cmd) {
      if (!batch_started && (cmd.id >> 6) == kClientPacker && cmd.op == kFlashProgram &&
          cmd.oob.stream == kStreamHost && (cmd.oob.slots[0].lpn >> ref::kPosBits) == 1) {
        batch_started = true;
        first_seq = cmd.oob.seq;
      }
    };
    bench.traffic.size_delay_max = 4;
    sequential_writes(bench, 1, 0, 64, kPuBytes);
    if (!bench.run_until([&batch_started] { return batch_started; }, 200000)) {
      bench.fail("the batch was never programmed");
      throw TestAbort{};
    }
    bench.start_checkpoint();
    bench.wait_checkpoint(true);
    const std::optional<CkptBench::Record> record = bench.newest();
    if (!record) throw TestAbort{};
    const uint32_t generation = record->oob.seq;
    const RecordFields::Start host = record_fields(record->oob).start[kStreamHost];
    const uint32_t serial_a = block->serial;
    bench.check(host.valid && host.serial == serial_a && host.seq == first_seq && host.slot == 0,
                "host start is seq " + std::to_string(host.seq) + " slot " +
                    std::to_string(host.slot) + " serial " + hex(host.serial) +
                    ", want the batch's first unit, seq " + std::to_string(first_seq) +
                    " slot 0 in PB A (serial " + hex(serial_a) + ")");
    bench.drain();
    bench.traffic.size_delay_max = 40;

    // The batch straddles A and the next PB
    std::set<int64_t> pbs;
    for (unsigned p = 0; p < 64; ++p) {
      const std::set<uint64_t> tokens = bench.possible(lpn_of(1, p));
      if (tokens.size() == 1) pbs.insert(pb_of_token(bench, *tokens.begin()));
    }
    bench.check(pbs.size() == 2 && pbs.count(pb_a) == 1,
                "the batch lies in " + std::to_string(pbs.size()) + " PBs, want A and the next");

    // A emptied, so GC takes it; its erase must wait for a later checkpoint
    uint32_t generation_at_erase = 0;
    bool erased = false;
    unsigned eraser = 0;
    bench.on_command = [&](const FlashCmd& cmd) {
      const unsigned client = cmd.id >> 6;
      if ((client == kClientGc || client == kClientCkpt) && cmd.op == kFlashErase &&
          (cmd.pua >> 10) == static_cast<uint64_t>(pb_a)) {
        erased = true;
        eraser = client;
        generation_at_erase = bench.generation();
      }
    };
    sequential_writes(bench, 0, 0, 1000, kPuBytes);
    bench.drain();
    bench.set_gc_threshold(bench.drive.pb_count - 2);
    // GC only sets A aside, and with few victims nothing asks for the
    // checkpoint whose release erases it, so we ask once GC has gone quiet
    for (unsigned round = 0; round < 4 && !erased; ++round) {
      bench.settle();
      if (!erased) bench.checkpoint();
      bench.run_until([&erased] { return erased; }, 200000);
    }
    if (!erased) {
      bench.fail("PB A was never erased");
    } else {
      bench.check(eraser == kClientCkpt, "GC erased PB A itself with checkpoints on");
      bench.check(generation_at_erase > generation,
                  "GC erased PB A with generation " + std::to_string(generation_at_erase) +
                      " the newest record, the batch was uncommitted in it");
    }
    bench.set_gc_threshold(0);
    bench.settle();
    bench.power_cycle();
    bench.recover();
    bench.check_invariants();
  });
}

// X written to PB P after a checkpoint, P collected by GC: P is erased only
// after a newer checkpoint, and X keeps its latest data across a power cycle
// (DR6)
int test_ckpt_dr6(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 10;
  drive.reserve = 2;
  return run_ckpt_test("ckpt_dr6", args, drive, [](CkptBench& bench) {
    bench.format();
    bench.checkpoint();
    const uint32_t generation = bench.generation();
    const uint64_t x = lpn_of(2, 7);
    bench.write(x, kPuBytes);
    bench.drain();
    sequential_writes(bench, 0, 0, 1023, kPuBytes);
    bench.settle();
    const std::set<uint64_t> tokens = bench.possible(x);
    const int64_t pb_p = tokens.size() == 1 ? pb_of_token(bench, *tokens.begin()) : -1;
    if (pb_p < 0) {
      bench.fail("X is not in flash");
      throw TestAbort{};
    }
    bench.report("X is in PB " + std::to_string(pb_p));

    uint32_t generation_at_erase = 0;
    bool erased = false;
    unsigned eraser = 0;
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
    // GC only sets P aside, and with few victims nothing asks for the
    // checkpoint whose release erases it, so we ask once GC has gone quiet
    for (unsigned round = 0; round < 4 && !erased; ++round) {
      bench.settle();
      if (!erased) bench.checkpoint();
      bench.run_until([&erased] { return erased; }, 200000);
    }
    if (!erased) {
      bench.fail("PB P was never erased");
      throw TestAbort{};
    }
    bench.check(eraser == kClientCkpt, "GC erased P itself with checkpoints on");
    bench.check(generation_at_erase > generation,
                "GC erased P with the newest record of generation " +
                    std::to_string(generation_at_erase) + ", which X postdates");
    bench.check(bench.possible(x) == tokens, "X was rewritten");
    const int64_t moved = pb_of_token(bench, *tokens.begin(), pb_p);
    bench.check(moved >= 0 && moved != pb_p, "X was not relocated before P's erase");
    bench.tick(bench.env.random() % 2000);
    bench.power_cycle();
    bench.recover();
    bench.set_gc_threshold(0);
    bench.lookup(x);
    bench.check_invariants();
  });
}

// Mixed traffic with GC, periodic checkpoints and scrub if present, and
// power cycles at random points
int test_ckpt_random_reset(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 10;
  drive.gc_threshold = 6;
  drive.reserve = 2;
  drive.ckpt_period = 40;
  drive.scrub_period = 200;
  return run_ckpt_test("ckpt_random_reset", args, drive, [&args](CkptBench& bench) {
    bench.traffic.size_tiny = 0.1;
    bench.traffic.size_medium = 0.3;
    bench.format();
    const unsigned cycles = static_cast<unsigned>(plusarg(args, "power_cycles", 3));
    random_source(bench, 4, 0.6, 0, 1000000000);
    for (unsigned i = 0; i < cycles; ++i) {
      bench.tick(20000 + bench.env.random() % 40000);
      bench.power_cycle();
      bench.recover();
    }
    bench.tick(20000);
    bench.set_source(nullptr, 0);
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

// Recovery with no valid record on fresh flash. Then a formatted drive with
// no checkpoint requested: it recovers if the block took one on its own.
int test_recover_none(const Args& args) {
  Drive drive;
  return run_ckpt_test("recover_none", args, drive, [](CkptBench& bench) {
    bench.recover(false);
    bench.power_cycle();
    bench.format();
    random_source(bench, 2, 1.0, 0, 100);
    bench.drain();
    bench.power_cycle();
    const bool valid = bench.newest().has_value();
    bench.report(std::string("formatted drive, ") + (valid ? "a" : "no") + " record committed");
    bench.recover(valid);
    if (valid) bench.check_invariants();
  });
}

// A write-back error in the checkpoint's flush: no record, CKPT_FAIL, and
// the previous checkpoint is still the one recovery loads
int test_ckpt_flush_error(const Args& args) {
  Drive drive;
  return run_ckpt_test("ckpt_flush_error", args, drive, [](CkptBench& bench) {
    bench.format();
    random_source(bench, 4, 1.0, 0, 300);
    bench.settle();
    bench.checkpoint();
    random_source(bench, 4, 1.0, 0, 200);
    bench.drain();

    // Every directory and block table line answers its next write with SLVERR
    const ref::Regions& regions = bench.env.regions();
    const DriveConfig& config = bench.env.drive_config();
    for (uint64_t addr = regions.dir_base; addr < regions.dir_base + 4 * uint64_t{regions.lb_count};
         addr += 64) {
      bench.env.dram().inject_error(addr, AxiDram::kSlvErr, AxiDram::kWrite, 1);
    }
    for (uint64_t addr = config.block_base; addr < config.block_base + 32 * uint64_t{bench.drive.pb_count};
         addr += 64) {
      bench.env.dram().inject_error(addr, AxiDram::kSlvErr, AxiDram::kWrite, 1);
    }
    bench.checkpoint(false);
    bench.env.dram().clear_injected_errors();
    bench.power_cycle();
    bench.recover();
    bench.check_invariants();
  });
}

// GC holds set-aside PBs and the host waits at the reserve, so GC asks for a
// checkpoint. Its first image program fails and the request waits out the
// retry delay. Software then clears ENABLE, turns checkpoints off and sets
// ENABLE again. The dropped request must end without CKPT_FAIL, GC must erase
// the PBs it held, and the host's writes must be answered.
int test_ckpt_off_gc_wait(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 10;
  drive.reserve = 2;
  return run_ckpt_test("ckpt_off_gc_wait", args, drive, [](CkptBench& bench) {
    // Longer than the retry delay (2^10 steps of 257 cycles), so a wait past
    // it cannot be the delay
    constexpr uint64_t kEraseBound = 400000;
    constexpr uint64_t kWriteBound = 3000000;
    constexpr unsigned kStateAside = 7;
    bench.format();
    sequential_writes(bench, 0, 0, 1023, kPuBytes);
    sequential_writes(bench, 0, 0, 1023, kPuBytes);
    bench.settle();

    // The first image program of the checkpoint GC asks for fails
    bool armed = true;
    uint64_t failed_at = 0;
    uint64_t gc_erases = 0;
    uint64_t ckpt_programs = 0;
    std::set<uint64_t> erased_by_gc;
    bench.before_command = [&](const FlashCmd& cmd) {
      if (armed && (cmd.id >> 6) == kClientCkpt && cmd.op == kFlashProgramDram &&
          (cmd.pua >> 10) < bench.drive.pb_count) {
        armed = false;
        bench.flash.fail_program_at(cmd.pua);
      }
    };
    bench.on_completion = [&](const FlashCmd& cmd, unsigned status, const uint32_t*) {
      if ((cmd.id >> 6) == kClientCkpt && status == kFlashProgramFail) failed_at = bench.now();
    };
    bench.on_command = [&](const FlashCmd& cmd) {
      if ((cmd.id >> 6) == kClientGc && cmd.op == kFlashErase) {
        ++gc_erases;
        erased_by_gc.insert(cmd.pua >> 10);
      }
      if ((cmd.id >> 6) == kClientCkpt && (cmd.op == kFlashProgram || cmd.op == kFlashProgramDram)) {
        ++ckpt_programs;
      }
    };

    // GC sets its victims aside while the host fills the pool
    const uint32_t fails_before = bench.read_reg(kRegCkptFails);
    bench.set_gc_threshold(bench.drive.pb_count - 2);
    sequential_writes(bench, 1, 0, 1023, kPuBytes);
    sequential_writes(bench, 0, 0, 1023, kPuBytes);
    sequential_writes(bench, 1, 0, 1023, kPuBytes);
    if (!bench.run_until([&failed_at] { return failed_at != 0; }, kWriteBound)) {
      bench.fail("GC asked for no checkpoint, or its image program did not fail");
      throw TestAbort{};
    }
    const uint64_t wait_start = bench.now();
    while ((bench.read_reg(THB_REG_STATUS) & kStatusCkptBusy) && bench.now() - wait_start < 200000) {
      bench.tick(16);
    }
    bench.tick(5000);
    // GC asks once the pool has no PB for the streams, which can be before the
    // host has used up its own PBs, so the host may reach the reserve only
    // during the delay. 150,000 cycles stay well inside it.
    const uint64_t stall_start = bench.now();
    while (!(bench.read_reg(THB_REG_STATUS) & THB_STATUS_HOST_STALL_MASK) && !bench.host_idle() &&
           bench.now() - stall_start < 150000) {
      bench.tick(256);
    }
    const uint32_t status = bench.read_reg(THB_REG_STATUS);
    bench.check(bench.read_reg(kRegCkptFails) == fails_before + 1, "the armed checkpoint did not fail once");
    bench.check(!(status & kStatusCkptBusy) && gc_erases == 0,
                "a checkpoint runs or GC erased during the retry delay (STATUS " + hex(status) + ", " +
                    std::to_string(gc_erases) + " GC erases)");
    bench.check(!bench.host_idle() && (status & THB_STATUS_HOST_STALL_MASK),
                "the host is not waiting at the reserve during the retry delay (STATUS " + hex(status) + ")");

    // The set-aside PBs, from the block table in DRAM
    bench.flush();
    std::set<uint64_t> aside;
    const uint64_t table = bench.env.drive_config().block_base;
    for (uint64_t pb = 0; pb < bench.drive.pb_count; ++pb) {
      if (((bench.env.dram().read_word(table + 32 * pb + 4) >> 16) & 7) == kStateAside) aside.insert(pb);
    }
    if (aside.empty()) {
      bench.fail("GC holds no set-aside PB during the retry delay");
      throw TestAbort{};
    }
    bench.report("checkpoint failed in cycle " + std::to_string(failed_at) + ", " + std::to_string(aside.size()) +
                 " set-aside PBs and the host waiting in cycle " + std::to_string(bench.now()));

    // Offline, checkpoints off, online again
    bench.write_reg(THB_REG_IRQ_STATUS, kIrqCkptDone | kIrqCkptFail);
    const uint64_t programs_before = ckpt_programs;
    bench.enable(false);
    bench.write_reg(kRegCkptOn, 0);
    bench.drive.ckpt_on = false;
    bench.enable(true);
    const uint64_t online_at = bench.now();
    auto all_erased = [&] {
      return std::includes(erased_by_gc.begin(), erased_by_gc.end(), aside.begin(), aside.end());
    };
    if (!bench.run_until(all_erased, kEraseBound)) {
      std::string left;
      for (uint64_t pb : aside) {
        if (!erased_by_gc.count(pb)) left += " " + std::to_string(pb);
      }
      bench.fail("set-aside PBs" + left + " not erased by GC " + std::to_string(kEraseBound) +
                 " cycles after checkpoints were turned off");
      throw TestAbort{};
    }
    bench.report("set-aside PBs erased by GC " + std::to_string(bench.now() - online_at) +
                 " cycles after ENABLE was set again");

    // The waiting writes, then more that need GC's space
    const uint64_t writes_start = bench.now();
    sequential_writes(bench, 0, 0, 1023, kPuBytes);
    bench.drain(kWriteBound);
    bench.report(std::to_string(bench.writes_ok()) + " writes answered, the last one " +
                 std::to_string(bench.now() - writes_start) + " cycles after the erases, " + std::to_string(gc_erases) +
                 " GC erases");
    bench.check(bench.write_errors() == 0, "writes answered with an error");
    bench.check(bench.writes_ok() + bench.write_errors() == bench.writes_accepted(),
                std::to_string(bench.writes_accepted()) + " writes accepted, " +
                    std::to_string(bench.writes_ok() + bench.write_errors()) + " answered");

    // The drop is no checkpoint failure
    const uint32_t irq = bench.read_reg(THB_REG_IRQ_STATUS);
    bench.check(bench.read_reg(kRegCkptFails) == fails_before + 1, "CKPT_FAILS counted the dropped request");
    bench.check((irq & (kIrqCkptDone | kIrqCkptFail)) == 0, "IRQ_STATUS " + hex(irq) + " after the drop");
    bench.check(ckpt_programs == programs_before, "a checkpoint ran with checkpoints off");
    bench.before_command = nullptr;
    bench.on_completion = nullptr;
    bench.on_command = nullptr;
    bench.set_gc_threshold(0);
    bench.check_invariants();
  });
}

}  // namespace thb::top
