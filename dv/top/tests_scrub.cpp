// Top-level tests of scrubbing and its races with host writes and GC
#include "tests_scrub.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <memory>
#include <set>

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

constexpr unsigned kBatchLus = 64;

// Sizes from zstd and lz4, one version per write of an LPN
class Sizes {
 public:
  explicit Sizes(uint64_t seed) : model_(seed) {}
  unsigned next(uint64_t lpn) { return model_.size_by_lb(lpn, versions_[lpn]++); }
  ref::CompSizes& model() { return model_; }

 private:
  ref::CompSizes model_;
  std::map<uint64_t, unsigned> versions_;
};

// Every LPN of an LB once, in a random order
void write_lb_shuffled(Bench& bench, Sizes& sizes, uint32_t lbn, unsigned count = ref::kLusPerLb) {
  std::vector<unsigned> order(ref::kLusPerLb);
  for (unsigned p = 0; p < ref::kLusPerLb; ++p) order[p] = p;
  for (unsigned i = ref::kLusPerLb - 1; i > 0; --i) {
    std::swap(order[i], order[bench.env.random() % (i + 1)]);
  }
  for (unsigned i = 0; i < count; ++i) {
    const uint64_t lpn = lpn_of(lbn, order[i]);
    bench.write(lpn, sizes.next(lpn));
  }
}

void write_lb_in_order(Bench& bench, Sizes& sizes, uint32_t lbn) {
  for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
    const uint64_t lpn = lpn_of(lbn, p);
    bench.write(lpn, sizes.next(lpn));
  }
}

// Header of an LB's descriptor as the design sees it, cache lines included
std::optional<ref::Header> header_of(Bench& bench, uint32_t lbn) {
  const std::vector<uint32_t> words = bench.env.coherent_descriptor(lbn);
  if (words.size() < ref::kHeaderWords) return std::nullopt;
  return ref::read_header(words);
}

bool page_mapped(Bench& bench, uint32_t lbn) {
  const std::optional<ref::Header> header = header_of(bench, lbn);
  return header && header->am;
}

uint32_t scrub_lbs(Bench& bench) { return bench.read_reg(THB_REG_SCRUB_LBS); }
uint32_t scrub_dropped(Bench& bench) { return bench.read_reg(THB_REG_SCRUB_DROPPED); }

// Polls a counter until it reaches a value
bool wait_counter(Bench& bench, uint32_t addr, uint32_t at_least, uint64_t limit) {
  const uint64_t end = bench.now() + limit;
  while (bench.now() < end) {
    if (bench.read_reg(addr) >= at_least) return true;
    bench.tick(500);
  }
  return bench.read_reg(addr) >= at_least;
}

// Scrub-stream copies of one LB, in program order
std::vector<Bench::Copy> scrub_copies(const Bench& bench, uint32_t lbn) {
  std::vector<Bench::Copy> copies;
  for (const Bench::Copy& copy : bench.copies()) {
    if (copy.stream == sys::kStreamScrub && (copy.lpn >> ref::kPosBits) == lbn) {
      copies.push_back(copy);
    }
  }
  return copies;
}

// The packing rule on the scrub stream for one whole LB: LPN order from slot
// 0 of a fresh PU, each LU in the next slot of its PU or slot 0 of the next
// unit (unit 0 of a new PB after unit 1,023), and a PU closed early only at a
// batch boundary. Returns the number of early closes, or -1 on a fault.
int check_scrub_packing(Bench& bench, const std::vector<Bench::Copy>& copies) {
  if (copies.size() != ref::kLusPerLb) {
    bench.fail("scrub programmed " + std::to_string(copies.size()) + " copies of the LB, want " +
               std::to_string(ref::kLusPerLb));
    return -1;
  }
  int early = 0;
  unsigned fill = 0;
  for (unsigned i = 0; i < copies.size(); ++i) {
    const Bench::Copy& copy = copies[i];
    const std::string at = "scrub copy " + std::to_string(i) + " of " + lpn_text(copy.lpn);
    if ((copy.lpn & (ref::kLusPerLb - 1)) != i) {
      bench.fail(at + ": not in LPN order");
      return -1;
    }
    if (i == 0) {
      if (copy.slot != 0) {
        bench.fail(at + ": the LB starts at slot " + std::to_string(copy.slot));
        return -1;
      }
      fill = copy.size;
      continue;
    }
    const Bench::Copy& before = copies[i - 1];
    const bool same_pu = copy.pua == before.pua;
    if (same_pu) {
      if (copy.slot != before.slot + 1) {
        bench.fail(at + ": slot " + std::to_string(copy.slot) + " after slot " +
                   std::to_string(before.slot));
        return -1;
      }
      fill += copy.size;
      continue;
    }
    const bool next_unit = ref::pb_of(copy.pua) == ref::pb_of(before.pua) &&
                           ref::unit_of(copy.pua) == ref::unit_of(before.pua) + 1;
    const bool next_pb =
        ref::unit_of(before.pua) == ref::kLusPerLb - 1 && ref::unit_of(copy.pua) == 0;
    if (copy.slot != 0 || !(next_unit || next_pb)) {
      bench.fail(at + ": at " + place(copy.pua, copy.slot) + " after " +
                 place(before.pua, before.slot));
      return -1;
    }
    if (fill + copy.size <= ref::kPuBytes && before.slot + 1 < ref::kMaxLusPerPu) ++early;
    fill = copy.size;
  }
  return early;
}

// Expected descriptor of an LB rewritten whole at the given locations
ref::LbState expected_rewrite(uint32_t lbn, const std::vector<Bench::Copy>& copies) {
  std::vector<ref::WrittenLu> group;
  for (const Bench::Copy& copy : copies) {
    group.push_back({static_cast<unsigned>(copy.lpn & (ref::kLusPerLb - 1)), copy.pua, copy.slot});
  }
  return ref::apply_writes(std::nullopt, lbn, group, 0);
}

// The stored descriptor against the expected state, word for word but for the timestamp
void check_descriptor(Bench& bench, uint32_t lbn, ref::LbState want) {
  const std::vector<uint32_t> words = bench.env.coherent_descriptor(lbn);
  const std::string where = "LB " + std::to_string(lbn) + " descriptor";
  if (words.empty()) {
    bench.fail(where + ": directory entry 0");
    return;
  }
  const ref::StoredDescriptor stored = ref::read_stored(ref::vector_reader(words), lbn);
  for (const std::string& fault : stored.faults) bench.fail(where + ": " + fault);
  want.timestamp = stored.parsed.header.timestamp;
  const std::string difference = ref::compare_states(want, stored.parsed.state, false);
  bench.check(difference.empty(), where + ": " + difference);
  const std::vector<uint32_t> encoded = ref::encode(want);
  if (encoded != words) {
    bench.fail(where + " differs from the reference encoding: got " + ref::to_hex(words) +
               ", want " + ref::to_hex(encoded));
  }
  const ref::Header& header = stored.parsed.header;
  char text[200];
  std::snprintf(text, sizeof(text),
                "%s: flags BP1 %d AM %d CM %d SM %d, %zu bytes, size class %u", where.c_str(),
                header.bp1, header.am, header.cm, header.sm, 4 * words.size(), header.size_class);
  bench.report(text);
}

// Each copy names the location its LPN held before the scrub
void check_sources(Bench& bench, const std::vector<Bench::Copy>& copies,
                   const std::map<uint64_t, ref::Location>& before) {
  unsigned reported = 0;
  for (const Bench::Copy& copy : copies) {
    auto found = before.find(copy.lpn);
    if (found == before.end()) continue;
    const ref::Location& from = found->second;
    if ((from.pua != copy.src_pua || from.slot != copy.src_slot) && reported++ < 4) {
      bench.fail("scrub copy of " + lpn_text(copy.lpn) + " names source " +
                 place(copy.src_pua, copy.src_slot) + ", the LPN was at " +
                 place(from.pua, from.slot));
    }
  }
}

std::map<uint64_t, ref::Location> locations_of(Bench& bench, uint32_t lbn) {
  std::map<uint64_t, ref::Location> locations;
  for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
    locations[lpn_of(lbn, p)] = bench.committed(lpn_of(lbn, p));
  }
  return locations;
}

// Final locations (from the end checks' lookups) that lie in scrub-stream units
unsigned scrubbed_in_place(Bench& bench, uint32_t lbn, const std::set<uint64_t>& skip) {
  unsigned count = 0;
  for (const auto& [lpn, location] : bench.seen()) {
    if ((lpn >> ref::kPosBits) != lbn || skip.count(lpn) != 0 || !location.mapped) continue;
    const FlashModel::Unit* unit = bench.flash.unit(location.pua);
    count += unit != nullptr && unit->oob.stream == sys::kStreamScrub;
  }
  return count;
}

void settle_and_check(Bench& bench) {
  bench.set_scrub(0, bench.drive.scrub_age, bench.drive.scrub_count);
  bench.set_gc_threshold(0);
  bench.check_invariants();
}

}  // namespace

// A cold page-mapped LB rewritten in block form
int test_scrub_basic(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 12;
  // Scrub batches should close at 64 LUs, not on the timeout, so that only
  // batch ends may close a PU early
  drive.batch_timeout = 4000;
  return sys::run_bench("scrub_basic", args, drive, [&args](Bench& bench) {
    Sizes sizes(args.seed);
    bench.format();

    // LB 1 page-mapped, LB 2 in block form
    write_lb_shuffled(bench, sizes, 1);
    write_lb_in_order(bench, sizes, 2);
    bench.drain(3000000);
    bench.settle(2000, 200000);
    if (!page_mapped(bench, 1)) {
      bench.fail("LB 1 is not page-mapped after its shuffled writes; the test needs it");
      return;
    }
    const std::map<uint64_t, ref::Location> before = locations_of(bench, 1);

    // The LB's header as the scan can see it when each scrub of it begins
    uint64_t last_read = 0;
    std::vector<std::string> starts;
    bench.on_scrub_read = [&](const FlashCmd&) {
      if (bench.now() - last_read > 400 && starts.size() < 8) {
        const std::optional<ref::Header> header = header_of(bench, 1);
        const uint32_t stamp = bench.programs().empty() ? 0 : bench.programs().back().oob.timestamp;
        starts.push_back("cycle " + std::to_string(bench.now()) + " latest program timestamp " +
                         std::to_string(stamp) + ", LB 1 timestamp " +
                         std::to_string(header ? header->timestamp : 0) + " pm_count " +
                         std::to_string(header ? header->pm_count : 0));
      }
      last_read = bench.now();
    };

    // Aged past SCRUB_AGE, page-mapped count at least SCRUB_COUNT
    bench.set_scrub(32, 64, 512);
    if (!wait_counter(bench, THB_REG_SCRUB_LBS, 1, 1500000)) {
      bench.fail("SCRUB_LBS still 0 after 1,500,000 cycles");
      return;
    }
    bench.tick(8 * 32 * (bench.drive.ts_prescale + 1));
    bench.settle(4000, 400000);
    bench.on_scrub_read = nullptr;
    for (const std::string& start : starts) bench.report("scrub of LB 1 begins at " + start);
    bench.check(scrub_lbs(bench) == 1, "SCRUB_LBS " + std::to_string(scrub_lbs(bench)) +
                                           ", want 1 (LB 2 is in block form)");
    bench.check(scrub_dropped(bench) == 0, "SCRUB_DROPPED " + std::to_string(scrub_dropped(bench)));
    bench.check(scrub_copies(bench, 2).empty(),
                "scrub copied LUs of LB 2, which is in block form");

    // A repeated scrub is reported above; each pass is checked on its own
    const std::vector<Bench::Copy> all = scrub_copies(bench, 1);
    const size_t passes = all.size() / ref::kLusPerLb;
    if (passes == 0 || all.size() % ref::kLusPerLb != 0) {
      bench.fail("scrub programmed " + std::to_string(all.size()) + " copies of LB 1");
      return;
    }
    for (size_t pass = 0; pass < passes; ++pass) {
      const std::vector<Bench::Copy> copies(all.begin() + pass * ref::kLusPerLb,
                                            all.begin() + (pass + 1) * ref::kLusPerLb);
      const int early = check_scrub_packing(bench, copies);
      if (early < 0) return;
      bench.check(early <= static_cast<int>(ref::kLusPerLb / kBatchLus),
                  std::to_string(early) + " PUs closed before they were full, more than the " +
                      std::to_string(ref::kLusPerLb / kBatchLus) + " batch ends of the LB");
      if (pass == 0) check_sources(bench, copies, before);
      const ref::LbState want = expected_rewrite(1, copies);
      bench.check(want.am.all_ones(), "the scrub's placement does not give a block-form LB");
      if (pass + 1 == passes) {
        check_descriptor(bench, 1, want);
        // The update engine stamps a group when it takes it, after its programs
        const uint32_t programmed = bench.programs()[copies.back().program].oob.timestamp;
        const std::optional<ref::Header> header = header_of(bench, 1);
        bench.check(header && header->timestamp >= programmed,
                    "LB 1 descriptor timestamp " + std::to_string(header ? header->timestamp : 0) +
                        " is older than its last scrub program's (" + std::to_string(programmed) +
                        ")");
      }
      bench.report("pass " + std::to_string(pass) + ": from " +
                   place(copies.front().pua, copies.front().slot) + ", " +
                   std::to_string(copies.back().program - copies.front().program + 1) +
                   " PUs, " + std::to_string(early) + " closed early");
    }
    bench.report(sizes.model().summary());
    settle_and_check(bench);
  });
}

// An LB with unmapped LUs is not a candidate, however old and page-mapped
int test_scrub_partial(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 12;
  return sys::run_bench("scrub_partial", args, drive, [&args](Bench& bench) {
    Sizes sizes(args.seed + 500);
    bench.format();
    write_lb_shuffled(bench, sizes, 1, ref::kLusPerLb / 2);
    bench.drain(3000000);
    bench.settle(2000, 200000);
    bench.check(page_mapped(bench, 1), "LB 1 is not page-mapped after its shuffled writes");

    // Twenty scans of every LB
    bench.set_scrub(32, 64, 256);
    bench.tick(20 * 32 * (bench.drive.ts_prescale + 1));
    bench.settle(4000, 400000);
    const uint32_t scrubbed = scrub_lbs(bench);
    bench.check(scrubbed == 0,
                "SCRUB_LBS " + std::to_string(scrubbed) + ", want 0: LB 1 is half unmapped");
    bench.check(scrub_copies(bench, 1).empty(),
                "scrub copied " + std::to_string(scrub_copies(bench, 1).size()) +
                    " LUs of LB 1, which is not fully mapped");
    settle_and_check(bench);
  });
}

// Host overwrites of an LB while scrub copies it
int test_scrub_race(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 12;
  return sys::run_bench("scrub_race", args, drive, [&args](Bench& bench) {
    Sizes sizes(args.seed + 100);
    bench.format();
    write_lb_shuffled(bench, sizes, 1);
    write_lb_shuffled(bench, sizes, 2);
    bench.drain(3000000);
    bench.settle(2000, 200000);

    // Overwrites and lookups of LB 1 from the scrub's first OOB read of a PU holding LB 1
    uint64_t started = 0;
    bench.on_scrub_read = [&](const FlashCmd& cmd) {
      const FlashModel::Unit* unit = bench.flash.unit(cmd.pua);
      bool holds = false;
      for (unsigned slot = 0; unit != nullptr && slot < unit->oob.count; ++slot) {
        holds = holds || (unit->oob.slots[slot].lpn >> ref::kPosBits) == 1;
      }
      if (started != 0 || !holds) return;
      started = bench.now();
      bench.traffic.issue = 0.02;
      bench.set_source(
          [&bench, &sizes](Bench::Ask& ask) {
            ask.op = bench.env.chance(0.7) ? kWrite : kLookup;
            ask.lpn = lpn_of(1, static_cast<unsigned>(bench.env.random() % ref::kLusPerLb));
            ask.size = ask.op == kWrite ? sizes.next(ask.lpn) : 0;
            return true;
          },
          400);
    };
    bench.set_scrub(32, 64, 512);
    if (!bench.run_until([&] { return started != 0; }, 1000000)) {
      bench.fail("scrub read nothing within 1,000,000 cycles");
      return;
    }
    bench.drain(3000000);
    bench.on_scrub_read = nullptr;
    bench.traffic.issue = 1.0;
    wait_counter(bench, THB_REG_SCRUB_LBS, 2, 1500000);
    bench.tick(8 * 32 * (bench.drive.ts_prescale + 1));
    settle_and_check(bench);

    // Every LPN the host left alone since the scrub began now lies in a scrub unit
    std::set<uint64_t> rewritten;
    unsigned raced = 0;
    for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
      const uint64_t lpn = lpn_of(1, p);
      if (bench.accepted_after(lpn, started) != 0) rewritten.insert(lpn);
    }
    std::set<uint64_t> copied;
    for (const Bench::Copy& copy : scrub_copies(bench, 1)) copied.insert(copy.lpn);
    for (uint64_t lpn : copied) raced += rewritten.count(lpn);
    const unsigned left = ref::kLusPerLb - static_cast<unsigned>(rewritten.size());
    const unsigned moved = scrubbed_in_place(bench, 1, rewritten);
    bench.check(moved == left, std::to_string(moved) + " of the " + std::to_string(left) +
                                   " LPNs of LB 1 the host left alone resolve to scrub units");
    bench.check(raced > 0, "no scrub copy met a host overwrite of its LPN");
    bench.check(scrub_dropped(bench) == 0, "SCRUB_DROPPED " + std::to_string(scrub_dropped(bench)));
    bench.report(std::to_string(rewritten.size()) + " LPNs of LB 1 rewritten by the host during " +
                 "the scrub, " + std::to_string(raced) + " of them also copied by scrub, " +
                 std::to_string(scrub_lbs(bench)) + " LBs scrubbed");
  });
}

// GC collects a PB that scrub is copying from (R3). With open_batches the
// batch timeout is 0 from GC's start on, so batches close only when full, at
// the end of a scrubbed LB, at the end of a GC scan or at GC's close pulse.
static int gc_fence_run(const Args& args, const char* name, bool open_batches) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 10;
  drive.reserve = 2;
  return sys::run_bench(name, args, drive, [&args, open_batches](Bench& bench) {
    Sizes sizes(args.seed + 200);
    bench.format();

    // The first host PB ends up holding every eighth LU of LB 0 among dead
    // copies of LBs 1 and 2, and the rest of LB 0 lies in the next PB. GC then
    // has little to relocate, and the scrub's window holds LUs from the victim
    // whenever the fence comes.
    auto write_shuffled = [&bench, &sizes](std::vector<uint64_t> lpns) {
      for (size_t i = lpns.size() - 1; i > 0; --i) {
        std::swap(lpns[i], lpns[bench.env.random() % (i + 1)]);
      }
      for (uint64_t lpn : lpns) bench.write(lpn, sizes.next(lpn));
    };
    std::vector<uint64_t> eighth;
    std::vector<uint64_t> rest;
    for (unsigned p = 0; p < ref::kLusPerLb; ++p) {
      (p % 8 == 0 ? eighth : rest).push_back(lpn_of(0, p));
    }
    write_shuffled(eighth);
    write_lb_shuffled(bench, sizes, 1);
    write_lb_shuffled(bench, sizes, 2);
    bench.drain(3000000);
    write_lb_in_order(bench, sizes, 1);
    write_lb_in_order(bench, sizes, 2);
    write_shuffled(rest);
    bench.drain(3000000);
    bench.settle(2000, 200000);
    const FlashModel::Pb* first = bench.flash.pb(0);
    bench.check(first != nullptr && first->last_unit == static_cast<int>(ref::kLusPerLb - 1),
                "PB 0 is not full, so GC cannot take it");

    // Scrub's OOB reads of PB 0 are held from its first read on, so LUs of the
    // victim wait in its window whatever the timing. GC is started at once and
    // no further LB is started. The reads go on once the fence has dropped an LU,
    // because the fence is acknowledged only with nothing of scrub in flight.
    bool holding = false;
    bench.flash.set_hold([&holding](const FlashCmd& cmd) {
      return holding && (cmd.id >> 6) == sys::kClientScrub && cmd.op == kFlashReadOob &&
             (cmd.pua >> 10) == 0;
    });
    uint64_t started_at = 0;
    bench.on_scrub_read = [&](const FlashCmd&) {
      if (started_at != 0) return;
      started_at = bench.now();
      holding = true;
    };
    bench.set_scrub(32, 64, 400);
    if (!bench.run_until([&] { return started_at != 0; }, 1500000)) {
      bench.fail("scrub read nothing within 1,500,000 cycles");
      return;
    }
    bench.on_scrub_read = nullptr;
    const uint32_t free_pbs = bench.read_reg(THB_REG_FREE_PBS);
    if (open_batches) {
      bench.drive.batch_timeout = 0;
      bench.reconfigure({{THB_REG_SCRUB_PERIOD, 0},
                         {THB_REG_GC_THRESHOLD, free_pbs + 1},
                         {THB_REG_BATCH_TIMEOUT, 0}});
    } else {
      bench.reconfigure({{THB_REG_SCRUB_PERIOD, 0}, {THB_REG_GC_THRESHOLD, free_pbs + 1}});
    }
    bench.drive.scrub_period = 0;
    const bool met = wait_counter(bench, THB_REG_SCRUB_DROPPED, 1, 1500000);
    holding = false;
    bench.check(met, "the fence dropped no scrub LU within 1,500,000 cycles of GC's start");
    const bool erased = bench.run_until([&] { return bench.gc_erases() >= 1; }, 1500000);
    bench.check(erased, "GC erased no victim within 1,500,000 cycles");
    wait_counter(bench, THB_REG_SCRUB_LBS, 1, 1000000);
    bench.set_gc_threshold(0);
    bench.flash.set_hold(nullptr);
    bench.settle(4000, 1000000);

    // Scrub copies from each fenced PB issued after GC's first read of it
    unsigned overlap = 0;
    for (uint64_t pb : bench.fenced_with_scrub()) {
      const uint64_t gc_start = bench.victims()[pb].first_read;
      for (const Bench::Copy& copy : bench.copies()) {
        overlap += copy.stream == sys::kStreamScrub && (copy.src_pua >> 10) == pb &&
                   copy.at > gc_start;
      }
    }

    // Every LU of a started LB was either copied or dropped
    const uint32_t dropped = scrub_dropped(bench);
    unsigned copied = 0;
    unsigned started = 0;
    for (uint32_t lbn = 0; lbn < bench.drive.lb_count; ++lbn) {
      std::set<uint64_t> lpns;
      for (const Bench::Copy& copy : scrub_copies(bench, lbn)) lpns.insert(copy.lpn);
      copied += static_cast<unsigned>(lpns.size());
      started += !lpns.empty();
    }
    bench.check(copied + dropped == started * ref::kLusPerLb,
                std::to_string(copied) + " LUs copied and " + std::to_string(dropped) +
                    " dropped in " + std::to_string(started) + " scrubbed LBs");
    bench.check(!bench.fenced_with_scrub().empty(),
                "GC erased no PB that scrub had read from: the race was not hit");
    bench.check(overlap > 0, "no scrub copy from a victim was issued after GC started on it");
    bench.check(dropped > 0, "SCRUB_DROPPED 0: the fence met no LU held by scrub");
    uint64_t last_copy = 0;
    uint64_t last_scrub_from_victim = 0;
    uint64_t last_gc_from_victim = 0;
    for (const Bench::Copy& copy : bench.copies()) {
      if (copy.stream == sys::kStreamScrub) last_copy = std::max(last_copy, copy.at);
      if (bench.fenced_with_scrub().count(copy.src_pua >> 10) == 0) continue;
      uint64_t& last = copy.stream == sys::kStreamScrub ? last_scrub_from_victim
                                                          : last_gc_from_victim;
      last = std::max(last, copy.at);
    }
    std::string fenced;
    for (uint64_t pb : bench.fenced_with_scrub()) {
      fenced += " " + std::to_string(pb) + " (GC read it from cycle " +
                std::to_string(bench.victims()[pb].first_read) + ", erased it at " +
                std::to_string(bench.victims()[pb].erase_at) + ")";
    }
    fenced += ", scrub ran from cycle " + std::to_string(started_at) + " to " +
              std::to_string(last_copy) + ", last copies from a victim issued at " +
              std::to_string(last_gc_from_victim) + " (GC) and " +
              std::to_string(last_scrub_from_victim) + " (scrub)";
    bench.report("GC erased " + std::to_string(bench.gc_erases()) + " PBs, scrub had read from" +
                 fenced + "; " + std::to_string(overlap) + " scrub copies from a victim after " +
                 "GC's first read of it; SCRUB_DROPPED " + std::to_string(dropped) + ", " +
                 std::to_string(copied) + " LUs copied");
    settle_and_check(bench);
  });
}

int test_scrub_gc_fence(const Args& args) { return gc_fence_run(args, "scrub_gc_fence", false); }

// The same with a batch timeout of 0: GC's erase must not wait for scrub LUs
// handed after its close pulse, nor for its own last relocations
int test_scrub_fence_open(const Args& args) { return gc_fence_run(args, "scrub_fence_open", true); }

// GC's fence drops the tail of a scrubbed LB, and the next scrubbed LB still
// starts a PU of its own
int test_scrub_fence_last(const Args& args) {
  Drive drive;
  drive.lb_count = 4;
  drive.pb_count = 12;
  drive.reserve = 2;
  drive.watchdog = 200000;
  drive.max_cycles = 850000;
  return sys::run_bench("scrub_fence_last", args, drive, [](Bench& bench) {
    bench.format();

    // LB 0's LUs take 3,000 bytes, so each has a unit of its own with room
    // left that LB 1's 512-byte LUs would fill if the packer ran the two LBs
    // together. PB 0 takes LB 0's last 256 LUs and the first 768 of LB 2, which
    // is written again later, so it holds the fewest live LUs of the closed PBs.
    auto write_shuffled = [&bench](uint32_t lbn, unsigned first, unsigned count, unsigned size) {
      std::vector<unsigned> order;
      for (unsigned p = first; p < first + count; ++p) order.push_back(p);
      for (size_t i = order.size() - 1; i > 0; --i) {
        std::swap(order[i], order[bench.env.random() % (i + 1)]);
      }
      for (unsigned p : order) bench.write(lpn_of(lbn, p), size);
    };
    constexpr unsigned kTail = 256;
    constexpr unsigned kHead = ref::kLusPerLb - kTail;
    write_shuffled(0, kHead, kTail, 3000);
    write_shuffled(2, 0, ref::kLusPerLb, 4096);
    bench.drain(3000000);
    write_shuffled(1, 0, ref::kLusPerLb, 512);
    write_shuffled(0, 0, kHead, 3000);
    write_shuffled(2, 0, ref::kLusPerLb, 4096);
    bench.drain(3000000);
    bench.settle(2000, 200000);

    std::set<uint64_t> held;
    unsigned tail_in_pb0 = 0;
    for (unsigned p = kHead; p < ref::kLusPerLb; ++p) {
      const ref::Location at = bench.committed(lpn_of(0, p));
      tail_in_pb0 += at.mapped && (at.pua >> 10) == 0;
      if (at.mapped && (at.pua >> 10) == 0 && p >= ref::kLusPerLb - 32) held.insert(at.pua);
    }
    const FlashModel::Pb* first = bench.flash.pb(0);
    bench.check(first != nullptr && first->last_unit == static_cast<int>(kUnitsPerPb - 1),
                "PB 0 is not full, so GC cannot take it");
    bench.check(tail_in_pb0 == kTail, std::to_string(tail_in_pb0) +
                                          " of LB 0's last 256 LUs lie in PB 0, want all");
    if (held.empty()) return;

    // Scrub's reads of the PUs holding LB 0's last 32 LUs are held, so the tail
    // of the LB waits in its window when GC fences PB 0
    bool holding = false;
    bench.flash.set_hold([&](const FlashCmd& cmd) {
      return holding && (cmd.id >> 6) == sys::kClientScrub && cmd.op == kFlashReadOob &&
             held.count(cmd.pua) != 0;
    });
    uint64_t reached = 0;
    bench.on_scrub_read = [&](const FlashCmd& cmd) {
      holding = true;
      if (reached == 0 && held.count(cmd.pua) != 0) reached = bench.now();
    };
    bench.set_scrub(32, 64, 1);
    if (!bench.run_until([&] { return reached != 0; }, 3000000)) {
      bench.fail("scrub never read LB 0's tail within 3,000,000 cycles");
      return;
    }
    bench.on_scrub_read = nullptr;
    bench.tick(2000);
    const uint32_t free_pbs = bench.read_reg(THB_REG_FREE_PBS);
    bench.set_gc_threshold(free_pbs + 1);
    const bool met = wait_counter(bench, THB_REG_SCRUB_DROPPED, 1, 1500000);
    holding = false;
    bench.check(met, "the fence dropped no scrub LU within 1,500,000 cycles of GC's start");
    bench.check(bench.run_until([&] { return bench.erased(0); }, 1500000),
                "GC did not erase PB 0");
    bench.set_gc_threshold(0);
    bench.flash.set_hold(nullptr);

    // LB 1 is the next candidate after LB 0
    bench.check(wait_counter(bench, THB_REG_SCRUB_LBS, 2, 4000000),
                "scrub finished fewer than two LBs");
    bench.set_scrub(0, 64, 1);
    bench.settle(4000, 2000000);

    // The fence must have taken LB 0's last LU in the pass that GC fenced. LB 0
    // is cut and stays page-mapped, so a later pass may scrub it again from
    // where GC moved it.
    const uint64_t erased_at = bench.victims()[0].erase_at;
    std::set<uint64_t> copied_of_lb0;
    unsigned later_pass = 0;
    for (const Bench::Copy& copy : scrub_copies(bench, 0)) {
      if (copy.at < erased_at) {
        copied_of_lb0.insert(copy.lpn);
      } else {
        ++later_pass;
      }
    }
    bench.check(erased_at != 0, "PB 0 has no erase time");
    bench.check(copied_of_lb0.count(lpn_of(0, ref::kLusPerLb - 1)) == 0,
                "scrub copied LB 0's last LU before PB 0 was erased, so the fence did not drop "
                "the LB's tail");

    // No scrub PU mixes LBs, and each scrubbed LB starts at slot 0
    unsigned shared = 0;
    for (const FlashCmd& cmd : bench.programs()) {
      if (cmd.oob.stream != sys::kStreamScrub) continue;
      for (unsigned slot = 1; slot < cmd.oob.count && slot < 8; ++slot) {
        if ((cmd.oob.slots[slot].lpn >> ref::kPosBits) !=
                (cmd.oob.slots[0].lpn >> ref::kPosBits) &&
            shared++ < 4) {
          bench.fail("scrub PU " + place(cmd.pua, 0) + " holds " +
                     lpn_text(cmd.oob.slots[0].lpn) + " and " +
                     lpn_text(cmd.oob.slots[slot].lpn));
        }
      }
    }
    const std::vector<Bench::Copy> next = scrub_copies(bench, 1);
    bench.check(!next.empty(), "LB 1 was not scrubbed");
    if (!next.empty()) {
      bench.check(next.front().slot == 0, "LB 1's first scrub copy is at " +
                                              place(next.front().pua, next.front().slot));
      bench.check(check_scrub_packing(bench, next) >= 0, "LB 1 was not packed as one LB");
      bench.check(!page_mapped(bench, 1), "LB 1 is still page-mapped after its scrub");
    }
    bench.report("LB 0: " + std::to_string(copied_of_lb0.size()) + " LUs copied before PB 0's erase, " +
                 std::to_string(later_pass) + " by a later pass, SCRUB_DROPPED " +
                 std::to_string(scrub_dropped(bench)) + "; LB 1: " +
                 std::to_string(next.size()) + " LUs copied");
    settle_and_check(bench);
  });
}

// The free pool falls to RESERVE while scrub runs (R4)
int test_scrub_reserve(const Args& args) {
  Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 10;
  drive.reserve = 3;
  drive.watchdog = 200000;
  return sys::run_bench("scrub_reserve", args, drive, [&args, &drive](Bench& bench) {
    Sizes sizes(args.seed + 300);
    bench.format();
    for (uint32_t lbn = 0; lbn < 3; ++lbn) write_lb_shuffled(bench, sizes, lbn);
    bench.drain(3000000);
    bench.settle(2000, 200000);

    // From the scrub's first read, incompressible passes over LB 3 until the
    // host stalls; each pass leaves the previous one's PB with nothing live
    bool started = false;
    bench.on_scrub_read = [&](const FlashCmd&) {
      if (started) return;
      started = true;
      auto next = std::make_shared<uint64_t>(0);
      bench.set_source(
          [next](Bench::Ask& ask) {
            ask.op = kWrite;
            ask.lpn = lpn_of(3, static_cast<unsigned>((*next)++ % ref::kLusPerLb));
            ask.size = 4096;
            return true;
          },
          5 * uint64_t{ref::kLusPerLb});
    };
    bench.set_scrub(32, 64, 256);
    bench.poll_free_pbs(true);
    if (!bench.run_until([&] { return started; }, 1000000)) {
      bench.fail("scrub read nothing within 1,000,000 cycles");
      return;
    }
    bench.on_scrub_read = nullptr;
    bool stalled = false;
    const uint64_t stall_limit = bench.now() + 3000000;
    while (!stalled && bench.now() < stall_limit && !bench.host_idle()) {
      bench.tick(2000);
      stalled = bench.read_reg(THB_REG_STATUS) & THB_STATUS_HOST_STALL_MASK;
    }
    bench.check(stalled, "the host never stalled at the reserve");
    bench.tick(60000);

    // GC frees the old copies the scrub left behind; host writes must resume
    bench.set_gc_threshold(drive.reserve + 2);
    bench.drain(4000000);
    bench.poll_free_pbs(false);
    settle_and_check(bench);
    bench.check(bench.gc_erases() >= 1, "GC erased nothing");

    // Scrub PBs by the cycle of their first program
    std::map<uint64_t, uint64_t> first_use;
    std::map<uint32_t, uint64_t> lb_start;
    for (size_t i = 0; i < bench.programs().size(); ++i) {
      const FlashCmd& cmd = bench.programs()[i];
      if (cmd.oob.stream != sys::kStreamScrub) continue;
      first_use.emplace(cmd.pua >> 10, bench.program_cycles()[i]);
      for (unsigned slot = 0; slot < cmd.oob.count; ++slot) {
        lb_start.emplace(static_cast<uint32_t>(cmd.oob.slots[slot].lpn >> ref::kPosBits),
                         bench.program_cycles()[i]);
      }
    }
    // Intervals with the pool at or below RESERVE, from the FREE_PBS samples
    std::vector<std::pair<uint64_t, uint64_t>> intervals;
    for (const auto& [cycle, free] : bench.free_samples()) {
      if (free > drive.reserve) continue;
      if (!intervals.empty() && intervals.back().second + 8 >= cycle) {
        intervals.back().second = cycle;
      } else {
        intervals.push_back({cycle, cycle});
      }
    }
    unsigned hit = 0;
    for (const auto& [from, to] : intervals) {
      std::vector<uint64_t> opened;
      for (const auto& [pb, cycle] : first_use) {
        if (cycle >= from && cycle <= to) opened.push_back(cycle);
      }
      std::sort(opened.begin(), opened.end());
      for (const auto& [lbn, cycle] : lb_start) {
        if (cycle >= from && cycle <= to) ++hit;
        if (!opened.empty() && cycle > opened.front() && cycle <= to) {
          bench.fail("scrub started LB " + std::to_string(lbn) + " at cycle " +
                     std::to_string(cycle) + " with the pool at the reserve after its spare PB " +
                     "was opened at " + std::to_string(opened.front()));
        }
      }
      bench.check(opened.size() <= 1,
                  std::to_string(opened.size()) + " scrub PBs first programmed between cycles " +
                      std::to_string(from) + " and " + std::to_string(to) +
                      " with the pool at the reserve; only the spare held before may be");
      for (size_t i = 0; i < bench.programs().size(); ++i) {
        const uint64_t cycle = bench.program_cycles()[i];
        const bool scrub_program = bench.programs()[i].oob.stream == sys::kStreamScrub;
        hit += scrub_program && cycle >= from && cycle <= to;
      }
    }
    bench.check(hit > 0,
                "no scrub program while the pool was at the reserve: the case was not hit");
    bench.report(std::to_string(intervals.size()) + " stretches at the reserve, " +
                 std::to_string(hit) + " scrub programs and LB starts in them, " +
                 std::to_string(first_use.size()) + " scrub PBs, " +
                 std::to_string(bench.gc_erases()) + " GC erases, " +
                 std::to_string(scrub_lbs(bench)) + " LBs scrubbed");
  });
}

// Host traffic, lookups, GC and scrub at once on a small drive
int test_soak_all(const Args& args) {
  Drive drive;
  drive.lb_count = 2;
  drive.pb_count = 10;
  drive.reserve = 2;
  drive.gc_threshold = 4;
  return sys::run_bench("soak_all", args, drive, [&args](Bench& bench) {
    Sizes sizes(args.seed + 400);
    sys::Traffic& traffic = bench.traffic;
    traffic.issue = 0.6;
    traffic.rsp_ready = 0.8;
    traffic.rel_valid = 0.8;
    traffic.release_max = 100;
    traffic.size_delay_max = 60;
    traffic.size_valid = 0.8;
    bench.flash.config().cmd_ready = 0.7;
    bench.flash.config().cpl_valid = 0.8;
    bench.format();
    for (uint32_t lbn = 0; lbn < 2; ++lbn) write_lb_in_order(bench, sizes, lbn);
    bench.drain(3000000);
    bench.set_scrub(16, 32, 128);

    // Bursts aimed at one LB at a time, so the other ages into a scrub candidate
    auto issued = std::make_shared<uint64_t>(0);
    bench.set_source(
        [&bench, &sizes, issued](Bench::Ask& ask) {
          const uint32_t lbn = static_cast<uint32_t>((*issued)++ / 600) & 1;
          ask.op = bench.env.chance(0.65) ? kWrite : kLookup;
          const bool hot = bench.env.chance(0.25);
          const unsigned span = hot ? 32 : ref::kLusPerLb;
          const unsigned p = static_cast<unsigned>(bench.env.random() % span);
          ask.lpn = lpn_of(lbn, p);
          ask.size = ask.op == kWrite ? sizes.next(ask.lpn) : 0;
          return true;
        },
        sys::plusarg(args, "requests", 4800));
    bench.drain(8000000);
    const uint32_t scrubbed = scrub_lbs(bench);
    settle_and_check(bench);
    bench.check(bench.gc_erases() >= 1, "GC erased no victim");
    bench.check(scrubbed >= 1, "scrub rewrote no LB");
    bench.report(std::to_string(bench.gc_erases()) + " GC erases, " + std::to_string(scrubbed) +
                 " LBs scrubbed, " + std::to_string(scrub_dropped(bench)) + " scrub LUs dropped, " +
                 std::to_string(bench.writes_ok()) + " writes, " +
                 std::to_string(bench.lookups_done()) + " lookups");
  });
}

}  // namespace thb::top
