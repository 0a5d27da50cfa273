// Top-level tests of set-aside PBs coming back after failed checkpoints and recoveries
#include <algorithm>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "ckpt_bench.h"

namespace thb::top {

using namespace ckpt;

namespace {

constexpr unsigned kStateOpen = 1;
constexpr unsigned kStateListed = 3;
constexpr unsigned kStateVictim = 4;
constexpr unsigned kStateImage = 6;
constexpr unsigned kStateAside = 7;
constexpr unsigned kLastList = 1023;

struct Entry {
  unsigned curpgs = 0;
  unsigned maxpgs = 0;
  unsigned state = 0;
  unsigned bucket = 0;
};

Entry decode(uint32_t word0, uint32_t word1) {
  Entry entry;
  entry.curpgs = word0 & 0x3fff;
  entry.maxpgs = (word0 >> 16) & 0x3fff;
  entry.state = (word1 >> 16) & 7;
  entry.bucket = (word1 >> 20) & 0x3ff;
  return entry;
}

std::string entry_text(uint64_t pb, const Entry& entry) {
  return "PB " + std::to_string(pb) + " state " + std::to_string(entry.state) + " curpgs " +
         std::to_string(entry.curpgs) + " maxpgs " + std::to_string(entry.maxpgs) + " bucket " +
         std::to_string(entry.bucket);
}

// The list a PB with these counts sits on
unsigned list_of(unsigned curpgs, unsigned maxpgs) {
  if (curpgs >= maxpgs) return kLastList;
  const uint64_t index = (1024 * uint64_t{curpgs} + maxpgs - 1) / maxpgs;
  return static_cast<unsigned>(std::max<uint64_t>(index, 1) - 1);
}

// The block table as DRAM holds it after CMD.FLUSH
std::vector<Entry> dram_table(CkptBench& bench) {
  bench.flush();
  const uint64_t base = bench.env.drive_config().block_base;
  std::vector<Entry> entries;
  for (uint64_t pb = 0; pb < bench.drive.pb_count; ++pb) {
    entries.push_back(decode(bench.env.dram().read_word(base + 32 * pb),
                             bench.env.dram().read_word(base + 32 * pb + 4)));
  }
  return entries;
}

// The block table as the image of a committed record holds it
std::vector<Entry> image_table(CkptBench& bench, const CkptBench::Record& record) {
  auto word = [&bench, &record](uint64_t addr) -> uint32_t {
    for (uint64_t unit = 0; unit < bench.image.size(); ++unit) {
      if (addr < bench.image[unit] || addr - bench.image[unit] >= kPuBytes) continue;
      const FlashModel::Unit* stored = bench.flash.unit(CkptBench::image_pua(record.pbs, unit));
      if (stored == nullptr || stored->data.size() != kPuBytes / 4) break;
      return stored->data[(addr - bench.image[unit]) / 4];
    }
    bench.fail("block table word " + hex(addr) + " is not in the image of generation " +
               std::to_string(record.oob.seq));
    throw TestAbort{};
  };
  const uint64_t base = bench.env.drive_config().block_base;
  std::vector<Entry> entries;
  for (uint64_t pb = 0; pb < bench.drive.pb_count; ++pb) {
    entries.push_back(decode(word(base + 32 * pb), word(base + 32 * pb + 4)));
  }
  return entries;
}

// Every listed PB must sit on the list of its counts
void check_lists(CkptBench& bench, const std::vector<Entry>& entries, const std::string& when) {
  for (uint64_t pb = 0; pb < entries.size(); ++pb) {
    const Entry& entry = entries[pb];
    if (entry.state != kStateListed) continue;
    const unsigned want = list_of(entry.curpgs, entry.maxpgs);
    bench.check(entry.bucket == want,
                when + ": " + entry_text(pb, entry) + ", its counts give list " + std::to_string(want));
  }
}

// A PB erased by a checkpoint's release or by GC holds a victim's data or an
// image. One that holds nothing programmed came off a list that no longer
// matched the block table.
bool holds_programs(const CkptBench& bench, uint64_t pb) {
  const FlashModel::Pb* block = bench.flash.pb(pb);
  if (block == nullptr) return false;
  for (const auto& [index, unit] : block->units) {
    if (unit.state != FlashModel::UnitState::kErased && unit.state != FlashModel::UnitState::kUnknown) return true;
  }
  return false;
}

bool holds_data(const CkptBench& bench, uint64_t pb) {
  const FlashModel::Pb* block = bench.flash.pb(pb);
  if (block == nullptr) return false;
  for (const auto& [index, unit] : block->units) {
    if (unit.state == FlashModel::UnitState::kProgrammed && unit.oob.stream != kStreamCkpt) return true;
  }
  return false;
}

void wait_idle(CkptBench& bench, uint64_t limit, const std::string& what) {
  if (!bench.run_until([&bench] { return bench.host_idle(); }, limit)) {
    bench.fail(what + ": the host's writes were not all answered within " + std::to_string(limit) +
               " cycles");
    throw TestAbort{};
  }
}

// The drive of the live tests: two LBs on 12 PBs with GC near its threshold
Drive live_drive() {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 12;
  drive.reserve = 2;
  drive.gc_threshold = 3;
  drive.ts_prescale = 16;
  drive.watchdog = 300000;
  drive.max_cycles = 200000000;
  return drive;
}

// Format, fill, then overwrites in chunks until GC holds a set-aside PB
void fill_until_aside(CkptBench& bench, const Drive& drive, unsigned chunks) {
  bench.format();
  for (uint32_t lb = 0; lb < drive.lb_count; ++lb) sequential_writes(bench, lb, 0, ref::kLusPerLb, kPuBytes);
  wait_idle(bench, 10000000, "fill");

  bool aside = false;
  for (unsigned chunk = 0; chunk < chunks && !aside; ++chunk) {
    random_source(bench, drive.lb_count, 1.0, kPuBytes, 256);
    wait_idle(bench, 10000000, "overwrites");
    for (const Entry& entry : dram_table(bench)) aside = aside || entry.state == kStateAside;
  }
}

// CTRL.ENABLE cleared, then wait until no bit of busy is set
void go_quiet(CkptBench& bench, uint32_t busy, const std::string& who) {
  bench.enable(false);
  const uint64_t start = bench.now();
  while (bench.read_reg(THB_REG_STATUS) & busy) {
    if (bench.now() - start > 2000000) {
      bench.fail(who + " still busy 2,000,000 cycles after CTRL.ENABLE was cleared");
      throw TestAbort{};
    }
    bench.tick(256);
  }
  bench.settle();
}

// Two failed image programs in the checkpoints that GC asks for
//
// The first two checkpoints after the format are GC's, and the first image
// program of each is failed. After that GC must get its set-aside PBs back
// through a checkpoint that commits, and the host's writes must be taken.
int run_two_failures(const char* name, const Args& args, uint32_t lbs, uint32_t pbs, unsigned rounds) {
  Drive drive;
  drive.lb_count = lbs;
  drive.pb_count = pbs;
  drive.reserve = 2;
  drive.gc_threshold = 5;
  drive.heap_size = 64 << 10;
  drive.batch_timeout = 32;
  drive.ts_prescale = 0;
  drive.ckpt_period = 0;
  drive.watchdog = 300000;
  drive.max_cycles = 400000000;
  const unsigned rounds_after = static_cast<unsigned>(plusarg(args, "rounds_after", rounds));
  const unsigned max_rounds = static_cast<unsigned>(plusarg(args, "max_rounds", 40));
  const uint64_t round_limit = plusarg(args, "round_limit", 5000000);
  return run_ckpt_test(name, args, drive, [&](CkptBench& bench) {
    bench.accept_write_errors = true;
    bench.format();
    const uint32_t format_generation = bench.generation();

    // Planted failures
    std::vector<uint64_t> failed_pbs;
    std::set<uint64_t> failed_generations;
    const auto before = bench.before_command;
    bench.before_command = [&](const FlashCmd& cmd) {
      if (before) before(cmd);
      if ((cmd.id >> 6) != kClientCkpt || cmd.op != kFlashProgramDram || bench.anchor_of(cmd.pua >> 10) >= 0) return;
      if (failed_generations.size() >= 2 || failed_generations.count(cmd.oob.seq) != 0) return;
      bench.flash.fail_program_at(cmd.pua);
      failed_generations.insert(cmd.oob.seq);
      failed_pbs.push_back(cmd.pua >> 10);
      bench.report("image program of generation " + std::to_string(cmd.oob.seq) + " at " + place(cmd.pua, 0) +
                   " made to fail");
    };

    // Victims erased by a checkpoint's release
    uint64_t second_failure = 0;
    unsigned released = 0;
    unsigned released_after = 0;
    bench.on_command = [&](const FlashCmd& cmd) {
      if (cmd.op != kFlashErase || (cmd.id >> 6) != kClientCkpt) return;
      const uint64_t pb = cmd.pua >> 10;
      if (bench.anchor_of(pb) >= 0 || !holds_data(bench, pb)) return;
      ++released;
      released_after += second_failure != 0;
    };

    uint32_t fails = 0;
    auto poll = [&] {
      fails = bench.read_reg(kRegCkptFails);
      if (second_failure == 0 && fails >= 2) second_failure = bench.now();
    };
    auto watch = [&](const std::string& what) {
      const uint64_t start = bench.now();
      while (!bench.host_idle()) {
        if (bench.now() - start > round_limit) {
          bench.fail(what + ": the host's writes were not all answered within " + std::to_string(round_limit) +
                     " cycles, STATUS " + hex(bench.read_reg(THB_REG_STATUS)) + ", FREE_PBS " +
                     std::to_string(bench.read_reg(THB_REG_FREE_PBS)));
          throw TestAbort{};
        }
        bench.tick(64);
        poll();
      }
      poll();
    };

    // Fill, then overwrite half of one LB per round
    for (uint32_t lb = 0; lb < lbs; ++lb) sequential_writes(bench, lb, 0, ref::kLusPerLb, kPuBytes);
    watch("fill");
    bench.check(bench.write_errors() == 0, "writes of the fill answered with an error");
    unsigned after = 0;
    unsigned round = 0;
    for (; round < max_rounds && after < rounds_after; ++round) {
      const bool late = second_failure != 0;
      const uint32_t lb = round % lbs;
      const unsigned parity = (round / lbs) % 2;
      const uint64_t errors = bench.write_errors();
      for (unsigned p = parity; p < ref::kLusPerLb; p += 2) bench.write(lpn_of(lb, p), kPuBytes);
      watch("round " + std::to_string(round));
      after += late;
      bench.report("round " + std::to_string(round) + " (LB " + std::to_string(lb) + "): " +
                   std::to_string(bench.write_errors() - errors) + " errors, CKPT_FAILS " + std::to_string(fails) +
                   ", generation " + std::to_string(bench.generation()) + ", FREE_PBS " +
                   std::to_string(bench.read_reg(THB_REG_FREE_PBS)) + ", STATUS " +
                   hex(bench.read_reg(THB_REG_STATUS)) + ", " + std::to_string(released) + " victims released");
    }

    // Where the PBs are, for the record of the run
    const std::vector<Entry> table = dram_table(bench);
    std::string states;
    for (uint64_t pb = 0; pb < table.size(); ++pb) {
      states += " " + std::to_string(pb) + ":" + std::to_string(table[pb].state);
    }
    bench.report("block table states after the rounds (PB:state):" + states);

    std::string failed_text;
    for (uint64_t pb : failed_pbs) failed_text += (failed_text.empty() ? "PB " : " and PB ") + std::to_string(pb);
    bench.report("image programs failed in " + (failed_text.empty() ? std::string("no PB") : failed_text) +
                 ", second failure seen at cycle " + std::to_string(second_failure));
    bench.check(failed_pbs.size() == 2, std::to_string(failed_pbs.size()) +
                                            " checkpoints reached an image program in " + std::to_string(round) +
                                            " rounds, want 2");
    if (second_failure == 0) {
      bench.fail("CKPT_FAILS never reached 2");
      throw TestAbort{};
    }

    // The retry after the second failure in a row waits 2^11 timestamp steps,
    // of TS_PRESCALE + 1 cycles each, and may start 2 cycles later. From then
    // on a write waits for it rather than being refused.
    const uint64_t retry_bound = (uint64_t{1} << 11) * (drive.ts_prescale + 1) + 2;
    const uint64_t refuse_end = second_failure + retry_bound;
    unsigned refused_before = 0;
    unsigned refused_after = 0;
    uint64_t first_refused_after = 0;
    for (uint32_t lb = 0; lb < lbs; ++lb) {
      for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
        for (const CkptBench::WriteState& write : bench.writes_to(lpn_of(lb, p))) {
          bench.check(write.state != 0, "write " + std::to_string(write.token) + " of LPN " +
                                            lpn_text(lpn_of(lb, p)) + " never answered");
          if (write.state != 2) continue;
          if (write.status != kRspErrFull) {
            bench.fail("write " + std::to_string(write.token) + " answered with status " +
                       std::to_string(write.status));
          } else if (write.at >= refuse_end) {
            if (refused_after++ == 0 || write.at < first_refused_after) first_refused_after = write.at;
          } else {
            ++refused_before;
          }
        }
      }
    }
    std::optional<CkptBench::Record> commit;
    for (const CkptBench::Record& record : bench.records()) {
      if (!commit && record.done > second_failure) commit = record;
    }
    bench.report(std::to_string(bench.writes_ok()) + " writes answered RspOk, RspErrFull " +
                 std::to_string(refused_before) + " times before cycle " + std::to_string(refuse_end) + " and " +
                 std::to_string(refused_after) + " times after it" +
                 (refused_after ? " (first at cycle " + std::to_string(first_refused_after) + ")" : "") + ", " +
                 std::to_string(released) + " victims released, " + std::to_string(released_after) +
                 " after the second failure, first commit after it " +
                 (commit ? "generation " + std::to_string(commit->oob.seq) + " at cycle " + std::to_string(commit->done)
                         : std::string("none")));
    bench.check(refused_after == 0, std::to_string(refused_after) + " writes answered RspErrFull after cycle " +
                                        std::to_string(refuse_end) + ", when the retry could start");
    bench.check(commit.has_value(), "no checkpoint committed after the second failure");
    bench.check(released_after > 0, "no set-aside victim was erased after the second failure");
    bench.check(after >= rounds_after, "only " + std::to_string(after) + " rounds ran after the second failure");
    bench.check(bench.generation() > format_generation, "no checkpoint committed since the format");
    const uint32_t status = bench.read_reg(THB_REG_STATUS);
    bench.check(!(status & THB_STATUS_DRIVE_FULL_MASK), "STATUS " + hex(status) + " shows the drive full");

    // The pool keeps the next image and the spare once GC is at rest
    bench.on_command = nullptr;
    bench.set_gc_threshold(0);
    bench.settle();
    bench.checkpoint();
    bench.settle();
    const uint32_t free_pbs = bench.read_reg(THB_REG_FREE_PBS);
    bench.report("FREE_PBS " + std::to_string(free_pbs) + " after the closing checkpoint");
    bench.check(free_pbs >= bench.image_pbs() + 1,
                "FREE_PBS " + std::to_string(free_pbs) + ", want at least the next image and the spare");
    bench.check_invariants();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();
    bench.check_invariants();
  });
}

}  // namespace

// Input A: one LB on 10 PBs
int test_refill_fail_lb1(const Args& args) { return run_two_failures("refill_fail_lb1", args, 1, 10, 8); }

// Input B: four LBs on 24 PBs
int test_refill_fail_lb4(const Args& args) { return run_two_failures("refill_fail_lb4", args, 4, 24, 4); }

// A checkpoint image that holds an emptied victim still on the list GC took it from,
// then a power loss and a recovery. The rebuild must list every PB on the
// list of its counts.
int test_refill_victim_list(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 12;
  drive.reserve = 2;
  drive.gc_threshold = 3;
  drive.heap_size = 64 << 10;
  drive.watchdog = 300000;
  drive.max_cycles = 200000000;
  const unsigned tries = static_cast<unsigned>(plusarg(args, "tries", 4));
  return run_ckpt_test("refill_victim_list", args, drive, [&](CkptBench& bench) {
    bench.format();
    random_source(bench, drive.lb_count, 1.0, kPuBytes, 100);
    wait_idle(bench, 5000000, "first writes");
    bench.checkpoint();

    // Counters preset below the old wrap points
    bench.power_cycle();
    const std::optional<CkptBench::Record> newest = bench.newest();
    if (!newest) {
      bench.fail("no record to preset");
      throw TestAbort{};
    }
    const uint64_t seq_next = (uint64_t{1} << 32) - 100;
    RecordFields fields = record_fields(newest->oob);
    fields.seq_next = seq_next;
    for (unsigned s = 0; s < kStreams; ++s) {
      fields.start[s] = RecordFields::Start{};
      fields.start[s].seq = seq_next;
      fields.serial_next[s] = (uint64_t{s} << (kSerialBits - 2)) | ((uint64_t{1} << 30) - 4);
    }
    bench.forge_record(fields);
    bench.recover();

    // Rounds of whole or every-other-LPN rewrites, then CMD.CHECKPOINT, until
    // an image holds a victim off the list of its counts
    std::optional<CkptBench::Record> record;
    uint64_t victim = 0;
    Entry held;
    for (unsigned attempt = 0; attempt < tries && !record; ++attempt) {
      for (unsigned round = 0; round < 6; ++round) {
        const uint32_t lb = round % drive.lb_count;
        const unsigned stride = 1 + static_cast<unsigned>(bench.env.random() % 2);
        const unsigned first = stride == 2 ? static_cast<unsigned>(bench.env.random() % 2) : 0;
        for (unsigned p = first; p < ref::kLusPerLb; p += stride) bench.write(lpn_of(lb, p), kPuBytes);
        wait_idle(bench, 10000000, "round " + std::to_string(round));
      }

      // GC may still be emptying its victim, so the checkpoint goes in once
      // the table shows it empty, or GC holds none
      for (unsigned poll = 0; poll < 400; ++poll) {
        const std::vector<Entry> table = dram_table(bench);
        bool waiting = false;
        bool empty = false;
        for (const Entry& entry : table) {
          waiting = waiting || entry.state == kStateVictim;
          empty = empty || (entry.state == kStateVictim && entry.curpgs == 0);
        }
        if (empty || !waiting) break;
        bench.tick(500);
      }
      bench.checkpoint();
      const std::optional<CkptBench::Record> committed = bench.newest();
      if (!committed) continue;
      const std::vector<Entry> image = image_table(bench, *committed);
      for (uint64_t pb = 0; pb < image.size(); ++pb) {
        const Entry& entry = image[pb];
        if (entry.state != kStateVictim) continue;
        bench.report("image of generation " + std::to_string(committed->oob.seq) + " holds victim " +
                     entry_text(pb, entry));
        // A victim with LUs left loses more of them in the replay, which
        // moves it, so only an empty one keeps the list of the image
        if (entry.curpgs != 0 || entry.bucket == 0 || record) continue;
        record = committed;
        victim = pb;
        held = entry;
      }
    }
    if (!record) {
      bench.fail("no image of " + std::to_string(tries) +
                 " checkpoints held an empty victim off list 0, so the case was not reached");
      throw TestAbort{};
    }
    bench.report("victim " + entry_text(victim, held) + " in the image of generation " +
                 std::to_string(record->oob.seq) + ", its counts give list " +
                 std::to_string(list_of(held.curpgs, held.maxpgs)));

    // Writes, cut before the next checkpoint commits
    bool cut = false;
    const auto before = bench.before_command;
    bench.before_command = [&](const FlashCmd& cmd) {
      if (before) before(cmd);
      if ((cmd.id >> 6) == kClientCkpt && cmd.op == kFlashProgramDram && bench.anchor_of(cmd.pua >> 10) < 0) cut = true;
    };
    random_source(bench, drive.lb_count, 1.0, kPuBytes, 300);
    bench.run_until([&] { return cut || bench.host_idle(); }, 10000000);
    bench.before_command = before;
    bench.power_cycle();
    bench.set_source(nullptr, 0);
    bench.check(bench.loadable() && bench.loadable()->oob.seq == record->oob.seq,
                "a checkpoint committed after generation " + std::to_string(record->oob.seq));
    bench.recover();
    std::vector<Entry> table = dram_table(bench);
    bench.report("after recovery: " + entry_text(victim, table[victim]));
    check_lists(bench, table, "after recovery");

    random_source(bench, drive.lb_count, 1.0, kPuBytes, 100);
    wait_idle(bench, 10000000, "writes after recovery");
    table = dram_table(bench);
    bench.report("after 100 more writes: " + entry_text(victim, table[victim]));
    check_lists(bench, table, "after 100 writes");

    bench.check_answered();
    bench.set_gc_threshold(0);
    bench.settle();
    bench.checkpoint();
    bench.check_invariants();
    check_lists(bench, dram_table(bench), "at the end");
  });
}

// CMD.RECOVER with CTRL.ENABLE cleared and no reset, while GC holds set-aside
// victims. Recovery empties GC's list, so no PB of the new table may be erased
// by it, and none may stay aside once GC is at rest and two checkpoints have
// committed.
int test_refill_recover_live(const Args& args) {
  Drive drive = live_drive();
  const unsigned chunks = static_cast<unsigned>(plusarg(args, "chunks", 24));
  return run_ckpt_test("refill_recover_live", args, drive, [&](CkptBench& bench) {
    // Overwrites until GC holds set-aside PBs, then offline, quiet, and the
    // list still held
    fill_until_aside(bench, drive, chunks);
    go_quiet(bench, THB_STATUS_GC_BUSY_MASK | THB_STATUS_SCRUB_BUSY_MASK | kStatusCkptBusy,
             "GC, scrub or a checkpoint");
    std::set<uint64_t> aside;
    const std::vector<Entry> before = dram_table(bench);
    std::string listed;
    for (uint64_t pb = 0; pb < before.size(); ++pb) {
      if (before[pb].state != kStateAside) continue;
      aside.insert(pb);
      listed += " " + std::to_string(pb);
    }
    if (aside.empty()) {
      bench.fail("GC held no set-aside PB after " + std::to_string(chunks) + " chunks of overwrites");
      throw TestAbort{};
    }
    for (uint64_t pb : aside) {
      const FlashModel::Pb* block = bench.flash.pb(pb);
      bench.report(entry_text(pb, before[pb]) + ", open serial " +
                   (block != nullptr && block->has_serial ? hex(block->serial) : std::string("none")));
    }
    bench.report("set aside at CMD.RECOVER:" + listed + ", newest record generation " +
                 std::to_string(bench.generation()));

    // From here every erase must find a victim's data or an image
    std::vector<uint64_t> wrong;
    bench.on_command = [&](const FlashCmd& cmd) {
      if (cmd.op != kFlashErase) return;
      const unsigned client = cmd.id >> 6;
      const uint64_t pb = cmd.pua >> 10;
      if ((client != kClientCkpt && client != kClientGc) || bench.anchor_of(pb) >= 0) return;
      if (!holds_programs(bench, pb)) wrong.push_back(pb);
    };
    // +with_reset takes the same case through a reset, for comparison
    if (has_plusarg(args, "+with_reset")) {
      bench.power_cycle();
      bench.recover();
    } else {
      bench.recover_without_reset();
    }
    const std::vector<Entry> after = dram_table(bench);
    for (uint64_t pb : aside) bench.report("after recovery: " + entry_text(pb, after[pb]));
    bench.check_answered();

    random_source(bench, drive.lb_count, 0.8, kPuBytes, 2048);
    wait_idle(bench, 20000000, "traffic after recovery");
    bench.set_gc_threshold(0);
    bench.settle();
    bench.checkpoint();
    bench.settle();
    bench.checkpoint();
    bench.settle();
    const std::vector<Entry> end = dram_table(bench);
    for (uint64_t pb = 0; pb < end.size(); ++pb) {
      bench.check(end[pb].state != kStateAside && end[pb].state != kStateVictim,
                  entry_text(pb, end[pb]) + " with GC at rest after two commits");
    }
    for (uint64_t pb : wrong) bench.fail("PB " + std::to_string(pb) + " erased with nothing programmed in it");
    bench.on_command = nullptr;
    bench.check_invariants();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();
    bench.check_invariants();
  });
}

// CMD.FORMAT with CTRL.ENABLE cleared and no reset, on a drive whose write
// streams hold open PBs and whose GC holds set-aside victims. Every PB must
// come back to the pool erased, and the writes after the format must land in
// PBs granted since.
int test_refill_format_live(const Args& args) {
  Drive drive = live_drive();
  const unsigned chunks = static_cast<unsigned>(plusarg(args, "chunks", 24));
  return run_ckpt_test("refill_format_live", args, drive, [&](CkptBench& bench) {
    // Overwrites until GC holds set-aside PBs, then offline and quiet
    fill_until_aside(bench, drive, chunks);
    go_quiet(bench,
             THB_STATUS_GC_BUSY_MASK | THB_STATUS_SCRUB_BUSY_MASK | kStatusCkptBusy |
                 THB_STATUS_WRITE_BUSY_MASK,
             "the block");
    const std::vector<Entry> before = dram_table(bench);
    std::string open;
    std::string held;
    for (uint64_t pb = 0; pb < before.size(); ++pb) {
      if (before[pb].state == kStateOpen) open += " " + std::to_string(pb);
      if (before[pb].state == kStateAside) held += " " + std::to_string(pb);
    }
    bench.report("open at CMD.FORMAT:" + (open.empty() ? std::string(" none") : open) + ", set aside:" +
                 (held.empty() ? std::string(" none") : held));
    bench.check(!open.empty(), "no stream held an open PB at CMD.FORMAT, so the case was not reached");

    // The format's own checks: every PB erased exactly once, and the pool
    // holds every PB but the first image and those granted to requests that
    // waited at the command
    bench.format(true);
    const std::vector<Entry> formatted = dram_table(bench);
    for (uint64_t pb = 0; pb < formatted.size(); ++pb) {
      const Entry& entry = formatted[pb];
      const bool granted = entry.state == kStateOpen && entry.curpgs == 0 && entry.maxpgs == 0;
      bench.check(entry.state == 0 || entry.state == kStateImage || granted,
                  "after the format: " + entry_text(pb, entry));
    }

    random_source(bench, drive.lb_count, 0.8, kPuBytes, 2048);
    wait_idle(bench, 20000000, "traffic after the format");
    bench.set_gc_threshold(0);
    bench.settle();
    bench.checkpoint();
    bench.check_invariants();
    bench.power_cycle();
    bench.recover();
    bench.check_answered();
    bench.check_invariants();
  });
}

}  // namespace thb::top
