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

}  // namespace thb::top
