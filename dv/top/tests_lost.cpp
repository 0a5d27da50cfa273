// Top-level test of DRAM refusing every write for good while GC runs
#include <algorithm>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vthb_top.h"
#include "ckpt_bench.h"
#include "thb_regs.h"

namespace thb::top {

using namespace ckpt;

namespace {

constexpr unsigned kSets = 512;
constexpr unsigned kLineBytes = 64;
constexpr uint32_t kLbsPerWay = 8192;  // LBs per 32 KiB of directory, one way of the cache

// Cycles a block-table request waits for a write-back slot before the block
// table gives its counts up (SlotWaitCycles of thb_blocks)
constexpr uint64_t kSlotWait = 16384;

unsigned set_of(uint64_t addr) { return static_cast<unsigned>((addr / kLineBytes) % kSets); }

}  // namespace

// The hot LBs share their directory lines' cache sets with the block table's
// lines, so once DRAM refuses every write those sets fill with dirty lines and
// the block table's next miss there has no slot to evict into. Every request
// must still be answered within a bound, STATUS.COUNTS_LOST and its interrupt
// must rise, no PB may be erased after the loss unless it held image units or
// GC had read it before, and after a power cycle and a recovery the drive
// must hold every answered write.
int test_wb_stall_lost(const Args& args) {
  Drive drive;
  drive.lb_count = kLbsPerWay * 16;
  drive.pb_count = 12;
  drive.reserve = 2;
  drive.gc_threshold = 10;
  drive.watchdog = 200000;
  drive.max_cycles = 12000000;
  return run_ckpt_test("wb_stall_lost", args, drive, [&args, &drive](CkptBench& bench) {
    // A write that waits for the block table waits at most kSlotWait. The rest
    // is the bound the stall's answers keep without the block table
    // (cache_wr_refuse_all), and one checkpoint retry delay (2^10 steps of
    // 257 cycles), for which the host can wait at the reserve before the
    // drive counts as full.
    constexpr uint64_t kAnswerBound = kSlotWait + 20000 + 1024 * 257;
    const ref::Regions& regions = bench.env.regions();
    const DriveConfig& config = bench.env.drive_config();

    // LBs whose directory lines fall into the sets of the table's lines
    std::vector<uint32_t> lbs;
    std::set<unsigned> table_sets;
    for (uint64_t addr = config.block_base; addr < config.block_base + 32 * uint64_t{drive.pb_count};
         addr += kLineBytes) {
      table_sets.insert(set_of(addr));
    }
    const unsigned dir_set = set_of(regions.dir_base);
    for (unsigned set : table_sets) {
      const uint32_t first = 16 * ((set + kSets - dir_set) % kSets);
      for (uint32_t way = 0; way < 16; ++way) lbs.push_back(way * kLbsPerWay + first);
    }
    const unsigned positions = static_cast<unsigned>(plusarg(args, "positions", 16));
    auto random_lpn = [&bench, &lbs, positions] {
      return lpn_of(lbs[bench.env.random() % lbs.size()],
                    static_cast<unsigned>(bench.env.random() % positions));
    };

    bench.format();
    bench.accept_write_errors = true;
    bench.accept_lookup_errors = true;
    bench.write_reg(THB_REG_IRQ_ENABLE, THB_IRQ_COUNTS_LOST_MASK);

    // Erases, whether the interrupt line showed the loss at each, and the
    // PBs GC reads as victims
    struct Erase {
      uint64_t pb = 0;
      uint64_t at = 0;
      bool lost = false;
    };
    uint64_t lost_at = 0;
    std::map<uint64_t, uint64_t> last_gc_read;
    std::vector<Erase> erases;
    bench.on_command = [&](const FlashCmd& cmd) {
      const unsigned client = cmd.id >> 6;
      if (client == kClientGc && cmd.op == kFlashReadOob) last_gc_read[cmd.pua >> 10] = bench.now();
      if (cmd.op == kFlashErase) erases.push_back({cmd.pua >> 10, bench.now(), bench.top.irq_o != 0});
    };

    // Every LPN once, then overwrites with lookups, and a checkpoint
    for (uint32_t lbn : lbs) {
      for (unsigned p = 0; p < positions; ++p) bench.write(lpn_of(lbn, p), 4096);
    }
    bench.drain();
    bench.report(std::to_string(lbs.size() * positions) + " LPNs written by cycle " +
                 std::to_string(bench.now()));
    bench.set_source(
        [&bench, random_lpn](CkptBench::Ask& ask) {
          ask.op = bench.env.chance(0.7) ? kWrite : kLookup;
          ask.lpn = random_lpn();
          ask.size = 4096;
          return true;
        },
        plusarg(args, "warm", 1000));
    bench.drain();
    bench.checkpoint();
    bench.report("overwrites and a checkpoint done by cycle " + std::to_string(bench.now()));
    const uint64_t erases_before = erases.size();

    // DRAM refuses every write from here on
    AxiDram::Config& dram = bench.env.dram().config();
    dram.write_error = 1.0;
    dram.error_resp = AxiDram::kSlvErr;
    const uint64_t refuse_at = bench.now();
    uint64_t slowest = 0;
    uint64_t late = 0;
    std::map<unsigned, uint64_t> answers;
    bench.on_answer = [&](unsigned op, uint64_t lpn, unsigned status, uint64_t accepted) {
      if (accepted < refuse_at) return;
      ++answers[op == kWrite ? status : 0x100 | status];
      const uint64_t took = bench.now() - accepted;
      slowest = std::max(slowest, took);
      if (took > kAnswerBound && late++ < 10) {
        bench.fail(std::string(op == kWrite ? "write to " : "lookup of ") + lpn_text(lpn) +
                   " taken at cycle " + std::to_string(accepted) + " answered " +
                   rsp_name(status) + " after " + std::to_string(took) + " cycles");
      }
    };
    bench.set_source(
        [&bench, random_lpn](CkptBench::Ask& ask) {
          ask.op = bench.env.chance(0.7) ? kWrite : kLookup;
          ask.lpn = random_lpn();
          ask.size = 4096;
          return true;
        },
        plusarg(args, "requests", 6000));

    // The interrupt line carries COUNTS_LOST alone, until the recovery
    bool stall_seen = false;
    const bool trace = has_plusarg(args, "+lost_trace");
    const uint64_t end = bench.now() + 4000000;
    while (bench.now() < end && !(bench.host_idle() && lost_at != 0)) {
      bench.tick(1);
      if (lost_at == 0 && bench.top.irq_o) lost_at = bench.now();
      if ((bench.now() & 255) == 0 && !stall_seen) {
        stall_seen = (bench.read_reg(THB_REG_STATUS) & THB_STATUS_WB_STALL_MASK) != 0;
      }
      if (trace && bench.now() % 20000 == 0) {
        bench.report("cycle " + std::to_string(bench.now()) + " STATUS " + hex(bench.read_reg(THB_REG_STATUS)) +
                     " FREE_PBS " + std::to_string(bench.read_reg(THB_REG_FREE_PBS)) + ", " +
                     std::to_string(bench.outstanding()) + " open");
      }
    }
    bench.check(stall_seen, "STATUS.WB_STALL never read 1");
    bench.check(lost_at != 0, "no COUNTS_LOST interrupt");
    bench.check(bench.host_idle(), "requests still open at cycle " + std::to_string(bench.now()));
    bench.tick(2000);
    const uint32_t status = bench.read_reg(THB_REG_STATUS);
    const uint32_t irq = bench.read_reg(THB_REG_IRQ_STATUS);
    bench.check((status & THB_STATUS_COUNTS_LOST_MASK) != 0, "STATUS.COUNTS_LOST reads 0");
    bench.check((irq & THB_IRQ_COUNTS_LOST_MASK) != 0, "IRQ_STATUS.COUNTS_LOST reads 0");
    bench.check((irq & THB_IRQ_WB_STALL_MASK) != 0, "IRQ_STATUS.WB_STALL reads 0");

    // A PB may be erased after the loss only if it held image units, or GC
    // had finished reading it before the loss
    uint64_t erased_after = 0;
    for (size_t index = erases_before; index < erases.size(); ++index) {
      const auto [pb, at, lost] = erases[index];
      if (!lost || pb >= drive.pb_count) continue;
      ++erased_after;
      auto read = last_gc_read.find(pb);
      const bool victim_before = read != last_gc_read.end() && read->second < lost_at;
      bool image = false;
      for (const CkptBench::Record& record : bench.records()) {
        image = image || std::count(record.pbs.begin(), record.pbs.end(), pb) != 0;
      }
      bench.check(image || victim_before,
                  "PB " + std::to_string(pb) + " erased at cycle " + std::to_string(at) +
                      " after the counts were lost at " + std::to_string(lost_at));
    }
    std::string counts;
    for (const auto& [code, count] : answers) {
      counts += std::string(counts.empty() ? "" : ", ") + ((code & 0x100) ? "lookup " : "write ") +
                rsp_name(code & 0xff) + " " + std::to_string(count);
    }
    bench.report("refused from cycle " + std::to_string(refuse_at) + ", counts lost at " +
                 std::to_string(lost_at) + ", " + std::to_string(erased_after) +
                 " erases after it; answers " + counts + "; slowest " + std::to_string(slowest) +
                 " cycles");
    bench.check(answers[kRspErrFull] != 0, "no write answered RspErrFull once GC stopped");
    if (lost_at == 0) return;

    // DRAM takes writes again, and a recovery rebuilds the counts
    bench.on_answer = nullptr;
    dram.write_error = 0.0;
    bench.tick(20000);
    bench.power_cycle();
    bench.recover();
    bench.check((bench.read_reg(THB_REG_STATUS) & THB_STATUS_COUNTS_LOST_MASK) == 0,
                "STATUS.COUNTS_LOST still set after the recovery");
    bench.check_invariants();

    // GC collects again
    const uint64_t erases_recovered = erases.size();
    bench.set_source(
        [&bench, random_lpn](CkptBench::Ask& ask) {
          ask.op = kWrite;
          ask.lpn = random_lpn();
          ask.size = 4096;
          return true;
        },
        plusarg(args, "after", 1500));
    bench.drain();
    bench.checkpoint();
    bench.settle();
    bench.check(erases.size() > erases_recovered, "no PB erased after the recovery");
    bench.check_invariants();
  });
}

}  // namespace thb::top
