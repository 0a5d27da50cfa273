// Scrub tests and the mixed trace of the top-level testbench
#ifndef THB_TOP_TESTS_SCRUB_H
#define THB_TOP_TESTS_SCRUB_H

#include "bench.h"

namespace thb::top {

int test_scrub_basic(const Args& args);
int test_scrub_partial(const Args& args);
int test_scrub_race(const Args& args);
int test_scrub_gc_fence(const Args& args);
int test_scrub_fence_open(const Args& args);
int test_scrub_fence_last(const Args& args);
int test_scrub_reserve(const Args& args);
int test_soak_all(const Args& args);
int test_mixed_trace(const Args& args);

}  // namespace thb::top

#endif  // THB_TOP_TESTS_SCRUB_H
