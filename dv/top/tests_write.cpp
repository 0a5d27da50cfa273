// Top-level tests of the write path on a formatted drive
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vthb_top.h"
#include "bench.h"
#include "comp_sizes.h"
#include "sys_bench.h"
#include "thb_regs.h"

namespace thb::top {

namespace {

// Value of +NAME=N on the command line, or fallback
uint64_t plusarg(const Args& args, const char* name, uint64_t fallback) {
  const std::string prefix = std::string("+") + name + "=";
  for (int i = 1; i < args.argc; ++i) {
    if (std::strncmp(args.argv[i], prefix.c_str(), prefix.size()) == 0) {
      return std::strtoull(args.argv[i] + prefix.size(), nullptr, 0);
    }
  }
  return fallback;
}

Env::Options write_options(uint64_t seed) {
  Env::Options options = options_for(seed);
  options.flash_ready = 0.6;
  options.flash.cpl_valid = 0.7;
  options.flash.program_min = 20;
  options.flash.program_max = 200;
  options.flash.erase_min = 4;
  options.flash.erase_max = 40;
  options.watchdog = 60000;
  options.max_cycles = 4000000;
  return options;
}

// Every port always ready and every model at its fastest
Env::Options fast_options(uint64_t seed) {
  Env::Options options = write_options(seed);
  options.dram.ar_ready = 1.0;
  options.dram.aw_ready = 1.0;
  options.dram.w_ready = 1.0;
  options.dram.r_valid = 1.0;
  options.dram.b_valid = 1.0;
  options.dram.read_latency_min = 20;
  options.dram.read_latency_max = 20;
  options.dram.write_latency_min = 20;
  options.dram.write_latency_max = 20;
  options.flash_ready = 1.0;
  options.flash.cpl_valid = 1.0;
  return options;
}

void bring_up_drive(Env& env) {
  env.reset(8 + static_cast<unsigned>(env.random() % 8));
  env.format(true);
}

void fast_sizes(Env& env) {
  CommandEngine::Config& config = env.cmd().config();
  config.size_delay_min = 1;
  config.size_delay_max = 8;
  config.size_valid = 1.0;
}

// One wave: the writes go out together, every answer comes back, and the
// wave model applies them as one group per LB. A wave of at most 64 LUs
// whose sizes arrive within BATCH_TIMEOUT of each other is one batch.
void write_wave(Env& env, const std::vector<Request>& writes) {
  for (const Request& write : writes) env.cmd().push(write);
  env.drain(400000);
  env.apply_wave();
}

Request write_of(uint32_t lbn, unsigned p, unsigned size) {
  Request request;
  request.op = kWrite;
  request.lpn = lpn_of(lbn, p);
  request.size = size;
  return request;
}

// Positions first to first + count - 1 of an LB in waves of 64
void write_range(Env& env, uint32_t lbn, unsigned first, unsigned count, unsigned size) {
  for (unsigned start = first; start < first + count; start += 64) {
    std::vector<Request> wave;
    for (unsigned p = start; p < std::min(first + count, start + 64); ++p) {
      wave.push_back(write_of(lbn, p, size));
    }
    write_wave(env, wave);
  }
}

// Random writes and lookups over a set of LBs, some of them rewrites of a few
// hot LPNs
void random_writes(Env& env, const std::vector<uint32_t>& lbns, double write_share,
                   uint64_t count) {
  auto hot = std::make_shared<std::vector<uint64_t>>();
  for (unsigned i = 0; i < 16; ++i) {
    hot->push_back(lpn_of(lbns[env.random() % lbns.size()],
                          static_cast<unsigned>(env.random() % ref::kLusPerLb)));
  }
  env.cmd().set_source(
      [&env, lbns, write_share, hot](Request& request) {
        request.op = env.chance(write_share) ? kWrite : kLookup;
        if (env.chance(0.25)) {
          request.lpn = (*hot)[env.random() % hot->size()];
        } else {
          request.lpn = lpn_of(lbns[env.random() % lbns.size()],
                               static_cast<unsigned>(env.random() % ref::kLusPerLb));
        }
        return true;
      },
      count);
}

void heavy_backpressure(Env& env) {
  CommandEngine::Config& config = env.cmd().config();
  config.issue = 0.6;
  config.rsp_ready = 0.5;
  config.rel_valid = 0.6;
  config.release_min = 0;
  config.release_max = 60;
  config.release_same_cycle = 0.1;
  config.size_delay_min = 1;
  config.size_delay_max = 120;
  config.size_valid = 0.5;
}

std::string percent(double value) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.2f%%", 100.0 * value);
  return text;
}

}  // namespace

// ---------------------------------------------------------------------------
// Basic writes
// ---------------------------------------------------------------------------

int test_write_basic(const Args& args) {
  return run_test("write_basic", write_options(args.seed), args, [&](Env& env) {
    bring_up_drive(env);
    moderate_traffic(env);
    env.cmd().reserve(40);
    env.cmd().reserve(41);

    // Waves of scattered writes to four LBs, every size class of LU
    for (unsigned wave = 0; wave < 4; ++wave) {
      std::vector<Request> writes;
      std::set<uint64_t> seen;
      while (writes.size() < 48) {
        const uint32_t lbn = 10 + static_cast<uint32_t>(env.random() % 4);
        const unsigned p = static_cast<unsigned>(env.random() % ref::kLusPerLb);
        if (!seen.insert(lpn_of(lbn, p)).second) continue;
        writes.push_back(write_of(lbn, p, env.cmd().draw_size()));
      }
      write_wave(env, writes);
    }

    // Sizes for a free tag and for a lookup are dropped and counted
    const uint32_t bad_size = env.read_reg(THB_REG_BAD_SIZE);
    env.cmd().push_size(40, 100);
    Request lookup;
    lookup.tag = 41;
    lookup.lpn = lpn_of(10, 1);
    env.cmd().push(lookup);
    env.run_until([&] { return !env.cmd().tag_free(41); }, 1000);
    env.cmd().push_size(41, 4096);
    env.drain();
    const uint32_t dropped = env.read_reg(THB_REG_BAD_SIZE) - bad_size;
    env.check(dropped == 2, "BAD_SIZE moved by " + std::to_string(dropped) + ", want 2");
    env.check(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_REQ_ERR_MASK, "REQ_ERR not set");

    DriveCheck check;
    check.exact = true;
    env.check_drive(check);
    env.check(env.cmd().stats().writes_ok == 4 * 48, "every write committed");
  });
}

// ---------------------------------------------------------------------------
// Sequential fill: every descriptor 128 bits
// ---------------------------------------------------------------------------

int test_seq_fill(const Args& args) {
  const unsigned lbs = static_cast<unsigned>(plusarg(args, "lbs", 8));
  Env::Options options = fast_options(args.seed);
  options.drive.pb_count = static_cast<uint32_t>(plusarg(args, "pbs", lbs + 16));
  options.max_cycles = 40000000;
  return run_test("seq_fill", options, args, [&](Env& env) {
    bring_up_drive(env);
    full_speed(env);
    fast_sizes(env);
    env.cmd().config().size_in_order = true;

    // The host writes every LU of every LB in LPN order, incompressible
    auto next = std::make_shared<uint64_t>(0);
    const uint64_t total = uint64_t{lbs} * ref::kLusPerLb;
    env.cmd().set_source(
        [next](Request& request) {
          request.op = kWrite;
          request.lpn = (*next)++;
          request.size = 4096;
          return true;
        },
        total);
    const uint64_t start = env.now();
    env.drain(40000000);
    env.check(env.cmd().stats().writes_ok == total, "every write committed");
    env.note("fill of " + std::to_string(lbs) + " LBs took " + std::to_string(env.now() - start) +
             " cycles");

    // Descriptors against the wave model and the 128-bit target
    env.apply_wave();
    DriveCheck check;
    check.exact = true;
    check.max_lookups = 1024;
    env.check_drive(check);
    unsigned header_only = 0;
    uint64_t bits = 0;
    for (uint32_t lbn = 0; lbn < lbs; ++lbn) {
      const std::vector<uint32_t> words = env.coherent_descriptor(lbn);
      bits += 32 * words.size();
      header_only += words.size() == ref::kHeaderWords;
    }
    char text[200];
    std::snprintf(text, sizeof(text),
                  "sequential fill: %u of %u descriptors are 128 bits, %.1f bits per descriptor",
                  header_only, lbs, lbs ? static_cast<double>(bits) / lbs : 0.0);
    env.note(text);
    env.check(header_only == lbs, "a descriptor after the sequential fill is not 128 bits");
  });
}

// ---------------------------------------------------------------------------
// Read after write under random traffic
// ---------------------------------------------------------------------------

int test_write_raw(const Args& args) {
  Env::Options options = write_options(args.seed);
  options.dram.ar_ready = 0.5;
  options.dram.r_valid = 0.5;
  options.dram.aw_ready = 0.5;
  options.dram.w_ready = 0.5;
  options.dram.b_valid = 0.5;
  options.flash_ready = 0.4;
  options.flash.cpl_valid = 0.4;
  options.drive.batch_timeout = 40 + args.seed % 200;
  return run_test("write_raw", options, args, [&](Env& env) {
    bring_up_drive(env);
    heavy_backpressure(env);
    const std::vector<uint32_t> lbns{0, 1, 7, 100, 2047, 4095};
    random_writes(env, lbns, 0.5, 1200);
    env.drain(1000000);
    env.check(env.cmd().stats().writes_ok > 300, "too few writes committed");
    env.check_drive(DriveCheck{});
  });
}

// ---------------------------------------------------------------------------
// Corner cases
// ---------------------------------------------------------------------------

int test_write_straddle(const Args& args) {
  return run_test("write_straddle", write_options(args.seed), args, [&](Env& env) {
    bring_up_drive(env);
    moderate_traffic(env);

    // LB 20 takes units 0 to 999, so LB 21 starts at unit 1000 and wraps
    write_range(env, 20, 0, 1000, 4096);
    write_range(env, 21, 0, 1024, 4096);
    const std::optional<ref::LbState>& state = env.predicted(21);
    const bool straddles = state && state->am.all_ones() && ref::unit_of(state->bp0) == 1000 &&
                           state->bp1 != ref::kPuaNull && ref::unit_of(state->bp1) == 0;
    env.check(straddles, "LB 21 was not placed from unit 1000 across two PBs");
    if (straddles) {
      env.check(env.current(lpn_of(21, 24)).pua == state->bp1, "p 24 is not unit 0 of bp1");
    }
    for (unsigned p : {0u, 23u, 24u, 25u, 1023u}) push_lookup(env, 21, p);
    DriveCheck check;
    check.exact = true;
    env.check_drive(check);
  });
}

int test_write_runs256(const Args& args) {
  return run_test("write_runs256", write_options(args.seed), args, [&](Env& env) {
    bring_up_drive(env);
    moderate_traffic(env);
    write_range(env, 30, 0, 1024, 4096);
    write_range(env, 30, 256, 256, 4096);
    write_range(env, 30, 768, 256, 4096);
    const std::optional<ref::LbState>& state = env.predicted(30);
    bool runs = false;
    if (state) {
      const ref::MapCode am = ref::encode_map(state->am);
      runs = am.width == 7 && am.words.size() == 2 && am.words[0] == 0xf7fffdff;
    }
    env.check(runs, "am of LB 30 is not four runs of 256 coded at width 7");
    DriveCheck check;
    check.exact = true;
    env.check_drive(check);
  });
}

int test_write_plain_cm0(const Args& args) {
  return run_test("write_plain_cm0", write_options(args.seed), args, [&](Env& env) {
    bring_up_drive(env);
    moderate_traffic(env);
    write_range(env, 40, 0, 1024, 2048);
    const std::optional<ref::LbState>& state = env.predicted(40);
    bool plain = false;
    if (state) {
      const std::vector<uint32_t> words = ref::encode(*state);
      const ref::Parsed parsed = ref::parse_descriptor(ref::vector_reader(words));
      plain = state->am.all_ones() && parsed.stored[ref::kMapCm0] &&
              parsed.width[ref::kMapCm0] == 0 && state->cm0.count() == 512;
    }
    env.check(plain, "LB 40 did not end in block form with two LUs a PU and cm0 plain");
    DriveCheck check;
    check.exact = true;
    env.check_drive(check);
  });
}

int test_write_outgrow(const Args& args) {
  return run_test("write_outgrow", write_options(args.seed), args, [&](Env& env) {
    bring_up_drive(env);
    moderate_traffic(env);
    write_range(env, 50, 0, 1024, 4096);
    const unsigned before = static_cast<unsigned>(env.coherent_descriptor(50).size());

    // Overwrites with lookups of the same LB and LPNs queued behind them
    auto written = std::make_shared<std::vector<unsigned>>();
    env.cmd().set_source(
        [&env, written](Request& request) {
          const bool write = env.chance(0.5);
          request.op = write ? kWrite : kLookup;
          unsigned p = static_cast<unsigned>(env.random() % ref::kLusPerLb);
          if (!write && !written->empty() && env.chance(0.6)) {
            p = (*written)[env.random() % written->size()];
          }
          if (write) {
            request.size = 64 + static_cast<unsigned>(env.random() % 1500);
            written->push_back(p);
          }
          request.lpn = lpn_of(50, p);
          return true;
        },
        600);
    env.drain(1000000);
    const unsigned after = static_cast<unsigned>(env.coherent_descriptor(50).size());
    env.note("LB 50 grew from " + std::to_string(before) + " to " + std::to_string(after) +
             " words");
    env.check(before == ref::kHeaderWords && after > 64,
              "LB 50 did not grow from 128 bits through several size classes");
    env.check_drive(DriveCheck{});
  });
}

// ---------------------------------------------------------------------------
// Errors under traffic
// ---------------------------------------------------------------------------

int test_write_heap_full(const Args& args) {
  Env::Options options = write_options(args.seed);
  options.regions.heap_size = 16384;
  return run_test("write_heap_full", options, args, [&](Env& env) {
    bring_up_drive(env);
    moderate_traffic(env);
    env.allow_write_errors(1u << kRspErrHeap);
    std::vector<uint32_t> lbns;
    for (uint32_t lbn = 0; lbn < 32; ++lbn) lbns.push_back(lbn * 3);
    random_writes(env, lbns, 0.7, 1500);
    env.drain(1000000);

    const uint64_t refused = env.cmd().stats().status[kRspErrHeap];
    const uint32_t exhausted = env.read_reg(THB_REG_HEAP_EXHAUSTED);
    env.note(std::to_string(refused) + " writes answered RspErrHeap, HEAP_EXHAUSTED " +
             std::to_string(exhausted));
    env.note(std::to_string(env.cmd().stats().writes_ok) + " writes committed, " +
             std::to_string(env.kept_mappings()) + " LPNs kept a mapping through a refusal");
    env.check(refused > 0, "the heap never ran out");
    env.check(env.cmd().stats().writes_ok > 0, "no write committed before the heap ran out");
    env.check(env.kept_mappings() > 0, "no committed LPN met a refused write");
    env.check(exhausted > 0 && exhausted <= refused, "HEAP_EXHAUSTED does not follow the refusals");
    env.check(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_HEAP_ERR_MASK, "HEAP_ERR not set");
    env.check_drive(DriveCheck{});
  });
}

// Pushes the line of addr out of the cache, writing it back if it is dirty:
// lookups of unwritten LBs whose directory lines map to the same set fill
// every way of it
bool evict_line(Env& env, uint64_t addr, const std::set<uint32_t>& written) {
  const uint64_t dir_line = env.regions().dir_base >> 6;
  const uint64_t first = ((addr >> 6) - dir_line) & 511;
  for (unsigned round = 0; round < 4; ++round) {
    for (uint64_t index = first; 16 * index < env.regions().lb_count; index += 512) {
      const uint32_t lbn = static_cast<uint32_t>(16 * index);
      if (written.count(lbn) == 0) push_lookup(env, lbn, 0);
    }
    env.drain();
    env.tick(200);
    uint32_t words[16];
    if (!env.cache_line(addr & ~uint64_t{63}, words)) return true;
  }
  return false;
}

int test_write_mem_errors(const Args& args) {
  Env::Options options = write_options(args.seed);
  options.regions.lb_count = 16 * 512 * 16;
  return run_test("write_mem_errors", options, args, [&](Env& env) {
    bring_up_drive(env);
    moderate_traffic(env);
    const std::vector<uint32_t> lbns{60, 61, 62, 63, 64, 65, 66, 67, 100};
    const std::set<uint32_t> written(lbns.begin(), lbns.end());
    for (uint32_t lbn : lbns) {
      std::vector<Request> writes;
      for (unsigned i = 0; i < 24; ++i) {
        writes.push_back(write_of(lbn, 40 * i + static_cast<unsigned>(env.random() % 40), 0));
      }
      write_wave(env, writes);
    }

    // Descriptor lines of LBs 60 to 63 and the directory line of LB 100 are
    // written back and evicted. Three of them are then answered with AXI
    // errors from DRAM, and two are read again, clean, and made
    // uncorrectable in the cache, so that no dirty data is lost.
    const uint32_t dirty_before = env.read_reg(THB_REG_DIRTY_LOSS);
    unsigned injected = 0;
    for (unsigned i = 0; i < 5; ++i) {
      uint64_t addr = env.regions().dir_base + 4 * uint64_t{lbns[8]};
      if (i < 4) env.coherent_descriptor(lbns[i], &addr);
      const uint64_t line = addr & ~uint64_t{63};
      if (!evict_line(env, line, written)) {
        env.fail("could not evict line " + std::to_string(line) + " from the cache");
        continue;
      }
      env.run_until([&] { return env.dram().idle(); }, 10000);
      if (i % 2 == 0) {
        env.inject_line_error(line, i % 4 ? AxiDram::kSlvErr : AxiDram::kDecErr);
        ++injected;
      } else {
        push_lookup(env, lbns[i], 0);
        env.drain();
        const bool flipped = env.flip_cache_bit(line, 3) && env.flip_cache_bit(line, 200);
        env.check(flipped, "line read again is not resident");
        injected += flipped;
      }
    }
    env.note(std::to_string(injected) + " lines with errors");
    env.allow_write_errors(1u << kRspErrMem);
    env.allow_lookup_errors(1u << kRspErrMem);
    random_writes(env, lbns, 0.6, 400);
    env.drain(1000000);
    const uint64_t failed = env.cmd().stats().write_errors;
    env.note(std::to_string(failed) + " writes and " +
             std::to_string(env.cmd().stats().status[kRspErrMem] - failed) +
             " lookups answered RspErrMem");
    env.check(failed > 0, "no write met the memory errors");
    env.check(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_MEM_ERR_MASK, "MEM_ERR not set");
    env.check(env.read_reg(THB_REG_DIRTY_LOSS) == dirty_before, "a clean line counted as lost");

    // Errors gone, every LB writable again
    env.clear_line_errors();
    env.allow_write_errors(0);
    env.allow_lookup_errors(0);
    for (uint32_t lbn : lbns) {
      for (unsigned i = 0; i < 4; ++i) {
        env.cmd().push(write_of(lbn, static_cast<unsigned>(env.random() % 1024), 0));
      }
    }
    env.drain(400000);
    env.check_drive(DriveCheck{});
  });
}

int test_write_flash_fail(const Args& args) {
  Env::Options options = write_options(args.seed);
  options.flash.program_fail = 0.02;
  return run_test("write_flash_fail", options, args, [&](Env& env) {
    env.reset(8);
    const std::set<uint64_t> erase_failures{3, 17, 40};
    for (uint64_t pb : erase_failures) env.flash().fail_erase_of(pb);
    env.format(true);
    moderate_traffic(env);
    random_writes(env, {0, 5, 9, 300}, 0.6, 1500);
    env.drain(1000000);

    // A completion nobody asked for
    const uint32_t unknown = env.read_reg(THB_REG_UNKNOWN_CPL);
    env.flash().send_unknown_completion();
    env.run_until([&] { return env.flash().stats().unknown_sent == 1; }, 2000);
    env.tick(8);
    env.check(env.read_reg(THB_REG_UNKNOWN_CPL) == unknown + 1, "UNKNOWN_CPL did not count");

    const std::set<uint64_t> bad = env.flash().bad_pbs();
    std::set<uint64_t> failed_pbs = bad;
    for (const auto& [pbn, block] : env.flash().pbs()) {
      for (const auto& [index, unit] : block.units) {
        if (unit.state == FlashModel::UnitState::kFailed) failed_pbs.insert(pbn);
      }
    }
    const uint64_t failures =
        env.flash().stats().program_fails + env.flash().stats().erase_fails;
    const uint32_t bad_blocks = env.read_reg(THB_REG_BAD_BLOCKS);
    env.note(std::to_string(env.flash().stats().program_fails) + " program and " +
             std::to_string(env.flash().stats().erase_fails) + " erase failures on " +
             std::to_string(failed_pbs.size()) + " PBs, BAD_BLOCKS " +
             std::to_string(bad_blocks));
    env.check(env.flash().stats().program_fails > 0, "no program failed");
    env.check(bad_blocks >= failed_pbs.size() && bad_blocks <= failures,
              "BAD_BLOCKS does not follow the failed PBs");
    env.check(env.read_reg(THB_REG_IRQ_STATUS) & THB_IRQ_FLASH_ERR_MASK, "FLASH_ERR not set");
    env.check_drive(DriveCheck{});
  });
}

// The host fills the pool to the reserve with new LPNs, so GC has nothing to
// gain: the drive is full, the host takes one PB from the reserve, and from
// then on writes are refused until a format
int test_write_reserve(const Args& args) {
  sys::Drive drive;
  drive.lb_count = 8;
  drive.pb_count = 8;
  drive.reserve = 4;
  drive.gc_threshold = drive.reserve + 1;
  drive.watchdog = 300000;
  drive.max_cycles = 6000000;
  return sys::run_bench("write_reserve", args, drive, [](sys::SysBench& bench) {
    const uint32_t reserve = bench.drive.reserve;
    bench.write_errors.insert(kRspErrFull);
    bench.traffic.size_delay_max = 8;
    bench.format();

    // Only DRIVE_FULL drives irq_o, so its rise dates the full event
    bench.write_reg(THB_REG_IRQ_ENABLE, THB_IRQ_DRIVE_FULL_MASK);

    // New LPNs in order, with a lookup of a random earlier one now and then
    auto next = std::make_shared<uint64_t>(0);
    const uint64_t lpns = uint64_t{bench.drive.lb_count} * ref::kLusPerLb;
    sys::SysBench* host = &bench;
    bench.set_source(
        [next, host](sys::SysBench::Ask& ask) {
          if (*next > 256 && host->env.chance(0.02)) {
            ask.op = kLookup;
            ask.lpn = host->env.random() % *next;
            return true;
          }
          ask.op = kWrite;
          ask.lpn = (*next)++;
          ask.size = 4096;
          return true;
        },
        lpns);
    bench.run_until([&] { return bench.irq() || bench.host_idle(); }, 4000000);
    const uint64_t full_at = bench.now();
    bench.check(bench.irq(), "no DRIVE_FULL interrupt after " + std::to_string(*next) +
                                 " new LPNs on " + std::to_string(bench.drive.pb_count) + " PBs");
    if (!bench.irq()) return;

    // The host's PB from the reserve takes the writes in flight and those
    // that follow, until fewer than 128 of its units are left. The status is
    // sampled, because it can be set for a few cycles only before that grant.
    bool status_seen = false;
    bench.run_until(
        [&] {
          if (bench.now() % 64 == 0) {
            status_seen = status_seen ||
                          (bench.read_reg(THB_REG_STATUS) & THB_STATUS_DRIVE_FULL_MASK) != 0;
          }
          return bench.refusals().size() >= 2 * kTags || bench.host_idle();
        },
        3000000);
    bench.check(bench.refusals().size() >= 2 * kTags,
                "only " + std::to_string(bench.refusals().size()) +
                    " writes refused after the pool reached the reserve");
    bench.set_source(nullptr, 0);
    bench.drain(2000000);
    const uint32_t status = bench.read_reg(THB_REG_STATUS);
    status_seen = status_seen || (status & THB_STATUS_DRIVE_FULL_MASK) != 0;
    bench.check(status_seen, "STATUS.DRIVE_FULL never read 1");
    bench.check(status & THB_STATUS_DRIVE_FULL_MASK, "STATUS.DRIVE_FULL low once the PB from "
                                                     "the reserve is used up");
    bench.check((status & THB_STATUS_GC_BUSY_MASK) == 0, "GC busy on a drive of live LUs");

    // Writes taken after the interrupt fill the PB from the reserve up to its
    // last 128 units, less the at most 64 writes in flight at the full event
    uint64_t after = 0;
    for (uint64_t lpn : bench.written()) after += bench.accepted_after(lpn, full_at) != 0;
    bench.check(after >= 1024 - 128 - kTags && after < 1024 + 128,
                std::to_string(after) + " writes taken after the DRIVE_FULL interrupt were "
                "answered RspOk, want one PB from the reserve less 128 units");

    // The drive stays full: new LPNs and overwrites alike are refused, lookups
    // are served, and nothing is erased
    const uint32_t free_pbs = bench.read_reg(THB_REG_FREE_PBS);
    bench.check(free_pbs < reserve, "FREE_PBS " + std::to_string(free_pbs) +
                                        " with the PB from the reserve taken, want below " +
                                        std::to_string(reserve));
    bench.check(*next + kTags <= lpns, "no new LPN left for the writes to a full drive");
    const uint64_t ok_before = bench.writes_ok();
    const size_t refused_before = bench.refusals().size();
    const uint64_t lookups_before = bench.lookups_done();
    for (unsigned i = 0; i < kTags; ++i) {
      bench.write(*next + i, 4096);
      bench.write(lpn_of(0, i * 7), 4096);
      if (i % 2 == 0) bench.lookup(bench.env.random() % *next);
    }
    bench.drain(400000);
    bench.tick(100000);
    bench.check(bench.writes_ok() == ok_before,
                std::to_string(bench.writes_ok() - ok_before) + " writes taken on a full drive");
    bench.check(bench.refusals().size() == refused_before + 2 * kTags,
                "not every write to a full drive was refused");
    bench.check(bench.lookups_done() == lookups_before + kTags / 2,
                "lookups were not served on a full drive");
    bench.check(bench.read_reg(THB_REG_STATUS) & THB_STATUS_DRIVE_FULL_MASK,
                "STATUS.DRIVE_FULL fell on a drive of live LUs");
    bench.check(bench.read_reg(THB_REG_FREE_PBS) == free_pbs, "FREE_PBS moved on a full drive");
    bench.check(bench.flash.take_erase_log().empty(), "a PB was erased on a drive of live LUs");

    // Refusals: RspErrFull within 16 cycles, never for a write taken before the
    // drive was full. The event reaches irq_o two cycles after the status can
    // refuse, and a write sees the status of the cycle before its transfer.
    unsigned reported = 0;
    for (const sys::SysBench::Refusal& refusal : bench.refusals()) {
      std::string fault;
      if (refusal.status != kRspErrFull) {
        fault = "refused with " + std::string(rsp_name(refusal.status));
      } else if (refusal.answered - refusal.accepted > 16) {
        fault = "refused " + std::to_string(refusal.answered - refusal.accepted) +
                " cycles after its request";
      } else if (refusal.accepted + 3 < full_at) {
        fault = "taken at cycle " + std::to_string(refusal.accepted) +
                " and refused, before the DRIVE_FULL interrupt at " + std::to_string(full_at);
      }
      if (!fault.empty() && reported++ < 4) {
        bench.fail("write to " + sys::lpn_text(refusal.lpn) + " " + fault);
      }
    }

    // No victim with every LU live
    unsigned gainless = 0;
    for (const auto& [pb, victim] : bench.victims()) {
      if (victim.reads != 0 && victim.live_lus == victim.lus && gainless++ < 4) {
        bench.fail("GC took PB " + std::to_string(pb) + " with all " +
                   std::to_string(victim.lus) + " LUs live");
      }
    }

    // Registers of the full period
    const uint32_t irqs = bench.read_reg(THB_REG_IRQ_STATUS);
    bench.check(irqs & THB_IRQ_RESERVE_MASK, "RESERVE interrupt not set");
    bench.check(irqs & THB_IRQ_REQ_ERR_MASK, "REQ_ERR not set by the refusals");
    bench.check(bench.read_reg(THB_REG_RESERVE_STALLS) >= 1, "RESERVE_STALLS did not count");
    const uint32_t fulls = bench.read_reg(THB_REG_DRIVE_FULLS);
    bench.check(fulls == 1, "DRIVE_FULLS " + std::to_string(fulls) + ", want 1 full period");
    const uint32_t errors = bench.read_reg(THB_REG_ERR_RSP);
    bench.check(errors == bench.refusals().size(),
                "ERR_RSP " + std::to_string(errors) + ", " +
                    std::to_string(bench.refusals().size()) + " writes refused");
    bench.report("drive full at cycle " + std::to_string(full_at) + " after " +
                 std::to_string(ok_before) + " writes, " + std::to_string(after) +
                 " of them taken since, " + std::to_string(bench.refusals().size()) +
                 " refused, FREE_PBS " + std::to_string(free_pbs));
    bench.check_invariants(2 * static_cast<unsigned>(lpns));

    // Only a format frees the drive, on a block fresh from reset
    bench.forget_drive();
    bench.reset(4 + bench.env.random() % 8);
    bench.format();
    const uint64_t ok_formatted = bench.writes_ok();
    for (uint64_t lpn = 0; lpn < 2 * ref::kLusPerLb; ++lpn) bench.write(lpn, 4096);
    bench.drain(2000000);
    bench.check(bench.writes_ok() == ok_formatted + 2 * ref::kLusPerLb,
                "writes refused after the format");
    bench.check(bench.refusals().size() == refused_before + 2 * kTags,
                "a write refused after the format");
    bench.check_invariants();
  });
}

int test_write_reset(const Args& args) {
  return run_test("write_reset", write_options(args.seed), args, [&](Env& env) {
    bring_up_drive(env);
    moderate_traffic(env);
    const std::vector<uint32_t> lbns{0, 3, 12, 77};
    for (unsigned round = 0; round < 2; ++round) {
      random_writes(env, lbns, 0.6, 0);
      env.tick(1500 + env.random() % 3000);
      env.cmd().set_source(nullptr);
      env.note("reset at cycle " + std::to_string(env.now()) + " with " +
               std::to_string(env.cmd().outstanding()) + " requests and " +
               std::to_string(env.flash().outstanding()) + " flash commands open");
      env.reset(1 + static_cast<unsigned>(env.random() % 10));

      // The flash keeps what it programmed; the block must format again. A
      // write is offered from the first cycle after reset on.
      env.cmd().config().issue = 1.0;
      env.cmd().push(write_of(lbns[0], 1, 0));
      env.tick(20);
      env.check(env.cmd().stats().accepted == 0, "request accepted before CTRL.ENABLE");
      env.format(true);
      env.drain(100000);
      env.check(env.cmd().stats().accepted == 1, "write not accepted after the format");
      moderate_traffic(env);
    }
    random_writes(env, lbns, 0.6, 600);
    env.drain(1000000);
    env.check_drive(DriveCheck{});
  });
}

// ---------------------------------------------------------------------------
// Clock enables at 5% of the saturated mixed load
// ---------------------------------------------------------------------------

int test_power_mix(const Args& args) {
  const unsigned lbs = static_cast<unsigned>(plusarg(args, "lbs", 4));
  const uint64_t span = uint64_t{lbs} * ref::kLusPerLb;
  Env::Options options = fast_options(args.seed);
  options.drive.pb_count = 16 + lbs;
  options.max_cycles = 4000000 + span * 400;
  return run_test("power_mix", options, args, [&](Env& env) {
    bring_up_drive(env);
    full_speed(env);
    fast_sizes(env);

    // Sizes from zstd and lz4 as in the mixed trace, new data on every rewrite
    ref::CompSizes sizes(args.seed);
    std::vector<unsigned> versions(span, 0);
    auto size_of = [&sizes, &versions](uint64_t lpn) {
      return sizes.size_by_lb(lpn, versions[lpn]++);
    };

    // Sequential fill
    env.cmd().config().size_in_order = true;
    auto next = std::make_shared<uint64_t>(0);
    env.cmd().set_source(
        [next, &size_of](Request& request) {
          request.op = kWrite;
          request.lpn = (*next)++;
          request.size = size_of(request.lpn);
          return true;
        },
        span);
    env.drain(4000000);
    env.cmd().config().size_in_order = false;

    // A quarter of the LUs overwritten, each once, in random order
    auto order = std::make_shared<std::vector<uint64_t>>(span);
    for (uint64_t i = 0; i < span; ++i) (*order)[i] = i;
    for (uint64_t i = span - 1; i > 0; --i) std::swap((*order)[i], (*order)[env.random() % (i + 1)]);
    order->resize(span / 4);
    auto index = std::make_shared<size_t>(0);
    env.cmd().set_source(
        [order, index, &size_of](Request& request) {
          request.op = kWrite;
          request.lpn = (*order)[(*index)++];
          request.size = size_of(request.lpn);
          return true;
        },
        order->size());
    env.drain(options.max_cycles);
    env.note("after the trace's overwrites at cycle " + std::to_string(env.now()));

    // Lookups and overwrites in turn at random LPNs of the trace
    auto turn = std::make_shared<uint64_t>(0);
    auto mix = [&env, &size_of, span, turn](Request& request) {
      request.op = ((*turn)++ & 1) ? kWrite : kLookup;
      request.lpn = env.random() % span;
      if (request.op == kWrite) request.size = size_of(request.lpn);
      return true;
    };

    // Saturated rate, every channel always ready
    const uint64_t saturated_count = 1000;
    open_window(env);
    env.cmd().set_source(mix, saturated_count);
    env.drain(1000000);
    const double saturated = steady_rate(env.cmd().stats(), 150);

    // Offered at 5% of it, at cycles drawn uniformly over the window
    const uint64_t window = 100000;
    const uint64_t count = static_cast<uint64_t>(0.05 * window / saturated + 0.5);
    open_window(env);
    auto arrivals = std::make_shared<std::vector<uint64_t>>();
    for (uint64_t i = 0; i < count; ++i) arrivals->push_back(env.now() + env.random() % window);
    std::sort(arrivals->begin(), arrivals->end());
    auto position = std::make_shared<size_t>(0);
    env.cmd().set_source(
        [&env, arrivals, position, mix](Request& request) {
          if (*position >= arrivals->size() || (*arrivals)[*position] > env.now()) return false;
          ++*position;
          return mix(request);
        },
        count);
    env.tick(window);
    env.drain();

    const uint32_t cycles = env.read_reg(THB_REG_CYCLES);
    std::vector<uint32_t> active;
    for (unsigned unit = 0; unit < THB_NUM_ACTIVE; ++unit) {
      active.push_back(env.read_reg(THB_REG_ACTIVE(unit)));
    }
    const CommandEngine::Stats& stats = env.cmd().stats();
    const double load = static_cast<double>(stats.accepted) * saturated / cycles;
    char text[240];
    std::snprintf(text, sizeof(text),
                  "saturated rate %.2f cycles per request (lookups and overwrites in turn), %llu "
                  "requests at random cycles over %u cycles, %.2f%% of the saturated rate",
                  saturated, static_cast<unsigned long long>(stats.accepted), cycles,
                  100.0 * load);
    env.note(text);
    env.check(stats.responses == count, "every request answered at 5% load");
    env.check(load > 0.045 && load < 0.055, "offered load strayed from 5%");
    const char* names[THB_NUM_ACTIVE] = {"front end", "lookup", "cache", "AXI master",
                                         "update", "heap", "packer", "block table",
                                         "GC", "scrub", "checkpoint", "flash"};
    std::string line = "clock enable high:";
    for (unsigned unit = 0; unit < THB_NUM_ACTIVE; ++unit) {
      const double duty = static_cast<double>(active[unit]) / cycles;
      line += std::string(" ") + names[unit] + " " + percent(duty) + (unit + 1 < THB_NUM_ACTIVE ? "," : "");
      env.check(duty <= 0.10, std::string(names[unit]) +
                                  ": clock enable high on more than 10% of cycles at 5% load");
    }
    env.note(line);
    DriveCheck check;
    check.max_lookups = 1024;
    env.check_drive(check);
  });
}

// ---------------------------------------------------------------------------
// Clock enables at 5% load, the acceptance measurement
// ---------------------------------------------------------------------------

int test_power_steady(const Args& args) {
  const unsigned lbs = static_cast<unsigned>(plusarg(args, "lbs", 4));
  const uint64_t span = uint64_t{lbs} * ref::kLusPerLb;
  Env::Options options = fast_options(args.seed);
  options.regions.lb_count = lbs;
  options.drive.pb_count = static_cast<uint32_t>(plusarg(args, "pbs", 16));
  options.drive.reserve = 2;
  options.drive.batch_timeout = 256;
  options.drive.gc_threshold = 0;
  options.drive.ts_prescale = 0;
  options.max_cycles = 4000000 + span * 400;
  return run_test("power_steady", options, args, [&](Env& env) {
    bring_up_drive(env);
    full_speed(env);
    fast_sizes(env);

    // A tenth of the LUs incompressible, the rest 500 to 2,800 bytes
    auto size_of = [&env]() -> unsigned {
      if (env.random() % 10 == 0) return 4096;
      return 500 + static_cast<unsigned>(env.random() % 2301);
    };

    // The LBs in LPN order, sizes in request order
    env.cmd().config().size_in_order = true;
    auto next = std::make_shared<uint64_t>(0);
    env.cmd().set_source(
        [next, &size_of](Request& request) {
          request.op = kWrite;
          request.lpn = (*next)++;
          request.size = size_of();
          return true;
        },
        span);
    env.drain(options.max_cycles);
    env.check(env.cmd().stats().writes_ok == span, "the sequential fill did not commit");
    env.cmd().config().size_in_order = false;

    // 1,024 writes at random LPNs
    const uint64_t rewrites = 1024;
    env.cmd().stats() = CommandEngine::Stats{};
    env.cmd().set_source(
        [&env, span, &size_of](Request& request) {
          request.op = kWrite;
          request.lpn = env.random() % span;
          request.size = size_of();
          return true;
        },
        rewrites);
    env.drain(options.max_cycles);
    env.check(env.cmd().stats().writes_ok == rewrites, "not every random write committed");
    env.note("fill and random writes done at cycle " + std::to_string(env.now()));

    // Lookups and overwrites in turn at random LPNs
    auto turn = std::make_shared<uint64_t>(0);
    auto mix = [&env, &size_of, span, turn](Request& request) {
      request.op = ((*turn)++ & 1) ? kWrite : kLookup;
      request.lpn = env.random() % span;
      if (request.op == kWrite) request.size = size_of();
      return true;
    };

    // Saturated rate: 400 requests back to back
    const uint64_t saturated_count = 400;
    const unsigned edge = 50;
    open_window(env);
    const uint64_t saturated_start = env.now();
    env.cmd().set_source(mix, saturated_count);
    env.drain(1000000);
    const CommandEngine::Stats saturated_stats = env.cmd().stats();
    env.check(saturated_stats.responses == saturated_count,
              "not every request answered at the saturated rate");
    const double saturated = steady_rate(saturated_stats, edge);
    const double overall =
        static_cast<double>(saturated_stats.last_response - saturated_start) / saturated_count;

    // One request every N cycles, N twenty times the saturated cycles per request
    const uint64_t period = static_cast<uint64_t>(20.0 * saturated + 0.5);
    const uint64_t count = 100;
    open_window(env);
    auto due = std::make_shared<uint64_t>(env.now());
    env.cmd().set_source(
        [&env, due, period, mix](Request& request) {
          if (env.now() < *due) return false;
          *due += period;
          return mix(request);
        },
        count);
    env.run_until([&] { return env.cmd().stats().accepted == count; }, count * period * 2);
    env.drain(1000000);

    // The counters as software reads them, CYCLES first so that no duty is understated
    const CommandEngine::Stats& stats = env.cmd().stats();
    env.check(stats.accepted == count && stats.responses == count,
              "not every request answered at 5% load");
    const uint32_t cycles = env.read_reg(THB_REG_CYCLES);
    std::vector<uint32_t> active;
    for (unsigned unit = 0; unit < THB_NUM_ACTIVE; ++unit) {
      active.push_back(env.read_reg(THB_REG_ACTIVE(unit)));
    }
    char text[320];
    std::snprintf(text, sizeof(text),
                  "%u LBs: saturated rate %.2f cycles per request (%.2f over all %llu), %llu "
                  "requests one every %llu cycles, window %u cycles",
                  lbs, saturated, overall, static_cast<unsigned long long>(saturated_count),
                  static_cast<unsigned long long>(stats.accepted),
                  static_cast<unsigned long long>(period), cycles);
    env.note(text);
    const char* names[THB_NUM_ACTIVE] = {"front end", "lookup", "cache", "AXI master",
                                         "update", "heap", "packer", "block table",
                                         "GC", "scrub", "checkpoint", "flash"};
    std::string line = "clock enable high:";
    std::string over;
    for (unsigned unit = 0; unit < THB_NUM_ACTIVE; ++unit) {
      const double duty = static_cast<double>(active[unit]) / std::max(1u, cycles);
      line += std::string(" ") + names[unit] + " " + percent(duty) +
              (unit + 1 < THB_NUM_ACTIVE ? "," : "");
      if (duty > 0.10) {
        over += std::string(over.empty() ? "" : ", ") + names[unit] + " " + percent(duty);
      }
    }
    env.note(line);
    env.check(over.empty(), "clock enable high on more than 10% of cycles at 5% load: " + over);

    DriveCheck check;
    check.max_lookups = 1024;
    env.check_drive(check);
  });
}

}  // namespace thb::top
