// Block table tests: simv TEST SEED
#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <array>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "Vtb_blocks_top.h"
#include "blocks_bench.h"

using namespace thb;

namespace {

BlocksBench::Options options_for(uint64_t seed, uint32_t pb_count) {
  BlocksBench::Options options;
  options.seed = seed;
  options.pb_count = pb_count;
  options.dram.seed = seed;
  return options;
}

void set_latency(BlocksBench::Options& options, unsigned low, unsigned high) {
  options.dram.read_latency_min = low;
  options.dram.read_latency_max = high;
  options.dram.write_latency_min = low;
  options.dram.write_latency_max = high;
}

// Programs count LUs in chunks of at most 64, as the packer would
void program(BlocksBench& bench, uint32_t pbn, uint32_t count) {
  while (count != 0) {
    const uint32_t chunk = std::min<uint32_t>(count, 64);
    bench.push(kSrcPacker, kProgrammed, pbn, chunk);
    count -= chunk;
  }
}

void commit(BlocksBench& bench, uint32_t pbn, uint32_t count) {
  while (count != 0) {
    const uint32_t chunk = std::min<uint32_t>(count, 64);
    bench.push(kSrcUpdate, kCommitted, pbn, chunk);
    count -= chunk;
  }
}

// A listed PB holding curpgs of maxpgs LUs
uint32_t make_listed(BlocksBench& bench, unsigned stream, uint32_t maxpgs, uint32_t curpgs) {
  const uint32_t pbn = bench.grant(stream);
  program(bench, pbn, maxpgs);
  bench.push(kSrcPacker, kClose, pbn);
  commit(bench, pbn, maxpgs);
  if (maxpgs > curpgs) bench.push(kSrcUpdate, kInvalidate, pbn, maxpgs - curpgs);
  return pbn;
}

// Collects a victim as GC does: invalidates what is left, then erases it
void collect(BlocksBench& bench, const BlocksBench::Victim& victim, bool bad = false) {
  if (victim.pbn >= bench.model().pbs.size()) {
    bench.fail("no victim to collect");
    return;
  }
  uint32_t left = bench.model().pbs[victim.pbn].curpgs;
  while (left != 0) {
    const uint32_t chunk = std::min<uint32_t>(left, 1 + bench.below(40));
    bench.push(bench.chance(0.5) ? kSrcGc : kSrcUpdate, kInvalidate, victim.pbn, chunk);
    left -= chunk;
  }
  bench.push(kSrcGc, bad ? kBad : kErased, victim.pbn);
}

// ---------------------------------------------------------------------------

int test_format(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("format", options_for(seed, 4096), argc, argv);
  std::set<uint32_t> bad;
  for (unsigned index = 0; index < 60; ++index) bad.insert(bench.below(4096));
  const uint64_t start = bench.now();
  bench.format(4096, bad);
  bench.quiesce();
  const uint64_t cycles = bench.now() - start;
  std::printf("format: 4096 PBs in %llu cycles, %.2f PBs per cycle\n", (unsigned long long)cycles,
              4096.0 / static_cast<double>(cycles));
  bench.check(bench.bad_block_events == bad.size(), "bad_block events " + std::to_string(bench.bad_block_events) +
                                                        ", expected " + std::to_string(bad.size()));
  bench.check_status();
  for (unsigned index = 0; index < 100; ++index) bench.grant(index % kStreams);
  bench.check_dram();
  return bench.finish();
}

// Random program, commit, invalidate and close traffic with victims, erases
// and grants, checked at quiet points and against DRAM
int random_traffic(BlocksBench& bench, unsigned rounds, unsigned ops_per_round, bool check_often) {
  std::vector<uint32_t> active;
  std::array<std::vector<uint32_t>, kStreams> open;
  auto refill = [&] {
    for (unsigned stream = 0; stream < kStreams; ++stream) {
      auto& list = open[stream];
      list.erase(std::remove_if(list.begin(), list.end(),
                                [&](uint32_t pbn) { return bench.model().pbs[pbn].state != kOpen; }),
                 list.end());
      while (list.size() < 2 && !bench.model().pool.empty()) {
        const uint32_t pbn = bench.grant(stream);
        list.push_back(pbn);
        active.push_back(pbn);
      }
    }
  };

  for (unsigned round = 0; round < rounds; ++round) {
    refill();

    // Traffic from three sources at once, with victims taken on the fly
    for (unsigned step = 0; step < ops_per_round; ++step) {
      const unsigned kind = bench.below(100);
      const unsigned stream = bench.below(kStreams);
      if (kind < 35 && !open[stream].empty()) {
        const uint32_t pbn = open[stream][bench.below(static_cast<uint32_t>(open[stream].size()))];
        const TableModel::Pb& pb = bench.model().pbs[pbn];
        if (pb.state != kOpen) continue;
        const uint32_t room = 8192 - pb.maxpgs;
        if (room < 64 || bench.chance(0.03)) {
          bench.push(kSrcPacker, kClose, pbn);
        } else {
          bench.push(kSrcPacker, kProgrammed, pbn, 1 + bench.below(64));
        }
      } else if (!active.empty()) {
        const uint32_t pbn = active[bench.below(static_cast<uint32_t>(active.size()))];
        const TableModel::Pb& pb = bench.model().pbs[pbn];
        const bool live = pb.state == kOpen || pb.state == kClosed || pb.state == kListed || pb.state == kVictim;
        if (!live) continue;
        if (kind < 65 && pb.pending != 0) {
          bench.push(kSrcUpdate, kCommitted, pbn, 1 + bench.below(std::min<uint32_t>(pb.pending, 64)));
        } else if (pb.curpgs != 0 && pb.pending < pb.curpgs) {
          // Only LUs already committed are invalidated
          const uint32_t committed = pb.curpgs - pb.pending;
          bench.push(bench.chance(0.8) ? kSrcUpdate : kSrcGc, kInvalidate, pbn,
                     1 + bench.below(std::min<uint32_t>(committed, 16)));
        }
      }
      if (bench.chance(0.01) && !bench.victim_open()) bench.request_victim(false);
      if (bench.chance(0.5)) bench.run(1 + bench.below(3));
    }

    // Quiet point: status, exact victims, collection
    bench.quiesce();
    bench.check_status();
    const unsigned victims = bench.below(4);
    for (unsigned index = 0; index < victims; ++index) {
      const BlocksBench::Victim victim = bench.victim(true);
      if (victim.found) collect(bench, victim, bench.chance(0.05));
    }
    // Earlier victims that were taken on the fly
    for (uint32_t pbn : active) {
      if (bench.model().pbs[pbn].state == kVictim && bench.chance(0.5)) {
        BlocksBench::Victim victim;
        victim.pbn = pbn;
        collect(bench, victim);
      }
    }
    if (check_often && round % 10 == 9) bench.check_dram();
    if (bench.failed()) break;
  }
  bench.check_dram();
  return bench.finish();
}

// Dense lists whose members move at once, so that links read for one move
// are changed by a neighbour's move before the list sequencer gets to it
int test_moves(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("moves", options_for(seed, 1024), argc, argv);
  bench.format(1024);
  std::vector<uint32_t> listed;
  for (unsigned index = 0; index < 400; ++index) {
    listed.push_back(make_listed(bench, kGcStream, 8192, 8192 - bench.below(64)));
    if (index % 50 == 49) bench.quiesce();
  }
  bench.quiesce();
  bench.check_dram();
  for (unsigned round = 0; round < 6; ++round) {
    for (unsigned index = 0; index < 1500; ++index) {
      const uint32_t pbn = listed[bench.below(static_cast<uint32_t>(listed.size()))];
      const TableModel::Pb& pb = bench.model().pbs[pbn];
      if (pb.curpgs < 40) continue;
      bench.push(bench.chance(0.5) ? kSrcUpdate : kSrcGc, kInvalidate, pbn, 1 + bench.below(16));
      if (bench.chance(0.02) && !bench.victim_open()) bench.request_victim(false);
    }
    bench.quiesce();
    bench.check_dram();
    if (bench.failed()) break;
  }
  // Drain every list in order
  unsigned drained = 0;
  for (;;) {
    const BlocksBench::Victim victim = bench.victim(true);
    if (!victim.found || bench.failed()) break;
    ++drained;
  }
  bench.check(drained > 300, "only " + std::to_string(drained) + " victims drained");
  bench.check_dram();
  return bench.finish();
}

int test_random(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 2048);
  options.gc_threshold = 1800;
  BlocksBench bench("random", options, argc, argv);
  bench.format(2048, {17, 400});
  bench.quiesce();
  return random_traffic(bench, 40, 400, true);
}

// Table larger than the cache, variable DRAM latency and backpressure
int test_miss(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16384);
  set_latency(options, 20, 120);
  options.dram.ar_ready = 0.7;
  options.dram.r_valid = 0.8;
  options.valid_rate = 0.7;
  BlocksBench bench("miss", options, argc, argv);
  bench.format(16384);
  bench.quiesce(2000000);
  // Spread the open PBs over the whole table
  for (unsigned index = 0; index < 3000; ++index) {
    const uint32_t pbn = bench.grant(kGcStream);
    if (bench.chance(0.7)) {
      program(bench, pbn, 1 + bench.below(200));
      bench.push(kSrcPacker, kClose, pbn);
    }
    if (index % 64 == 0) bench.quiesce(2000000);
  }
  bench.quiesce(2000000);
  for (uint32_t pbn = 0; pbn < 16384; ++pbn) {
    const TableModel::Pb& pb = bench.model().pbs[pbn];
    if (pb.pending != 0) commit(bench, pbn, pb.pending);
  }
  bench.quiesce(2000000);
  return random_traffic(bench, 10, 600, false);
}

int test_dr7(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("dr7", options_for(seed, 64), argc, argv);
  bench.format(64);
  const uint32_t full = make_listed(bench, kHost, 8000, 8000);
  const uint32_t almost = make_listed(bench, kHost, 8000, 7999);
  bench.quiesce();
  bench.check(bench.model().pbs[full].list == 1023 && bench.model().pbs[almost].list == 1023,
              "model puts curpgs = maxpgs and maxpgs - 1 on lists " + std::to_string(bench.model().pbs[full].list) +
                  " and " + std::to_string(bench.model().pbs[almost].list));
  bench.check_dram();
  for (uint32_t pbn : {full, almost}) {
    const uint32_t word = bench.dram().read_word(bench.entry_addr(pbn) + 4);
    bench.check(((word >> 20) & 0x3ff) == 1023, "PB " + std::to_string(pbn) + " bucket " +
                                                    std::to_string((word >> 20) & 0x3ff) + ", expected 1023");
  }

  // An almost empty PB goes on list 0 and is the victim before either
  const uint32_t low = make_listed(bench, kGcStream, 8000, 1);
  bench.quiesce();
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == low, "first victim is not the PB with one LU left");
  // List 1023 would free nothing, so it gives no victim
  victim = bench.victim(true);
  bench.check(!victim.found, "a victim taken from list 1023");
  bench.check(bench.model().pbs[full].state == kListed && bench.model().pbs[almost].state == kListed,
              "the PBs of list 1023 left their list");
  bench.check_dram();
  return bench.finish();
}

// A closed PB with programmed LUs waiting for their commit never becomes a
// victim, even with the pool at the reserve and host writes stalled
int test_dr4(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16);
  options.reserve = 4;
  options.gc_threshold = 6;
  BlocksBench bench("dr4", options, argc, argv);
  bench.format(16);
  const uint32_t full = make_listed(bench, kHost, 4096, 4000);
  const uint32_t straddling = bench.grant(kHost);
  program(bench, straddling, 4064);
  commit(bench, straddling, 4064);
  program(bench, straddling, 32);  // the batch's first 32 LUs end the PB
  bench.push(kSrcPacker, kClose, straddling);
  bench.push(kSrcUpdate, kInvalidate, straddling, 4000);
  while (bench.model().pool.size() > options.reserve) bench.grant(kHost);
  bench.request_grant(kHost);
  bench.quiesce();
  bench.check(bench.top().host_stall_o, "host request not stalled at the reserve");
  bench.check(bench.model().pbs[straddling].state == kClosed, "model: the PB should be closed with LUs pending");

  BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == full, "victim is not the only listed PB");
  victim = bench.victim(true);
  bench.check(!victim.found, "PB with pending LUs became a victim");
  for (unsigned index = 0; index < 20; ++index) {
    victim = bench.victim(true);
    bench.check(!victim.found, "PB with pending LUs became a victim");
  }

  // The commit arrives: the PB joins list of 64 of 4096 LUs
  commit(bench, straddling, 32);
  bench.quiesce();
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == straddling, "PB did not join the lists after its commit");
  collect(bench, victim);
  bench.quiesce();
  bench.check(!bench.grant_open(kHost), "host not granted after the erase lifted the pool above the reserve");
  bench.check_dram();
  return bench.finish();
}

int test_reserve(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 32);
  options.reserve = 4;
  options.gc_threshold = 8;
  BlocksBench bench("reserve", options, argc, argv);
  bench.format(32);
  bench.quiesce();
  std::vector<uint32_t> host;
  while (bench.model().pool.size() > options.reserve) host.push_back(bench.grant(kHost));
  bench.check_status();
  bench.check(bench.top().gc_needed_o, "gc_needed_o low with 4 free PBs and threshold 8");

  // Host and scrub wait, GC is served from the reserve
  bench.request_grant(kHost);
  bench.request_grant(kScrub);
  bench.run(300);
  bench.check(bench.grant_open(kHost) && bench.grant_open(kScrub), "request granted below the reserve");
  bench.check(bench.top().host_stall_o, "host_stall_o low while a host request waits");
  bench.check(bench.reserve_stall_events == 1, "reserve_stall events " + std::to_string(bench.reserve_stall_events));
  const uint64_t stall_before = bench.host_stall_cycles;
  bench.grant(kGcStream);
  bench.check(bench.grant_open(kHost), "host granted after GC took a reserve PB");

  // Two PBs come back: the host is served once the pool is above the reserve
  for (unsigned index = 0; index < 2; ++index) {
    const uint32_t pbn = host[index];
    program(bench, pbn, 100);
    bench.push(kSrcPacker, kClose, pbn);
    commit(bench, pbn, 100);
    bench.push(kSrcUpdate, kInvalidate, pbn, 90 - index);
  }
  bench.run(400);
  bench.check(bench.grant_open(kHost), "host granted with the pool at the reserve");
  for (unsigned index = 0; index < 2; ++index) {
    const BlocksBench::Victim victim = bench.victim(true);
    bench.check(victim.found, "no victim");
    if (victim.found) collect(bench, victim);
    bench.run(200);
  }
  bench.run(200);
  bench.check(!bench.grant_open(kHost), "host still waiting with the pool above the reserve");
  bench.check(!bench.top().host_stall_o, "host_stall_o high after the grant");
  bench.check(bench.host_stall_cycles > stall_before, "host_stall_o never seen high");
  bench.check(bench.grant_open(kScrub), "scrub granted at the reserve");
  bench.check(bench.reserve_stall_events == 1, "reserve_stall events " + std::to_string(bench.reserve_stall_events));

  // One more erase lets the scrub stream in. A PB with every LU live is on
  // list 1023 and no victim, so some are invalidated first.
  const uint32_t pbn = host[2];
  program(bench, pbn, 10);
  bench.push(kSrcPacker, kClose, pbn);
  commit(bench, pbn, 10);
  bench.push(kSrcUpdate, kInvalidate, pbn, 5);
  bench.quiesce(200000);
  const BlocksBench::Victim victim = bench.victim(true);
  collect(bench, victim);
  bench.quiesce();
  bench.check(!bench.grant_open(kScrub), "scrub not granted above the reserve");
  bench.check_dram();
  return bench.finish();
}

// The reserve counts the PBs GC holds, and replacements come from it
int test_held(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16);
  options.reserve = 4;
  BlocksBench bench("held", options, argc, argv);
  bench.format(16);
  bench.quiesce();
  bench.gc_held = 2;
  std::vector<uint32_t> host;
  while (bench.model().pool.size() + bench.gc_held > options.reserve) host.push_back(bench.grant(kHost));
  bench.check(bench.model().pool.size() == 2, "host stopped at " + std::to_string(bench.model().pool.size()) +
                                                  " free PBs with GC holding two");

  // Host and scrub wait, and the host's wait starts GC with no threshold
  bench.request_grant(kHost);
  bench.request_grant(kScrub);
  bench.run(300);
  bench.check(bench.grant_open(kHost) && bench.grant_open(kScrub), "request granted at the reserve");
  bench.check(bench.top().host_stall_o && bench.top().gc_needed_o, "host wait without host_stall_o and gc_needed_o");
  bench.check_status();
  bench.gc_held = 1;
  bench.run(300);
  bench.check(bench.grant_open(kHost) && bench.grant_open(kScrub), "request granted below the reserve");

  // A scrub replacement takes the next to last PB. The last goes to GC only
  // when it holds no PB.
  bench.repl[kScrub] = true;
  bench.run(300);
  bench.check(!bench.grant_open(kScrub), "scrub replacement not served from the reserve");
  bench.check(bench.grant_open(kHost), "host granted below the reserve");
  bench.request_grant(kGcStream);
  bench.run(300);
  bench.check(bench.grant_open(kGcStream), "GC holding a PB took the last free PB");
  bench.gc_held = 0;
  bench.grant(kGcStream);
  bench.check(bench.model().pool.empty(), "pool not empty");

  // A host replacement waits for an erased PB
  bench.repl[kHost] = true;
  bench.run(300);
  bench.check(bench.grant_open(kHost), "host granted from an empty pool");
  const uint32_t pbn = host[0];
  program(bench, pbn, 100);
  bench.push(kSrcPacker, kClose, pbn);
  commit(bench, pbn, 100);
  bench.push(kSrcUpdate, kInvalidate, pbn, 60);
  bench.quiesce();
  const BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == pbn, "no victim");
  if (victim.found) collect(bench, victim);
  bench.quiesce();
  bench.check(!bench.grant_open(kHost), "host replacement not served after the erase");
  bench.check(bench.model().pool.empty(), "pool not empty after the replacement");

  // GC holds nothing: four erases bring the pool to the reserve, and the host
  // goes on once GC holds a PB again
  bench.gc_held = 0;
  bench.request_grant(kHost);
  bench.request_grant(kScrub);
  for (unsigned index = 1; index < 5; ++index) {
    const uint32_t used = host[index];
    program(bench, used, 50);
    bench.push(kSrcPacker, kClose, used);
    commit(bench, used, 50);
    bench.push(kSrcUpdate, kInvalidate, used, 50);
    bench.quiesce();
    const BlocksBench::Victim next = bench.victim(true);
    bench.check(next.found, "no victim");
    if (next.found) collect(bench, next);
    bench.quiesce();
    bench.check(bench.grant_open(kHost) && bench.grant_open(kScrub),
                "request granted with " + std::to_string(bench.model().pool.size()) + " free PBs");
  }
  bench.gc_held = 1;
  bench.quiesce();
  bench.check(!bench.grant_open(kHost), "host not granted with 4 free and GC holding one");
  bench.check(bench.grant_open(kScrub), "scrub granted with 3 free and GC holding one");
  bench.check_status();
  bench.check_dram();
  return bench.finish();
}

// Every listed PB on list 1023: no victim, the drive is full, the host gets
// one PB from the reserve, and an erase ends it
int test_full(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16);
  options.reserve = 4;
  BlocksBench bench("full", options, argc, argv);
  bench.format(16);
  bench.quiesce();
  std::vector<uint32_t> listed;
  while (bench.model().pool.size() > options.reserve + 1) {
    listed.push_back(make_listed(bench, kHost, 4096, 4096 - bench.below(3)));
  }
  bench.grant(kHost);
  bench.quiesce();
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(!victim.found, "a victim taken from list 1023");

  // The host still holding room, or GC busy, holds the full state off
  bench.request_grant(kHost);
  bench.run(500);
  bench.check(bench.grant_open(kHost) && !bench.top().full_o, "drive full while the host holds room");
  bench.gc_busy = true;
  bench.host_low = true;
  bench.run(500);
  bench.check(bench.grant_open(kHost) && !bench.top().full_o, "drive full while GC holds a victim");
  bench.check(bench.drive_full_events == 0, "drive_full event while GC holds a victim");
  bench.gc_busy = false;
  bench.run(500);
  bench.check(!bench.grant_open(kHost), "host not granted from the reserve while the drive is full");
  bench.check(bench.top().full_o, "full_o low after the host's grant from the reserve");
  bench.check(bench.drive_full_events == 1 && bench.full_grants == 1,
              "drive_full events " + std::to_string(bench.drive_full_events) + ", full grants " +
                  std::to_string(bench.full_grants));
  bench.request_grant(kHost);
  bench.run(500);
  bench.check(bench.grant_open(kHost), "a second host grant in one full period");
  bench.check(bench.top().full_o, "full_o fell while the host waits");
  bench.check(bench.drive_full_events == 1, "drive_full pulsed twice");

  // Host commits leave a PB below list 1023, GC collects it and the pool is
  // above the reserve again with GC holding its two PBs
  bench.push(kSrcUpdate, kInvalidate, listed[0], 2000);
  bench.quiesce();
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == listed[0], "the PB below list 1023 is not the victim");
  if (victim.found) collect(bench, victim);
  bench.gc_held = 2;
  bench.quiesce();
  bench.check(!bench.grant_open(kHost), "host not granted after the erase");
  bench.check(!bench.top().full_o, "full_o still high with the pool above the reserve");

  // A full period of its own after a format
  bench.gc_held = 0;
  bench.format(16);
  bench.quiesce();
  bench.check(!bench.top().full_o, "full_o high after the format");
  bench.check_dram();
  return bench.finish();
}

// Victims that free nothing while the host waits: after five erases with no
// rise of the pool plus GC's PBs, GC gets no victim and the drive is full
int test_gainless(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 24);
  options.reserve = 4;
  BlocksBench bench("gainless", options, argc, argv);
  bench.format(24);
  bench.quiesce();
  for (unsigned index = 0; index < 8; ++index) make_listed(bench, kHost, 4096, 2048);
  bench.quiesce();
  while (bench.model().pool.size() > options.reserve) bench.grant(kHost);
  bench.host_low = true;
  bench.request_grant(kHost);
  bench.quiesce();
  bench.check(bench.top().host_stall_o, "host not waiting at the reserve");

  // Each victim costs GC a whole PB
  for (unsigned round = 0; round < 5; ++round) {
    bench.gc_busy = true;
    const BlocksBench::Victim victim = bench.victim(true);
    bench.check(victim.found, "no victim in round " + std::to_string(round));
    if (!victim.found) break;
    const uint32_t used = bench.grant(kGcStream);
    program(bench, used, 4096);
    bench.push(kSrcPacker, kClose, used);
    commit(bench, used, 4096);
    collect(bench, victim);
    bench.quiesce();
    bench.gc_busy = false;
    bench.check(!bench.top().full_o, "drive full after " + std::to_string(round + 1) + " victims");
  }
  BlocksBench::Victim victim = bench.victim(false);
  bench.check(!victim.found, "a victim after five erases without gain");
  bench.run(200);
  bench.check(bench.top().full_o, "full_o low with GC without gain");
  bench.check(!bench.grant_open(kHost) && bench.full_grants == 1, "host not granted from the reserve");

  // The host was served, so GC may try again
  victim = bench.victim(true);
  bench.check(victim.found, "no victim after the host was served");
  if (victim.found) collect(bench, victim);
  bench.quiesce();
  bench.check_dram();
  return bench.finish();
}

int test_bad(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("bad", options_for(seed, 64), argc, argv);
  bench.format(64, {3, 10});
  bench.quiesce();
  bench.check(bench.bad_block_events == 2, "format-bad events " + std::to_string(bench.bad_block_events));
  uint64_t bad_ops = 2;

  // Open, closed with LUs pending, listed, victim
  const uint32_t open = bench.grant(kHost);
  program(bench, open, 100);
  bench.push(kSrcPacker, kBad, open);
  const uint32_t closed = bench.grant(kHost);
  program(bench, closed, 100);
  bench.push(kSrcPacker, kClose, closed);
  bench.push(kSrcPacker, kBad, closed);
  // Three PBs on one list, so that the middle one has two neighbours
  const uint32_t listed_a = make_listed(bench, kGcStream, 500, 100);
  const uint32_t listed_b = make_listed(bench, kGcStream, 500, 100);
  const uint32_t listed_c = make_listed(bench, kGcStream, 500, 100);
  bench.quiesce();
  bench.check(bench.model().pbs[listed_b].list == bench.model().pbs[listed_a].list, "PBs not on one list");
  bench.push(kSrcGc, kBad, listed_b);
  bench.quiesce();
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && (victim.pbn == listed_a || victim.pbn == listed_c), "victim is not a listed PB");
  bench.push(kSrcGc, kBad, victim.pbn);
  bad_ops += 4;

  // A free PB marked bad is never granted
  bench.quiesce();
  const uint32_t head_guess = *bench.model().pool.begin();
  bench.push(kSrcGc, kBad, head_guess);
  bench.push(kSrcGc, kBad, *bench.model().pool.rbegin());
  bad_ops += 2;
  bench.quiesce();
  bench.check_status();
  while (!bench.model().pool.empty()) bench.grant(kGcStream);
  bench.quiesce();
  bench.check(bench.top().free_count_o == 0, "free count not 0 with every good PB granted");

  // Bad on a bad PB changes nothing and is not reported again
  bench.push(kSrcGc, kBad, 3);
  bench.push(kSrcGc, kBad, open);
  bench.quiesce();
  bench.check(bench.bad_block_events == bad_ops, "bad_block events " + std::to_string(bench.bad_block_events) +
                                                     ", expected " + std::to_string(bad_ops));
  bench.check_dram();
  return bench.finish();
}

// Operations that do not apply to a PB's state, claims that meet a slot, and a
// failed victim read
int test_odd(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("odd", options_for(seed, 32), argc, argv);
  bench.format(32);
  bench.quiesce();

  // The pool head is PB 0: its bad mark is still in flight when the grant claims it
  bench.push(kSrcGc, kBad, 0);
  bench.run(3);
  const uint32_t first = bench.grant(kHost);
  bench.check(first != 0, "PB 0 granted after it was marked bad");

  const uint32_t listed_a = make_listed(bench, kHost, 6000, 100);
  make_listed(bench, kHost, 6000, 3000);  // stays behind listed_b on its list
  const uint32_t listed_b = make_listed(bench, kHost, 6000, 3000);
  const uint32_t open = bench.grant(kScrub);
  program(bench, open, 30);
  bench.quiesce();
  const uint32_t free_pb = *bench.model().pool.rbegin();

  // Nothing changes
  bench.push(kSrcPacker, kClose, listed_a);
  bench.push(kSrcPacker, kClose, free_pb);
  bench.push(kSrcPacker, kProgrammed, free_pb, 5);
  bench.push(kSrcUpdate, kInvalidate, free_pb, 5);
  bench.push(kSrcGc, kErased, free_pb);
  bench.push(kSrcGc, kErased, 0);
  bench.push(kSrcUpdate, kCommitted, 32 + 5, 1);
  bench.push(kSrcGc, kBad, 40);
  bench.quiesce();
  bench.check_status();

  // An erase of a listed PB takes it off its list and into the pool
  bench.push(kSrcGc, kErased, listed_b);
  bench.quiesce();
  bench.check_dram();

  // The victim's head has an operation in flight when it is claimed, and its
  // entry read fails once
  bench.push(kSrcUpdate, kInvalidate, listed_a, 1);
  bench.run(3);
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == listed_a, "victim is not the only listed PB");
  const uint32_t listed_c = make_listed(bench, kHost, 6000, 10);
  bench.quiesce();
  bench.flush();
  bench.invalidate_cache();
  bench.dram().inject_error(bench.entry_addr(listed_c), AxiDram::kSlvErr, AxiDram::kRead, 1);
  const uint64_t errors_before = bench.mem_err_events;
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == listed_c, "victim is not the listed PB after a failed read");
  bench.check(bench.mem_err_events == errors_before + 1, "failed victim read not reported");
  // The mark of PB 40, beyond PB_COUNT, was dropped without an event
  bench.check(bench.bad_block_events == 1, "bad_block events " + std::to_string(bench.bad_block_events));
  bench.check_dram();
  return bench.finish();
}

// Grant and victim claims meeting an operation on the same PB at every offset
// in time, including the cycle in which the operation is admitted
int test_claims(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("claims", options_for(seed, 16), argc, argv);
  // A mark that arrives with the request may also be applied after the grant
  bench.grant_may_precede_bad = true;
  for (unsigned delay = 0; delay < 8; ++delay) {
    bench.format(16);
    bench.quiesce();
    bench.push(kSrcGc, kBad, 0);  // PB 0 is the pool head
    bench.run(delay);
    const uint32_t pbn = bench.grant(kHost);
    bench.check(pbn != 0 || delay < 2, "PB 0 granted after its bad mark, delay " + std::to_string(delay));
    bench.quiesce();
    bench.check_dram();
  }
  for (unsigned delay = 0; delay < 10; ++delay) {
    bench.format(16);
    bench.quiesce();
    const uint32_t pbn = make_listed(bench, kGcStream, 5000, 2000);
    bench.quiesce();
    bench.request_victim(false);
    bench.run(delay);
    bench.push(kSrcUpdate, kInvalidate, pbn, 1);
    bench.quiesce();
    bench.check(bench.model().pbs[pbn].state == kVictim, "PB not taken as victim, delay " + std::to_string(delay));
    bench.check_dram();
    if (bench.failed()) break;
  }
  return bench.finish();
}

// Every erased victim rejoins the pool and is granted again
int test_erase(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("erase", options_for(seed, 16), argc, argv);
  bench.format(16);
  // Below list 1023, which gives no victim
  for (unsigned index = 0; index < 16; ++index) {
    const uint32_t maxpgs = 1 + bench.below(8192);
    make_listed(bench, kGcStream, maxpgs, bench.below(maxpgs / 2 + 1));
  }
  bench.quiesce();
  bench.check_status();
  for (unsigned index = 0; index < 16; ++index) {
    const BlocksBench::Victim victim = bench.victim(true);
    bench.check(victim.found, "no victim with PBs on the lists");
    if (!victim.found) break;
    collect(bench, victim);
    bench.quiesce();
    bench.check(bench.top().free_count_o == index + 1, "free count " + std::to_string(bench.top().free_count_o) +
                                                           " after " + std::to_string(index + 1) + " erases");
  }
  bench.check(!bench.victim(true).found, "victim found with every PB erased");
  bench.check_dram();
  std::set<uint32_t> granted;
  // The last free PB goes only to GC or a replacement
  for (unsigned index = 0; index < 16; ++index) {
    granted.insert(bench.grant(bench.model().pool.size() > 1 ? index % kStreams : kGcStream));
  }
  bench.check(granted.size() == 16, "erased PBs not all granted again");
  bench.check(bench.model().serial_total() == 32,
              "serials " + std::to_string(bench.model().serial_total()) + " after 32 grants");
  bench.check_dram();
  return bench.finish();
}

int test_recycle(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("recycle", options_for(seed, 24), argc, argv);
  bench.format(24);
  std::map<uint32_t, unsigned> uses;
  for (unsigned round = 0; round < 400; ++round) {
    // At most 3,000 LUs live, so that every victim fits a pool of 4 (the
    // refusal of victims that do not fit is the fit test's)
    while (bench.model().pool.size() > 4) {
      const uint32_t maxpgs = 1 + bench.below(8192);
      const uint32_t pbn =
          make_listed(bench, bench.below(kStreams), maxpgs, bench.below(std::min<uint32_t>(maxpgs, 3000) + 1));
      ++uses[pbn];
    }
    bench.quiesce();
    const unsigned victims = 1 + bench.below(4);
    for (unsigned index = 0; index < victims; ++index) {
      const BlocksBench::Victim victim = bench.victim(true);
      if (victim.found) collect(bench, victim);
    }
    if (bench.failed()) break;
  }
  bench.quiesce();
  bench.check(uses.size() == 24, "not every PB was used: " + std::to_string(uses.size()));
  bench.check(bench.model().serial_total() == bench.grants && bench.grants > 500,
              "serials " + std::to_string(bench.model().serial_total()) + " after " + std::to_string(bench.grants) +
                  " grants");
  bench.check_dram();
  return bench.finish();
}

// Reset with traffic in flight, a request in the first cycle after reset,
// then a new format and more traffic
int test_reset(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("reset", options_for(seed, 512), argc, argv);
  bench.format(512);
  bench.quiesce();
  for (unsigned round = 0; round < 3; ++round) {
    for (unsigned index = 0; index < 8; ++index) {
      const uint32_t pbn = bench.grant(index % kStreams);
      program(bench, pbn, 200 + bench.below(2000));
      bench.push(kSrcPacker, kClose, pbn);
    }
    bench.run(30 + bench.below(200));
    bench.request_victim(false);
    bench.run(bench.below(40));
    bench.drop_queues();
    bench.reset(3 + bench.below(5));

    // Presented in the first cycle after reset
    bench.format(512);
    bench.request_victim(true);
    bench.request_grant(kHost);
    bench.run(1);
    bench.quiesce();
    bench.check_status();
  }
  return random_traffic(bench, 8, 300, false);
}

int test_mem_err(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("mem_err", options_for(seed, 64), argc, argv);
  bench.format(64);
  const uint32_t pbn = bench.grant(kHost);
  program(bench, pbn, 50);
  const uint32_t listed = make_listed(bench, kHost, 6000, 100);
  bench.quiesce();
  bench.flush();
  bench.invalidate_cache();

  // A failed list read is tried again
  const uint32_t head = *bench.model().pool.begin();
  bench.dram().inject_error(bench.entry_addr(head), AxiDram::kSlvErr, AxiDram::kRead, 1);
  bench.check(bench.grant(kScrub) == head, "the pool's head not granted after a failed read");
  bench.quiesce();
  bench.check(bench.mem_err_events == 1, "mem_err events " + std::to_string(bench.mem_err_events));
  bench.check(!bench.top().blk_lost_o, "counts lost after a failed list read");
  bench.check_dram();

  // A failed entry read drops the operation, and the counts are lost
  bench.flush();
  bench.invalidate_cache();
  bench.dram().inject_error(bench.entry_addr(pbn), AxiDram::kSlvErr, AxiDram::kRead, 1);
  Op lost{kProgrammed, pbn, 7};
  bench.push(kSrcPacker, lost);
  bench.model().pbs[pbn].maxpgs -= 7;
  bench.model().pbs[pbn].curpgs -= 7;
  bench.model().pbs[pbn].pending -= 7;
  bench.quiesce();
  bench.check(bench.mem_err_events == 2, "mem_err events " + std::to_string(bench.mem_err_events));
  bench.check(bench.top().blk_lost_o, "counts not lost after a dropped operation");

  // From then on every operation is dropped, no victim is handed out, and
  // grants go on
  const uint32_t other = bench.grant(kScrub);
  for (uint32_t target : {pbn, other, listed}) {
    bench.push(kSrcPacker, kProgrammed, target, 5);
    bench.model().pbs[target].maxpgs -= 5;
    bench.model().pbs[target].curpgs -= 5;
    bench.model().pbs[target].pending -= 5;
  }
  bench.quiesce();
  bench.check_dram();
  bench.check(bench.mem_err_events == 2, "mem_err events " + std::to_string(bench.mem_err_events));
  const BlocksBench::Victim victim = bench.victim(false);
  bench.check(!victim.found, "PB " + std::to_string(victim.pbn) + " handed out as a victim with the counts lost");

  // A grant whose read fails takes the head unread and gives the rest of the
  // pool up
  bench.flush();
  bench.invalidate_cache();
  const uint32_t last_head = *bench.model().pool.begin();
  bench.dram().inject_error(bench.entry_addr(last_head), AxiDram::kSlvErr, AxiDram::kRead, 1);
  bench.check(bench.grant(kHost) == last_head, "the pool's head not granted unread");
  bench.model().pool.clear();
  bench.quiesce();
  bench.check(bench.top().free_count_o == 0,
              "free count " + std::to_string(bench.top().free_count_o) + " after the pool was given up");
  bench.check(bench.top().blk_lost_o, "counts no longer lost before a format");

  // With the counts lost no checkpoint can return set-aside PBs, so the
  // drive is full once the host runs low, whatever GC holds
  const uint64_t full_events = bench.drive_full_events;
  bench.gc_aside = true;
  bench.gc_busy = true;
  bench.host_low = true;
  bench.request_grant(kHost);
  bench.run(2000);
  bench.check(bench.top().full_o && bench.drive_full_events == full_events + 1,
              "drive not full with the counts lost while GC holds set-aside PBs");
  bench.gc_aside = false;
  bench.gc_busy = false;
  bench.host_low = false;

  // A new format clears the state, and the waiting host request is served
  // from the new pool
  bench.format(64);
  bench.quiesce();
  bench.check(!bench.top().blk_lost_o, "counts still lost after a format");
  bench.check(bench.run_until([&] { return !bench.grant_open(kHost); }, 10000),
              "host request not served after the format");
  const uint32_t fresh = bench.grant(kHost);
  program(bench, fresh, 9);
  bench.quiesce();
  bench.check_dram();
  return bench.finish();
}

// Victim latency, operation throughput and clock enable at low load
int test_perf(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("perf", options_for(seed, 4096), argc, argv);
  bench.format(4096);
  std::vector<uint32_t> pbs;
  for (unsigned index = 0; index < 64; ++index) pbs.push_back(make_listed(bench, kGcStream, 4000, 100 + index * 50));
  // Every other PB is opened, and 200 of them taken at random, so that their
  // entries sit in several cache ways and banks
  std::vector<uint32_t> opened;
  while (!bench.model().pool.empty()) opened.push_back(bench.grant(kGcStream));
  for (unsigned index = 0; index < 200; ++index) {
    const uint32_t pick = bench.below(static_cast<uint32_t>(opened.size()));
    pbs.push_back(opened[pick]);
    opened.erase(opened.begin() + pick);
  }
  bench.quiesce();

  BlocksBench::Victim victim = bench.victim(true);
  const uint64_t hit_latency = victim.latency;
  collect(bench, victim);
  bench.quiesce();
  bench.flush();
  bench.invalidate_cache();
  victim = bench.victim(true);
  const uint64_t miss_latency = victim.latency;
  collect(bench, victim);
  bench.quiesce();

  // Count operations on 200 open PBs, all in the cache
  for (uint32_t pbn : pbs) {
    if (bench.model().pbs[pbn].state == kOpen) bench.push(kSrcPacker, kProgrammed, pbn, 1);
  }
  bench.quiesce();
  const uint64_t taken_before = bench.ops_taken;
  const uint64_t busy_before = bench.port_busy_cycles;
  const uint64_t stall_before = bench.port_stall_cycles;
  uint64_t start = bench.now();
  for (unsigned index = 0; index < 4000; ++index) {
    const uint32_t pbn = pbs[64 + index % 200];
    bench.push(index % 2 ? kSrcUpdate : kSrcPacker, index % 2 ? kCommitted : kProgrammed, pbn, 1);
  }
  bench.quiesce();
  const double spread = 4000.0 / static_cast<double>(bench.last_op_taken_cycle - start);
  bench.check(bench.ops_taken - taken_before == 4000, "not every operation was taken");
  std::printf("cache port on 200 PBs: valid %llu cycles, refused %llu cycles\n",
              (unsigned long long)(bench.port_busy_cycles - busy_before),
              (unsigned long long)(bench.port_stall_cycles - stall_before));

  // The same on one PB, where operations merge
  start = bench.now();
  for (unsigned index = 0; index < 2000; ++index) {
    bench.push(index % 2 ? kSrcUpdate : kSrcPacker, index % 2 ? kCommitted : kProgrammed, pbs[100], 1);
  }
  bench.quiesce();
  const double one_pb = 2000.0 / static_cast<double>(bench.last_op_taken_cycle - start);

  // One operation every 200 cycles
  const uint64_t enable_before = bench.enable_cycles;
  start = bench.now();
  for (unsigned index = 0; index < 100; ++index) {
    bench.push(kSrcUpdate, kInvalidate, pbs[64 + index], 1);
    bench.run(200);
  }
  const double enable = static_cast<double>(bench.enable_cycles - enable_before) / static_cast<double>(bench.now() - start);

  std::printf("victim latency: %llu cycles with the head entry cached, %llu with a miss (DRAM latency 20)\n",
              (unsigned long long)hit_latency, (unsigned long long)miss_latency);
  std::printf("count operations: %.2f per cycle on 200 PBs, %.2f per cycle on one PB\n", spread, one_pb);
  std::printf("clock enable at one operation per 200 cycles: %.1f%%\n", 100.0 * enable);
  bench.check(hit_latency <= 16, "victim latency above 16 cycles on a hit");
  bench.check(spread >= 0.4, "fewer than 0.4 operations per cycle on cached PBs");
  bench.check(one_pb >= 0.25, "fewer than 0.25 operations per cycle on one PB");
  bench.check(enable <= 0.10, "clock enable above 10% at one operation per 200 cycles");
  bench.check_dram();
  return bench.finish();
}

// The packer closes a PB after it marked it bad: the PB stays bad, and each
// PB is reported bad once
int test_close_bad(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("close_bad", options_for(seed, 32), argc, argv);
  bench.format(32);
  bench.quiesce();
  std::vector<uint32_t> marked;
  for (unsigned round = 0; round < 6; ++round) {
    const uint32_t pbn = bench.grant(kHost);
    program(bench, pbn, 1 + bench.below(200));
    bench.push(kSrcPacker, kBad, pbn);
    if (round % 2 == 0) bench.run(bench.below(40));
    bench.push(kSrcPacker, kClose, pbn);
    if (round % 3 == 0) bench.push(kSrcGc, kBad, pbn);
    marked.push_back(pbn);
  }
  bench.quiesce();
  for (const uint32_t pbn : marked) {
    bench.check(bench.model().pbs[pbn].state == kBadPb, "PB " + std::to_string(pbn) + " not bad after its close");
  }
  bench.check(bench.bad_block_events == marked.size(), "bad_block events " + std::to_string(bench.bad_block_events) +
                                                          ", expected " + std::to_string(marked.size()));
  const BlocksBench::Victim victim = bench.victim(true);
  bench.check(!victim.found, "a bad PB became a victim");
  bench.check_status();
  bench.check_dram();
  return bench.finish();
}

// Flush-all, then one entry in DRAM against counts worked out by the test
void expect_entry(BlocksBench& bench, uint32_t pbn, int state, uint32_t curpgs, uint32_t maxpgs, uint32_t pending,
                  const std::string& what) {
  bench.quiesce();
  bench.flush();
  const uint32_t word0 = bench.dram().read_word(bench.entry_addr(pbn));
  const uint32_t word1 = bench.dram().read_word(bench.entry_addr(pbn) + 4);
  const int got_state = static_cast<int>((word1 >> 16) & 7);
  const uint32_t got_curpgs = word0 & kCountMask;
  const uint32_t got_maxpgs = (word0 >> 16) & kCountMask;
  const uint32_t got_pending = word1 & kCountMask;
  bench.check(got_state == state && got_curpgs == curpgs && got_maxpgs == maxpgs && got_pending == pending,
              what + ": PB " + std::to_string(pbn) + " is " + state_name(got_state) + " " +
                  std::to_string(got_curpgs) + "/" + std::to_string(got_maxpgs) + "/" + std::to_string(got_pending) +
                  ", expected " + state_name(state) + " " + std::to_string(curpgs) + "/" + std::to_string(maxpgs) +
                  "/" + std::to_string(pending));
}

// The model's view of a PB that went bad: off every list and the pool
void expect_retired(BlocksBench& bench, uint32_t pbn, const std::string& what) {
  const TableModel::Pb& pb = bench.model().pbs[pbn];
  bench.check(pb.state == kBadPb && pb.list < 0 && !bench.model().pool.count(pbn),
              what + ": PB " + std::to_string(pbn) + " is " + state_name(pb.state) + " on list " +
                  std::to_string(pb.list));
}

// A bad PB goes on counting the LUs it holds: programs that complete after the
// mark, their commits, overwrites and GC's relocations. Neither pending nor
// curpgs reaching zero, nor a change of list, brings it back to a list, the
// pool or GC.
int test_bad_counts(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 64);
  options.reserve = 2;
  if (seed > 1) set_latency(options, 10, 60);
  BlocksBench bench("bad_counts", options, argc, argv);
  bench.format(64);
  bench.quiesce();

  // A listed PB on list 511 that every victim request below must find first
  const uint32_t keeper = make_listed(bench, kScrub, 1024, 512);
  bench.quiesce();
  const size_t free_before = bench.model().pool.size();

  // Program failure: 20 LUs programmed and 8 committed, then the mark, and 12
  // more LUs from programs that were in flight
  const uint32_t failed = bench.grant(kHost);
  program(bench, failed, 20);
  commit(bench, failed, 8);
  bench.quiesce();
  bench.push(kSrcPacker, kBad, failed);
  program(bench, failed, 12);
  bench.push(kSrcPacker, kClose, failed);
  expect_entry(bench, failed, kBadPb, 32, 32, 24, "programs after the mark");
  commit(bench, failed, 24);
  expect_entry(bench, failed, kBadPb, 32, 32, 0, "pending down to 0");
  expect_retired(bench, failed, "pending down to 0");
  bench.push(kSrcUpdate, kInvalidate, failed, 10);
  expect_entry(bench, failed, kBadPb, 22, 32, 0, "overwrites");
  bench.push(kSrcUpdate, kInvalidate, failed, 22);
  expect_entry(bench, failed, kBadPb, 0, 32, 0, "curpgs down to 0");
  expect_retired(bench, failed, "curpgs down to 0");

  // Closed with LUs pending, then bad: the commits that empty pending do not list it
  const uint32_t closed = bench.grant(kGcStream);
  program(bench, closed, 100);
  bench.push(kSrcPacker, kClose, closed);
  bench.push(kSrcPacker, kBad, closed);
  bench.quiesce();
  commit(bench, closed, 100);
  bench.push(kSrcUpdate, kInvalidate, closed, 30);
  expect_entry(bench, closed, kBadPb, 70, 100, 0, "closed PB gone bad");
  expect_retired(bench, closed, "closed PB gone bad");

  // Listed, then bad: a count that would move it between lists leaves it off them
  const uint32_t listed = make_listed(bench, kHost, 1024, 900);
  bench.quiesce();
  bench.push(kSrcGc, kBad, listed);
  bench.quiesce();
  bench.push(kSrcUpdate, kInvalidate, listed, 600);
  expect_entry(bench, listed, kBadPb, 300, 1024, 0, "listed PB gone bad");
  expect_retired(bench, listed, "listed PB gone bad");

  // GC's victim retired after an uncorrectable read. Relocations committed
  // before and after the retirement, then overwrites, take curpgs to 0, and
  // the polls on the way follow.
  const uint32_t doomed = make_listed(bench, kGcStream, 1024, 200);
  bench.quiesce();
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == doomed, "the emptiest PB was not handed out");
  bench.push(kSrcUpdate, kInvalidate, doomed, 50);
  bench.quiesce();
  bench.push(kSrcGc, kBad, doomed);
  bench.quiesce();
  bench.push(kSrcUpdate, kInvalidate, doomed, 40);
  bench.quiesce();
  bench.check(bench.pgs(doomed) == 110, "curpgs poll of the retired victim");
  bench.push(kSrcUpdate, kInvalidate, doomed, 110);
  expect_entry(bench, doomed, kBadPb, 0, 1024, 0, "retired victim emptied");
  expect_retired(bench, doomed, "retired victim emptied");
  bench.check(bench.pgs(doomed) == 0, "curpgs poll of the emptied victim");

  // Only the listed PB is ever a victim, and the pool is as it was
  bench.quiesce();
  bench.check(bench.model().pool.size() == free_before - 4, "free pool " + std::to_string(bench.model().pool.size()));
  bench.check_status();
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == keeper, "a bad PB was handed out as a victim");
  bench.push(kSrcGc, kClose, keeper);
  bench.check_dram();

  // The mark follows commits and overwrites from another source at every
  // offset up to well past an entry read, so that it lands before, after or
  // among them. A closed PB may be listed by the commit before the mark.
  std::vector<uint32_t> marked{failed, closed, listed, doomed};
  for (unsigned round = 0; round < 12; ++round) {
    const unsigned delay = round < 6 ? round : 6 * (round - 5);
    const uint32_t pbn = bench.grant(round % 2 ? kHost : kGcStream);
    program(bench, pbn, 64);
    if (round % 3 != 0) bench.push(kSrcPacker, kClose, pbn);
    commit(bench, pbn, 40);
    bench.quiesce();
    commit(bench, pbn, 24);
    bench.push(kSrcUpdate, kInvalidate, pbn, 16);
    bench.run(delay);
    bench.push(round % 2 ? kSrcPacker : kSrcGc, kBad, pbn);
    bench.push(kSrcGc, kInvalidate, pbn, 8);
    bench.push(kSrcPacker, kProgrammed, pbn, 5);
    bench.push(kSrcUpdate, kCommitted, pbn, 5);
    expect_entry(bench, pbn, kBadPb, 45, 69, 0, "mark among counts, delay " + std::to_string(delay));
    expect_retired(bench, pbn, "mark among counts, delay " + std::to_string(delay));
    marked.push_back(pbn);
    bench.push(kSrcUpdate, kInvalidate, pbn, 45);
    bench.quiesce();
  }

  // Every bad PB at curpgs 0 or partly referenced, and still no victim but
  // the parked PB's list, no grant of a bad PB and no change of the pool
  bench.check(bench.bad_block_events == marked.size(), "bad_block events " + std::to_string(bench.bad_block_events) +
                                                          ", expected " + std::to_string(marked.size()));
  victim = bench.victim(true);
  bench.check(!victim.found, "victim handed out with only bad PBs and list 1,023 left");
  bench.check_dram();
  while (!bench.model().pool.empty()) bench.grant(kGcStream);
  bench.quiesce();
  for (const uint32_t pbn : marked) expect_retired(bench, pbn, "after every good PB was granted");
  bench.check(bench.top().free_count_o == 0, "free count not 0 with every good PB granted");
  bench.check_dram();
  return bench.finish();
}

// curpgs polls on open, listed and victim PBs while counts flow from every
// source, on cached and missed entries, and through a failed read
int test_pgs(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("pgs", options_for(seed, 256), argc, argv);
  bench.format(256);
  bench.quiesce();

  std::vector<uint32_t> pbs;
  for (unsigned index = 0; index < 6; ++index) pbs.push_back(make_listed(bench, kHost, 3000, 2000 + index));
  const uint32_t open = bench.grant(kScrub);
  program(bench, open, 500);
  pbs.push_back(open);
  bench.quiesce();
  for (const uint32_t pbn : pbs) {
    bench.check(bench.pgs(pbn) == bench.model().pbs[pbn].curpgs, "quiet curpgs of PB " + std::to_string(pbn));
  }

  // Polls among invalidations and programs on the same PBs
  for (unsigned round = 0; round < 300; ++round) {
    const uint32_t target = pbs[bench.below(pbs.size())];
    const unsigned burst = bench.below(6);
    for (unsigned index = 0; index < burst; ++index) {
      const uint32_t pbn = bench.chance(0.7) ? target : pbs[bench.below(pbs.size())];
      if (pbn == open && bench.chance(0.5)) {
        bench.push(kSrcPacker, kProgrammed, pbn, 1 + bench.below(8));
      } else if (bench.model().pbs[pbn].curpgs > 10) {
        bench.push(bench.chance(0.5) ? kSrcUpdate : kSrcGc, kInvalidate, pbn, 1 + bench.below(4));
      }
    }
    bench.request_pgs(target);
    bench.run(bench.below(30));
    if (!bench.run_until([&] { return !bench.pgs_open(); }, 100000)) {
      bench.fail("no curpgs answer");
      return bench.finish();
    }
  }
  bench.quiesce();

  // A victim polled down to 0 as GC does
  const BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found, "no victim");
  uint32_t left = bench.model().pbs[victim.pbn].curpgs;
  while (left != 0) {
    const uint32_t chunk = std::min<uint32_t>(left, 1 + bench.below(300));
    bench.push(kSrcUpdate, kInvalidate, victim.pbn, chunk);
    left -= chunk;
    bench.run(bench.below(20));
    bench.pgs(victim.pbn);
  }
  bench.check(bench.pgs(victim.pbn) == 0, "victim curpgs not 0 after its last invalidation");

  // Missed entry, then a failed read that is sent again
  bench.quiesce();
  bench.flush();
  bench.invalidate_cache();
  bench.check(bench.pgs(pbs[1]) == bench.model().pbs[pbs[1]].curpgs, "curpgs after a miss");
  bench.flush();
  bench.invalidate_cache();
  bench.dram().inject_error(bench.entry_addr(pbs[2]), AxiDram::kSlvErr, AxiDram::kRead, 1);
  const uint64_t errors_before = bench.mem_err_events;
  bench.check(bench.pgs(pbs[2]) == bench.model().pbs[pbs[2]].curpgs, "curpgs after a failed read");
  bench.check(bench.mem_err_events == errors_before + 1, "failed curpgs read not reported");
  bench.check(bench.pgs_answers > 300, "too few curpgs answers");
  bench.quiesce();
  bench.check_dram();
  return bench.finish();
}


// Recovery ops
void recover(BlocksBench& bench, uint32_t pbn, uint64_t serial) {
  Op op;
  op.op = kRecover;
  op.pbn = pbn;
  op.serial = serial;
  bench.push(kSrcFormat, op);
}

// A serial of the stream at the given distance from its counter, which may be
// behind it (the counter stays) or ahead of it (the counter moves past it)
uint64_t serial_near(BlocksBench& bench, unsigned stream, int distance) {
  const int64_t count = static_cast<int64_t>(bench.model().serial_count[stream]) + distance;
  return make_serial(stream, static_cast<uint64_t>(std::max<int64_t>(count, 0)));
}

// BlkRecover of a PB in every state, free PBs at the pool's head, middle and
// tail, then more rounds at random with grants and erases in between
int test_recover(int argc, char** argv, uint64_t seed) {
  BlocksBench bench("recover", options_for(seed, 64), argc, argv);
  bench.format(64);
  bench.quiesce();

  const uint32_t open_pb = bench.grant(kHost);
  program(bench, open_pb, 300);
  commit(bench, open_pb, 200);
  const uint32_t closed_pb = bench.grant(kGcStream);
  program(bench, closed_pb, 500);
  bench.push(kSrcPacker, kClose, closed_pb);
  const uint32_t listed_pb = make_listed(bench, kScrub, 4000, 1500);
  make_listed(bench, kHost, 4000, 10);
  make_listed(bench, kHost, 4000, 5);
  bench.quiesce();
  const BlocksBench::Victim victim = bench.victim(true);
  const uint32_t bad_pb = bench.grant(kHost);
  bench.push(kSrcGc, kBad, bad_pb);
  bench.quiesce();

  // An erased PB goes to the tail of the pool, and a free PB marked bad stays
  // linked in it
  const BlocksBench::Victim erased = bench.victim(true);
  collect(bench, erased);
  bench.quiesce();
  const uint32_t tail_pb = erased.pbn;
  std::vector<uint32_t> pool;
  for (uint32_t pbn : bench.model().pool) {
    if (pbn != tail_pb) pool.push_back(pbn);
  }
  const uint32_t head_pb = pool.front();
  const uint32_t middle_pb = pool[pool.size() / 2];
  const uint32_t lazy_pb = pool[pool.size() / 2 + 1];
  bench.push(kSrcGc, kBad, lazy_pb);
  bench.quiesce();

  // An open PB recovered with its own serial keeps its counts
  const uint32_t kept_pb = bench.grant(kHost);
  program(bench, kept_pb, 120);
  commit(bench, kept_pb, 70);
  bench.quiesce();
  const auto kept = bench.model().pbs[kept_pb];
  recover(bench, kept_pb, kept.serial);
  bench.quiesce();
  bench.check(bench.model().pbs[kept_pb].maxpgs == 120 && bench.model().pbs[kept_pb].pending == 50,
              "model: counts of an open PB cleared by BlkRecover with its own serial");
  bench.check_dram();

  const uint64_t bad_before = bench.bad_block_events;
  recover(bench, open_pb, serial_near(bench, kHost, 7));
  recover(bench, closed_pb, serial_near(bench, kGcStream, -1));
  recover(bench, listed_pb, serial_near(bench, kScrub, 3));
  recover(bench, victim.pbn, serial_near(bench, kGcStream, 20));
  recover(bench, bad_pb, serial_near(bench, kHost, 40));
  recover(bench, lazy_pb, serial_near(bench, kScrub, 50));
  recover(bench, head_pb, serial_near(bench, kHost, 0));
  recover(bench, middle_pb, serial_near(bench, kGcStream, 2));
  recover(bench, tail_pb, serial_near(bench, kScrub, 1));
  bench.quiesce();
  bench.check(bench.model().pbs[bad_pb].state == kBadPb && bench.model().pbs[lazy_pb].state == kBadPb,
              "model: bad PBs reopened");
  bench.check(bench.bad_block_events == bad_before, "bad_block event from BlkRecover");
  bench.check_dram();

  // Reopened PBs fill and close like any other
  for (uint32_t pbn : {open_pb, closed_pb, listed_pb, victim.pbn, head_pb, middle_pb, tail_pb}) {
    program(bench, pbn, 100 + bench.below(900));
    bench.push(kSrcPacker, kClose, pbn);
    commit(bench, pbn, bench.model().pbs[pbn].pending);
  }
  bench.quiesce();
  bench.check_dram();

  // Random rounds: free PBs anywhere in the pool, listed, open and victim PBs
  for (unsigned round = 0; round < 60 && !bench.failed(); ++round) {
    for (unsigned index = 0; index < 1 + bench.below(4); ++index) {
      std::vector<uint32_t> candidates;
      for (uint32_t pbn = 0; pbn < 64; ++pbn) {
        if (bench.model().pbs[pbn].state != kBadPb) candidates.push_back(pbn);
      }
      const uint32_t pbn = candidates[bench.below(static_cast<uint32_t>(candidates.size()))];
      recover(bench, pbn, serial_near(bench, bench.below(kStreams), static_cast<int>(bench.below(6)) - 2));
    }
    bench.quiesce();
    for (uint32_t pbn = 0; pbn < 64; ++pbn) {
      if (bench.model().pbs[pbn].state == kOpen && bench.chance(0.3)) {
        program(bench, pbn, 1 + bench.below(2000));
        bench.push(kSrcPacker, kClose, pbn);
        commit(bench, pbn, bench.model().pbs[pbn].pending);
      }
    }
    while (bench.model().pool.size() > 8) bench.grant(bench.below(kStreams));
    bench.quiesce();
    for (unsigned index = 0; index < 2; ++index) {
      const BlocksBench::Victim next = bench.victim(true);
      if (next.found) collect(bench, next);
    }
    bench.quiesce();
    if (round % 10 == 9) bench.check_dram();
  }
  bench.check_dram();
  return bench.finish();
}

// Writes entry words as an image left them, with stale links
void put_entry(BlocksBench& bench, uint32_t pbn, int state, uint32_t maxpgs, uint32_t curpgs, uint32_t pending,
               uint32_t bucket, uint64_t serial) {
  const uint64_t addr = bench.entry_addr(pbn);
  bench.dram().write_word(addr + 0, (maxpgs << 16) | curpgs);
  bench.dram().write_word(addr + 4, (bucket << 20) | (static_cast<uint32_t>(state) << 16) | pending);
  bench.dram().write_word(addr + 8, static_cast<uint32_t>(serial));
  bench.dram().write_word(addr + 12, bench.below(kPbnNull + 1u));
  bench.dram().write_word(addr + 16, bench.chance(0.2) ? kPbnNull : bench.below(kPbnNull + 1u));
  bench.dram().write_word(addr + 20, static_cast<uint32_t>(serial >> 32));
  for (unsigned word = 6; word < 8; ++word) bench.dram().write_word(addr + 4 * word, 0);
}

// Entries prepared in DRAM in every state, then the rebuild walk, then grants,
// victims and operations against the model
int test_rebuild(int argc, char** argv, uint64_t seed) {
  const uint32_t count = seed == 1 ? 300 : 2048;
  BlocksBench::Options options = options_for(seed, count);
  options.gc_threshold = 40;
  set_latency(options, 10, 60);
  BlocksBench bench("rebuild", options, argc, argv);
  bench.format(count);
  bench.quiesce();
  for (unsigned index = 0; index < 20; ++index) bench.grant(index % kStreams);
  bench.quiesce();
  bench.flush();

  std::array<uint64_t, kStreams> serial_next{};
  for (unsigned stream = 0; stream < kStreams; ++stream) serial_next[stream] = make_serial(stream, 1000 + bench.below(100000));
  unsigned free_pbs = 0;
  for (uint32_t pbn = 0; pbn < count; ++pbn) {
    const unsigned pick = bench.below(100);
    const uint32_t maxpgs = 1 + bench.below(8192);
    const uint32_t curpgs = bench.below(maxpgs + 1);
    const unsigned stream = bench.below(kStreams);
    const uint64_t serial = make_serial(stream, bench.below(static_cast<uint32_t>(serial_next[stream] & kSerialCountMask)));
    if (pick < 15) {
      put_entry(bench, pbn, kFree, 0, 0, 0, 0, bench.below(1000));
      ++free_pbs;
    } else if (pick < 20) {
      put_entry(bench, pbn, kOpen, 0, 0, 0, 0, serial);
      ++free_pbs;
    } else if (pick < 30) {
      put_entry(bench, pbn, kOpen, maxpgs, curpgs, bench.below(maxpgs + 1), 0, serial);
    } else if (pick < 40) {
      put_entry(bench, pbn, kClosed, maxpgs, curpgs, 1 + bench.below(maxpgs), 0, serial);
    } else if (pick < 85) {
      // Mostly on the list its counts give, a few on a crowded low list
      const uint32_t bucket = bench.chance(0.8) ? TableModel::list_of(curpgs, maxpgs) : bench.below(4);
      put_entry(bench, pbn, kListed, maxpgs, curpgs, 0, bucket, serial);
    } else if (pick < 89) {
      // A victim keeps the bucket GC took it from while its LUs leave
      const uint32_t taken = TableModel::list_of(curpgs, maxpgs);
      put_entry(bench, pbn, kVictim, maxpgs, curpgs, 0, taken + bench.below(1023 - taken + 1), serial);
    } else if (pick < 92) {
      put_entry(bench, pbn, kAsidePb, maxpgs, 0, 0, 0, serial);
    } else {
      put_entry(bench, pbn, kBadPb, maxpgs, curpgs, 0, 0, serial);
    }
  }

  // A stall at the reserve must come out right too
  bench.options().reserve = free_pbs;
  bench.rebuild(serial_next);
  std::printf("rebuild: %u PBs in %llu cycles\n", count, (unsigned long long)bench.rebuild_cycles);
  bench.quiesce();
  bench.check_status();
  bench.check_serials();
  bench.check(bench.model().pool.size() == free_pbs, "model pool differs from the prepared free PBs");
  bench.request_grant(kHost);
  bench.run(50);
  bench.check(bench.grant_open(kHost) && bench.top().host_stall_o, "host grant not stalled at the reserve");
  bench.options().reserve = 2;
  bench.run_until([&] { return !bench.grant_open(kHost); }, 10000);
  bench.check(!bench.grant_open(kHost), "host grant not served below the reserve");
  bench.check_dram();

  // Grants from the new pool carry the loaded serials
  while (bench.model().pool.size() > 10) bench.grant(bench.below(kStreams));
  bench.quiesce();
  bench.check_status();

  // Victims in list order, then operations on open and closed PBs
  for (unsigned index = 0; index < 30; ++index) {
    const BlocksBench::Victim victim = bench.victim(true);
    if (!victim.found) break;
    if (index % 3 == 0) collect(bench, victim);
  }
  for (uint32_t pbn = 0; pbn < count; ++pbn) {
    const TableModel::Pb& pb = bench.model().pbs[pbn];
    if (pb.state == kOpen && bench.chance(0.5)) {
      program(bench, pbn, 10);
      bench.push(kSrcPacker, kClose, pbn);
    } else if (pb.state == kClosed && bench.chance(0.5)) {
      commit(bench, pbn, pb.pending);
    }
  }
  bench.quiesce();
  bench.check_dram();

  // Recovery's own sequence on the rebuilt table, then a second rebuild of a
  // table that is already consistent
  for (unsigned index = 0; index < 20; ++index) {
    const uint32_t pbn = bench.below(count);
    recover(bench, pbn, serial_near(bench, bench.below(kStreams), static_cast<int>(bench.below(4))));
    program(bench, pbn, 1 + bench.below(500));
    // The table may take a later BlkRecover of the same PB ahead of these
    // programs, which come from another source, so each pair settles first
    bench.quiesce();
  }
  bench.quiesce();
  bench.check_dram();
  for (unsigned stream = 0; stream < kStreams; ++stream) {
    serial_next[stream] = make_serial(stream, bench.model().serial_count[stream] + bench.below(5));
  }
  bench.rebuild(serial_next);
  bench.quiesce();
  bench.check_dram();
  for (unsigned index = 0; index < 6; ++index) bench.grant(index % kStreams);
  bench.check_dram();
  return bench.finish();
}
// A victim must fit the units GC holds plus 1,024 per free PB. A head that
// does not fit stays listed, counts towards a full drive, and is handed out
// once the pool has grown.
int test_fit(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16);
  options.reserve = 2;
  BlocksBench bench("fit", options, argc, argv);
  bench.format(16);
  bench.quiesce();

  // One PB on list 511 with 4,000 of 8,000 LUs live, and the pool at the reserve
  const uint32_t pbn = make_listed(bench, kHost, 8000, 4000);
  while (bench.model().pool.size() > options.reserve) make_listed(bench, kHost, 1024, 1024);
  bench.quiesce();

  // 4,000 > 900 + 2 * 1,024: refused, and the PB stays on its list
  bench.gc_units = 900;
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(!victim.found, "victim handed out that does not fit");
  bench.check(bench.model().pbs[pbn].state == kListed, "refused victim left its list");
  bench.check(bench.refusals == 1, "refusal not seen by the model");

  // A host request waits at the reserve with little room left. A refusal
  // during the wait makes the drive full, and the host takes its PB.
  bench.host_low = true;
  bench.request_grant(kHost);
  bench.run(300);
  bench.check(bench.grant_open(kHost), "host granted at the reserve before the drive was full");
  victim = bench.victim(true);
  bench.check(!victim.found, "victim handed out that does not fit");
  bench.run(300);
  bench.check(bench.top().full_o, "full_o low after a refused victim while the host waits");
  bench.check(!bench.grant_open(kHost), "host not granted from the reserve while the drive is full");
  bench.host_low = false;
  bench.quiesce();

  // 4,000 fits units held and the pool exactly
  bench.gc_units = 4000 - 1024 * static_cast<unsigned>(bench.model().pool.size());
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == pbn, "victim that fits exactly not handed out");
  if (victim.found) collect(bench, victim);
  bench.quiesce();
  bench.check_dram();
  return bench.finish();
}

// GC's claim keeps the PBs its victim may need from every grant but GC's own
int test_claim(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 24);
  options.reserve = 2;
  BlocksBench bench("claim", options, argc, argv);
  bench.format(24);
  bench.quiesce();
  const uint32_t pbn = make_listed(bench, kHost, 8000, 3000);
  while (bench.model().pool.size() > 6) make_listed(bench, kHost, 1024, 1024);
  bench.quiesce();

  // 3,000 <= 200 + 6 * 1,024, need = ceil((3,000 - 200) / 1,024) = 3, and
  // one more for a failure because the pool holds it: claim 4
  bench.gc_units = 200;
  bench.gc_busy = true;
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == pbn, "no victim");
  bench.quiesce();

  // Six free: host, scrub and a host replacement may take two, down to a pool
  // of 4 held by the claim
  bench.request_grant(kHost);
  bench.quiesce();
  bench.check(!bench.grant_open(kHost), "host not granted above the claim");
  bench.request_grant(kScrub);
  bench.quiesce();
  bench.check(!bench.grant_open(kScrub), "scrub not granted above the claim");
  bench.check(bench.model().pool.size() == 4, "pool not at the claim");
  bench.request_grant(kHost);
  bench.request_grant(kScrub);
  bench.repl[kScrub] = true;
  bench.run(500);
  bench.check(bench.grant_open(kHost), "host granted into GC's claim");
  bench.check(bench.grant_open(kScrub), "scrub replacement granted into GC's claim");

  // GC's own requests are served from the claim, and each lowers it by one,
  // so the pool and the claim stay level
  bench.grant(kGcStream);
  bench.grant(kGcStream);
  bench.run(500);
  bench.check(bench.model().pool.size() == 2, "GC not served from its claim");
  bench.check(bench.grant_open(kScrub), "scrub replacement granted into GC's claim after GC's grants");

  // The claim ends with the victim, and the replacement is served
  bench.gc_busy = false;
  bench.run(500);
  bench.check(!bench.grant_open(kScrub), "scrub replacement not served once the claim ended");
  bench.check(bench.grant_open(kHost), "host granted at the reserve");
  collect(bench, victim);
  bench.quiesce();
  bench.check_dram();
  return bench.finish();
}

// BlkClose of a victim parks it on list 1,023, and a count operation brings
// it back to its own list
int test_park(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16);
  options.reserve = 2;
  BlocksBench bench("park", options, argc, argv);
  bench.format(16);
  bench.quiesce();
  const uint32_t pbn = make_listed(bench, kHost, 1024, 100);
  bench.quiesce();
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == pbn, "no victim");
  bench.push(kSrcGc, kClose, pbn);
  bench.quiesce();
  bench.check(bench.model().pbs[pbn].state == kListed && bench.model().pbs[pbn].list == 1023,
              "parked victim not on list 1023");
  victim = bench.victim(true);
  bench.check(!victim.found, "parked victim handed out again");
  bench.push(kSrcUpdate, kInvalidate, pbn, 10);
  bench.quiesce();
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == pbn, "PB not handed out again after its counts changed");
  if (victim.found) collect(bench, victim);
  bench.quiesce();
  bench.check_dram();
  return bench.finish();
}

// BlkAside makes an emptied victim an aside PB: off every list and the pool,
// left alone by count operations, BlkClose and victim requests, returned by
// BlkErased or BlkBad. GC holding one keeps the drive from full, and the
// rebuild lists an aside entry on list 0.
int test_aside(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16);
  options.reserve = 2;
  BlocksBench bench("aside", options, argc, argv);
  bench.format(16);
  bench.quiesce();
  const uint32_t first = make_listed(bench, kHost, 1024, 100);
  const uint32_t second = make_listed(bench, kHost, 1024, 200);
  bench.quiesce();

  BlocksBench::Victim victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == first, "first victim not handed out");
  bench.push(kSrcGc, kInvalidate, first, 100);
  bench.push(kSrcGc, kAside, first);
  bench.quiesce();
  bench.check(bench.model().pbs[first].state == kAsidePb, "model: victim not aside");
  bench.push(kSrcUpdate, kInvalidate, first, 1);
  bench.push(kSrcPacker, kClose, first);
  bench.push(kSrcGc, kAside, first);
  bench.quiesce();
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == second, "aside PB handed out as a victim");
  const size_t pool = bench.model().pool.size();
  bench.push(kSrcFormat, kErased, first);
  bench.quiesce();
  bench.check(bench.model().pool.size() == pool + 1, "model: erased aside PB not in the pool");
  bench.check_dram();

  // An aside PB that goes bad, and one left for the rebuild
  bench.push(kSrcGc, kInvalidate, second, 200);
  bench.push(kSrcGc, kAside, second);
  bench.quiesce();
  bench.push(kSrcFormat, kBad, second);
  const uint32_t third = make_listed(bench, kScrub, 1024, 0);
  bench.quiesce();
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == third, "third victim not handed out");
  bench.push(kSrcGc, kAside, third);
  bench.quiesce();
  bench.check_dram();

  // Drive full waits while GC holds set-aside PBs
  bench.gc_aside = true;
  bench.host_low = true;
  while (bench.model().avail(bench.kept()) + bench.gc_held > options.reserve) bench.grant(kHost);
  bench.request_grant(kHost);
  bench.run(2000);
  bench.check(bench.grant_open(kHost) && !bench.top().full_o && bench.drive_full_events == 0,
              "drive full while GC holds set-aside PBs");
  bench.gc_aside = false;
  bench.run(2000);
  bench.check(bench.drive_full_events == 1, "drive not full once GC holds none");
  bench.run_until([&] { return !bench.grant_open(kHost); }, 10000);
  bench.host_low = false;
  bench.quiesce();
  bench.check_dram();

  // With a one-PB image the pool also keeps a retry PB while GC holds
  // set-aside PBs. The hold lasts while the pool holds the image. Below it a
  // busy GC in a dry pool no longer keeps the drive from full, and an erase
  // back to the image ends the full period.
  bench.ckpt_pbs = 1;
  bench.ckpt_need = 1;
  bench.gc_aside = true;
  bench.gc_busy = true;
  bench.host_low = true;
  while (bench.model().pool.size() > 1) bench.push(kSrcFormat, kBad, *bench.model().pool.begin());
  bench.quiesce();
  bench.check_status();
  const uint64_t events = bench.drive_full_events;
  bench.request_grant(kHost);
  bench.run(2000);
  bench.check(bench.top().pool_dry_o, "pool_dry_o low with the pool at the image");
  bench.check(bench.grant_open(kHost) && !bench.top().full_o && bench.drive_full_events == events,
              "drive full with the image's PB in the pool and GC holding set-aside PBs");
  bench.push(kSrcFormat, kBad, *bench.model().pool.begin());
  bench.run(2000);
  bench.check(bench.top().full_o && bench.drive_full_events == events + 1,
              "drive not full with the pool below the image and GC waiting for a PB");
  bench.push(kSrcFormat, kErased, third);
  bench.run(2000);
  bench.check(!bench.top().full_o, "full period not ended by the image's PB coming back");
  bench.check(bench.grant_open(kHost), "host granted the image's PB");
  bench.ckpt_pbs = 0;
  bench.ckpt_need = 0;
  bench.gc_aside = false;
  bench.gc_busy = false;
  bench.run_until([&] { return !bench.grant_open(kHost); }, 10000);
  bench.host_low = false;
  bench.quiesce();
  bench.check_dram();
  return bench.finish();
}

// The fit check and GC's claim count the pool less the PBs kept for the image,
// a refusal during an image release does not make the drive full, and an
// image grant leaves GC's claim in the pool
int test_fit_image(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16);
  options.reserve = 2;
  BlocksBench bench("fit_image", options, argc, argv);
  bench.format(16);
  bench.quiesce();

  const uint32_t pbn = make_listed(bench, kHost, 8000, 4000);
  while (bench.model().pool.size() > 4) make_listed(bench, kHost, 1024, 1024);
  bench.quiesce();

  // 4,000 fits 928 + 4 * 1,024 but not 928 + 2 * 1,024 with two PBs kept
  bench.ckpt_need = 2;
  bench.gc_units = 928;
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(!victim.found, "victim handed out that fits only with the kept PBs");
  bench.check(bench.model().pbs[pbn].state == kListed, "refused victim left its list");

  // A refusal during the release leaves the drive not full, and one after it
  // makes it full
  bench.host_low = true;
  bench.ckpt_release = true;
  bench.request_grant(kHost);
  bench.run(300);
  bench.check(bench.grant_open(kHost), "host granted at the reserve with two PBs kept");
  victim = bench.victim(true);
  bench.check(!victim.found, "victim handed out that fits only with the kept PBs");
  bench.run(300);
  bench.check(!bench.top().full_o, "full_o high after a victim refused during the release");
  bench.check(bench.grant_open(kHost), "host granted from the reserve during the release");
  bench.ckpt_release = false;
  victim = bench.victim(true);
  bench.check(!victim.found, "victim handed out that fits only with the kept PBs");
  bench.run(300);
  bench.check(bench.top().full_o, "full_o low after a victim refused outside the release");
  bench.check(!bench.grant_open(kHost), "host not granted from the reserve while the drive is full");
  bench.host_low = false;
  bench.quiesce();

  // Pool 3 and avail 1: 4,000 fits 2,976 + 1,024, needs the one PB and
  // claims it. The image grant leaves the claim, and GC takes it.
  bench.gc_units = 2976;
  bench.gc_busy = true;
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == pbn, "victim that fits the PBs beyond the kept ones not handed out");
  bench.quiesce();
  bench.repl[kHost] = true;
  bench.request_grant(kHost);
  bench.run(300);
  bench.check(bench.grant_open(kHost), "host replacement granted into GC's claim");
  bench.grant(kCkptWriter);
  bench.ckpt_need--;
  bench.run(300);
  bench.check(bench.grant_open(kHost), "host replacement granted into GC's claim after an image grant");
  bench.grant(kGcStream);
  bench.run(300);
  bench.check(bench.model().avail(bench.kept()) == 0, "GC not served from its claim");
  bench.gc_busy = false;
  if (victim.found) collect(bench, victim);
  bench.quiesce();
  bench.check_dram();
  return bench.finish();
}

// The pool at exactly the kept PBs with GC holding none: one kept PB is lent
// to GC, or to the host's full-period grant while GC holds no victim, the fit
// counts it, and no second one goes out before an erase brings it back
int test_lend(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 16);
  options.reserve = 2;
  BlocksBench bench("lend", options, argc, argv);
  bench.format(16);
  bench.quiesce();

  // Lowest list: 1,100 of 2,000 live (list 563), then full PBs on list 1023
  // down to two free PBs, kept for the image and as the spare
  const uint32_t wide = make_listed(bench, kGcStream, 2000, 1100);
  std::vector<uint32_t> listed;
  while (bench.model().pool.size() > 2) listed.push_back(make_listed(bench, kGcStream, 1024, 1024));
  bench.quiesce();
  bench.ckpt_need = 1;
  bench.ckpt_pbs = 1;

  // 1,100 fits 76 + one lent PB, but not 76 alone, nor 75 + one
  bench.gc_units = 76;
  bench.ckpt_pbs = 2;
  BlocksBench::Victim victim = bench.victim(true);
  bench.check(!victim.found, "victim handed out on a lend while a checkpoint holds grants");
  bench.ckpt_pbs = 1;
  bench.gc_units = 75;
  victim = bench.victim(true);
  bench.check(!victim.found, "victim 1,100 handed out with 75 units and one lent PB");
  bench.check(bench.model().pbs[wide].state == kListed, "refused victim left its list");

  // Only GC holding nothing is lent the PB. The host, scrub, and GC asking
  // for its spare wait.
  bench.gc_held = 1;
  bench.request_grant(kHost);
  bench.request_grant(kScrub);
  bench.request_grant(kGcStream);
  bench.run(400);
  bench.check(bench.grant_open(kHost) && bench.grant_open(kScrub) && bench.grant_open(kGcStream),
              "a stream granted the kept PB while GC holds a PB");

  // Nor while GC holds set-aside PBs, which the checkpoint it asks for returns
  bench.gc_aside = true;
  bench.gc_held = 0;
  bench.run(400);
  bench.check(bench.grant_open(kGcStream) && bench.lent_grants == 0, "PB lent while GC holds set-aside PBs");
  bench.check(bench.top().pool_dry_o, "pool_dry_o low with no PB for the streams");
  bench.gc_aside = false;
  bench.run(400);
  bench.check(!bench.grant_open(kGcStream), "GC holding nothing not lent the kept PB");
  bench.check(bench.lent_grants == 1, "lent grants " + std::to_string(bench.lent_grants));
  bench.check(bench.model().pool.size() == 1 && bench.top().free_count_o == 1, "lent PB still in the pool");
  bench.check(bench.grant_open(kHost) && bench.grant_open(kScrub), "host or scrub granted the image's PB");
  bench.check_status();

  // An erase brings the pool back to the kept PB, and the fit counts it again
  bench.gc_held = 1;
  bench.gc_units = 76;
  bench.push(kSrcGc, kInvalidate, listed[0], 1024);
  bench.quiesce();
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == listed[0], "the empty PB is not the victim");
  if (victim.found) collect(bench, victim);
  bench.quiesce();
  bench.check(bench.model().pool.size() == 2, "erased victim not back at the kept PBs");
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == wide, "victim 1,100 refused with 76 units and one lent PB");
  bench.gc_busy = true;

  // The host's full period: no lend while GC holds a victim, one after it
  bench.host_low = true;
  bench.run(400);
  bench.check(bench.grant_open(kHost) && !bench.top().full_o, "drive full while GC holds a victim");
  bench.gc_busy = false;
  bench.gc_units = 0;
  bench.push(kSrcPacker, kClose, wide);
  bench.quiesce();
  victim = bench.victim(true);
  bench.check(!victim.found, "victim handed out from list 1023");
  bench.run(600);
  bench.check(bench.drive_full_events == 1, "drive_full events " + std::to_string(bench.drive_full_events));
  bench.check(!bench.grant_open(kHost) && bench.full_grants == 1 && bench.lent_grants == 2,
              "host not lent the kept PB in a full period");
  bench.check(bench.grant_open(kScrub), "scrub granted the image's PB");
  bench.host_low = false;
  bench.check_status();

  // No second lend before an erase brings the pool back to the kept PB
  bench.gc_held = 0;
  bench.request_grant(kGcStream);
  bench.run(400);
  bench.check(bench.grant_open(kGcStream), "GC granted the image's PB");
  size_t next = 1;
  while (bench.grant_open(kScrub) && next < listed.size()) {
    bench.push(kSrcUpdate, kInvalidate, listed[next], 1024);
    bench.quiesce();
    victim = bench.victim(true);
    bench.check(victim.found && victim.pbn == listed[next], "the empty PB is not the victim");
    if (victim.found) collect(bench, victim);
    bench.quiesce();
    if (next == 1) {
      bench.check(!bench.grant_open(kGcStream) && bench.lent_grants == 3,
                  "GC not lent the kept PB after the erase");
    }
    ++next;
  }
  bench.check(!bench.grant_open(kScrub), "scrub not granted once erases refilled the pool");
  bench.quiesce();

  // A two-PB image and the spare: one lend, then none until a PB joins the
  // pool, and never one of the image's
  bench.gc_held = 0;
  bench.ckpt_need = 2;
  bench.ckpt_pbs = 2;
  while (bench.model().pool.size() > 3) bench.grant(kGcStream);
  bench.quiesce();
  const uint64_t lent_before = bench.lent_grants;
  bench.grant(kGcStream);
  bench.request_grant(kGcStream);
  bench.run(400);
  bench.check(bench.lent_grants == lent_before + 1 && bench.grant_open(kGcStream),
              "a second PB lent before a PB joined the pool");
  bench.push(kSrcUpdate, kInvalidate, listed[next], 1024);
  bench.quiesce();
  victim = bench.victim(true);
  bench.check(victim.found && victim.pbn == listed[next], "the empty PB is not the victim");
  if (victim.found) collect(bench, victim);
  bench.quiesce();
  bench.check(!bench.grant_open(kGcStream) && bench.lent_grants == lent_before + 2,
              "no PB lent after an erase brought the pool back to the kept PBs");
  bench.quiesce();
  bench.flush();
  bench.check_dram();
  return bench.finish();
}

}  // namespace

// Image PBs of the checkpoint unit: granted from any free PB ahead of the
// streams, kept out of the pool and the lists, and the pool less the PBs kept
// for the next image in every stream rule
int test_image(int argc, char** argv, uint64_t seed) {
  BlocksBench::Options options = options_for(seed, 32);
  options.reserve = 4;
  options.gc_threshold = 3;
  BlocksBench bench("image", options, argc, argv);
  bench.format(32);
  bench.quiesce();
  bench.gc_held = 2;
  bench.ckpt_need = 2;

  // The host stops with the pool at the reserve plus the kept PBs
  std::vector<uint32_t> host;
  while (bench.model().avail(bench.kept()) + bench.gc_held > options.reserve) host.push_back(bench.grant(kHost));
  bench.check(bench.model().pool.size() == 4, "host stopped at " + std::to_string(bench.model().pool.size()) +
                                                  " free PBs with two kept for the image");
  bench.request_grant(kHost);
  bench.request_grant(kScrub);
  bench.run(300);
  bench.check(bench.grant_open(kHost) && bench.grant_open(kScrub), "stream granted into the kept PBs");
  bench.check_status();

  // Image grants lower the pool and the kept PBs together, so the streams
  // still wait, and go on down to an empty pool
  std::vector<uint32_t> image;
  for (int i = 0; i < 2; ++i) {
    image.push_back(bench.grant(kCkptWriter));
    bench.ckpt_need--;
    bench.run(50);
    bench.check(bench.grant_open(kHost) && bench.grant_open(kScrub), "stream granted after an image grant");
  }
  bench.check_status();
  for (int i = 0; i < 2; ++i) image.push_back(bench.grant(kCkptWriter));
  bench.check(bench.model().pool.empty(), "image grants did not reach the end of the pool");
  bench.check_status();

  // Image PBs take no count, close or victim, and no list
  for (uint32_t pbn : image) {
    bench.push(kSrcPacker, kProgrammed, pbn, 10);
    bench.push(kSrcUpdate, kCommitted, pbn, 10);
    bench.push(kSrcUpdate, kInvalidate, pbn, 5);
    bench.push(kSrcPacker, kClose, pbn);
  }
  bench.quiesce();
  const BlocksBench::Victim none = bench.victim(true);
  bench.check(!none.found, "an image PB or an empty list gave a victim");
  bench.flush();
  bench.check_dram();

  // The release: erased image PBs rejoin the pool, a failed one is retired,
  // and recovery may reopen one
  bench.push(kSrcFormat, kErased, image[0]);
  bench.push(kSrcFormat, kErased, image[1]);
  bench.push(kSrcFormat, kBad, image[2]);
  bench.quiesce();
  bench.check(bench.bad_block_events == 1, "retired image PB without one bad_block");
  bench.check(bench.model().pool.size() == 2, "erased image PBs not back in the pool");
  bench.check_status();

  // The image request goes ahead of GC's at the same time
  std::vector<unsigned> order;
  bench.on_grant = [&](unsigned stream, uint32_t) { order.push_back(stream); };
  bench.ckpt_need = 0;
  bench.request_grant(kGcStream);
  bench.request_grant(kCkptWriter);
  bench.run(400);
  bench.check(!order.empty() && order[0] == kCkptWriter, "image grant not ahead of GC");
  bench.check(order.size() == 1 && bench.grant_open(kGcStream),
              "GC holding two PBs granted a spare with one PB left to it");
  bench.on_grant = nullptr;
  bench.quiesce();

  // A rebuild keeps image PBs, and BlkRecover reopens one
  bench.flush();
  bench.invalidate_cache();
  std::vector<std::array<uint32_t, 8>> entries;
  std::array<uint64_t, kStreams> serials{};
  for (unsigned stream = 0; stream < kStreams; ++stream) serials[stream] = make_serial(stream, bench.model().serial_count[stream]);
  bench.rebuild(serials);
  bench.quiesce();
  bench.check(bench.model().pbs[image[3]].state == kImage, "image PB not kept by the rebuild");
  bench.push(kSrcFormat, Op{kRecover, image[3], 0, make_serial(kHost, bench.model().serial_count[kHost])});
  bench.quiesce();
  bench.check(bench.model().pbs[image[3]].state == kOpen, "BlkRecover did not reopen the image PB");
  bench.flush();
  bench.check_dram();
  bench.check_status();
  return bench.finish();
}

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: %s TEST [SEED]\n", argv[0]);
    return 2;
  }
  const std::string test = argv[1];
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  static const std::map<std::string, int (*)(int, char**, uint64_t)> tests = {
      {"format", test_format}, {"random", test_random}, {"moves", test_moves}, {"miss", test_miss},     {"dr7", test_dr7},
      {"dr4", test_dr4},       {"reserve", test_reserve}, {"held", test_held}, {"image", test_image}, {"full", test_full}, {"gainless", test_gainless}, {"fit", test_fit}, {"claim", test_claim}, {"park", test_park}, {"aside", test_aside}, {"fit_image", test_fit_image}, {"lend", test_lend}, {"bad", test_bad},       {"odd", test_odd},       {"claims", test_claims},     {"erase", test_erase},
      {"recycle", test_recycle}, {"reset", test_reset},   {"mem_err", test_mem_err}, {"perf", test_perf},
      {"close_bad", test_close_bad}, {"bad_counts", test_bad_counts}, {"pgs", test_pgs}, {"recover", test_recover}, {"rebuild", test_rebuild},
  };
  const auto found = tests.find(test);
  if (found == tests.end()) {
    std::fprintf(stderr, "unknown test %s\n", test.c_str());
    return 2;
  }
  try {
    return found->second(argc, argv, seed);
  } catch (const BenchAbort&) {
    std::printf("FAIL %s (aborted)\n", test.c_str());
    return 1;
  }
}
