// Mixed trace: descriptor space per mapped LU once scrub has settled
#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>

#include "Vthb_top.h"
#include "comp_sizes.h"
#include "sys_bench.h"
#include "tests_scrub.h"
#include "thb_regs.h"
#include "write_ref.h"

namespace thb::top {

namespace {

using Bench = sys::SysBench;
using sys::Drive;

constexpr uint32_t kTraceLbs = 64;  // +lbs=N for a shorter run
constexpr double kTargetBits = 4.0;

struct Space {
  uint64_t descriptors = 0;
  uint64_t heap_bytes = 0;  // size-class blocks of every descriptor
  uint64_t mapped = 0;
  uint64_t page_mapped = 0;  // descriptors with AM set
  std::array<uint64_t, ref::kMaxSizeClass + 1> classes{};
  double bits(uint32_t lb_count) const {
    return mapped == 0 ? 0.0
                       : static_cast<double>(heap_bytes + 4 * uint64_t{lb_count}) * 8.0 /
                             static_cast<double>(mapped);
  }
};

// Every descriptor in DRAM decoded: its block by the header's size class, its
// mapped positions from our own decode
Space measure(Bench& bench) {
  Space space;
  const std::vector<uint32_t> entries = bench.env.directory();
  for (uint32_t lbn = 0; lbn < entries.size(); ++lbn) {
    const std::vector<uint32_t> words = bench.env.descriptor_at(entries[lbn]);
    if (words.empty()) continue;
    const ref::StoredDescriptor stored = ref::read_stored(ref::vector_reader(words), lbn);
    for (const std::string& fault : stored.faults) {
      bench.fail("LB " + std::to_string(lbn) + " descriptor: " + fault);
    }
    const ref::Header& header = stored.parsed.header;
    if (header.size_class > ref::kMaxSizeClass) continue;
    ++space.descriptors;
    ++space.classes[header.size_class];
    space.heap_bytes += uint64_t{16} << header.size_class;
    space.page_mapped += header.am;
    const ref::FlatLb flat = ref::flat_of(stored.parsed.state);
    for (const ref::Location& location : flat) space.mapped += location.mapped;
  }
  return space;
}

std::string describe(const Space& space, uint32_t lb_count) {
  char text[400];
  int used = std::snprintf(text, sizeof(text),
                           "%.3f bits per mapped LU (%llu heap bytes in %llu descriptors, %llu "
                           "page-mapped, %llu mapped LUs); classes",
                           space.bits(lb_count), static_cast<unsigned long long>(space.heap_bytes),
                           static_cast<unsigned long long>(space.descriptors),
                           static_cast<unsigned long long>(space.page_mapped),
                           static_cast<unsigned long long>(space.mapped));
  for (unsigned c = 0; c <= ref::kMaxSizeClass; ++c) {
    if (space.classes[c] == 0 || used <= 0 || used >= static_cast<int>(sizeof(text))) continue;
    used += std::snprintf(text + used, sizeof(text) - static_cast<size_t>(used), " %u:%llu", c,
                          static_cast<unsigned long long>(space.classes[c]));
  }
  return text;
}

}  // namespace

// Sequential fill of 64 LBs, 25% of the LUs overwritten at random, then scrub
// until it finds no candidate. Sizes come from zstd on even LBs and lz4 on
// odd ones.
int test_mixed_trace(const Args& args) {
  Drive drive;
  drive.lb_count = static_cast<uint32_t>(sys::plusarg(args, "lbs", kTraceLbs));
  drive.pb_count = 192;
  drive.reserve = 4;
  drive.gc_threshold = 0;
  drive.batch_timeout = 400;
  drive.ts_prescale = 63;
  drive.max_cycles = 60000000;
  drive.watchdog = 200000;
  return sys::run_bench("mixed_trace", args, drive, [&args, &drive](Bench& bench) {
    ref::CompSizes sizes(args.seed);
    auto versions = std::make_shared<std::map<uint64_t, unsigned>>();
    auto size_of = [&sizes, versions](uint64_t lpn) {
      return sizes.size_by_lb(lpn, (*versions)[lpn]++);
    };
    bench.format();
    const uint64_t start = bench.now();

    // Sequential fill
    const uint64_t lus = uint64_t{drive.lb_count} * ref::kLusPerLb;
    auto next = std::make_shared<uint64_t>(0);
    bench.set_source(
        [next, size_of](Bench::Ask& ask) {
          ask.op = kWrite;
          ask.lpn = (*next)++;
          ask.size = size_of(ask.lpn);
          return true;
        },
        lus);
    bench.drain(40000000);
    const uint64_t filled = bench.now();

    // A quarter of the LUs overwritten, each once, in random order
    auto order = std::make_shared<std::vector<uint64_t>>(lus);
    for (uint64_t i = 0; i < lus; ++i) (*order)[i] = i;
    for (uint64_t i = lus - 1; i > 0; --i) {
      std::swap((*order)[i], (*order)[bench.env.random() % (i + 1)]);
    }
    order->resize(lus / 4);
    auto index = std::make_shared<size_t>(0);
    bench.set_source(
        [order, index, size_of](Bench::Ask& ask) {
          ask.op = kWrite;
          ask.lpn = (*order)[(*index)++];
          ask.size = size_of(ask.lpn);
          return true;
        },
        order->size());
    bench.drain(40000000);
    bench.settle(4000, 1000000);
    const Space written = measure(bench);
    bench.report("after the trace: " + describe(written, drive.lb_count));
    const uint64_t overwritten = bench.now();

    // Scrub until SCRUB_LBS stops growing over 16 periods with the flash quiet
    const uint32_t period = 64;
    const uint64_t period_cycles = uint64_t{period} * (drive.ts_prescale + 1);
    bench.set_scrub(period, 16, 1);
    uint32_t scrubbed = 0;
    uint64_t still = 0;
    uint64_t programs = bench.programs().size();
    while (still < 16) {
      bench.tick(period_cycles);
      const uint32_t now_scrubbed = bench.read_reg(THB_REG_SCRUB_LBS);
      const bool quiet = bench.programs().size() == programs && bench.flash.idle();
      still = (now_scrubbed == scrubbed && quiet) ? still + 1 : 0;
      scrubbed = now_scrubbed;
      programs = bench.programs().size();
      if (bench.now() - overwritten > 40000000) {
        bench.fail("scrub still finds candidates after 40,000,000 cycles");
        break;
      }
    }
    bench.set_scrub(0, 16, 1);
    bench.settle(4000, 1000000);
    const Space settled = measure(bench);
    const double bits = settled.bits(drive.lb_count);
    char text[300];
    std::snprintf(text, sizeof(text),
                  "mixed trace: %.3f bits per mapped LU after scrub (target %.1f), %u LBs "
                  "scrubbed; fill %llu cycles, overwrites %llu, scrub %llu",
                  bits, kTargetBits, scrubbed, static_cast<unsigned long long>(filled - start),
                  static_cast<unsigned long long>(overwritten - filled),
                  static_cast<unsigned long long>(bench.now() - overwritten));
    bench.report(text);
    bench.report("after scrub: " + describe(settled, drive.lb_count));
    bench.report("sizes: " + sizes.summary());
    bench.check(settled.mapped == lus, std::to_string(settled.mapped) +
                                           " mapped LUs decoded, want " + std::to_string(lus));
    bench.check(bits <= kTargetBits, "bits per mapped LU above the target");
    bench.drive.scrub_period = 0;
    bench.check_invariants(static_cast<unsigned>(lus));
  });
}

}  // namespace thb::top
