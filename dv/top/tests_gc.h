// GC tests of the top-level testbench
#ifndef THB_TOP_TESTS_GC_H
#define THB_TOP_TESTS_GC_H

#include "bench.h"

namespace thb::top {

int test_gc_race(const Args& args);
int test_gc_dr1(const Args& args);
int test_gc_dr4(const Args& args);
int test_gc_dr8(const Args& args);
int test_gc_dr9(const Args& args);
int test_gc_r2(const Args& args);
int test_gc_soak(const Args& args);

}  // namespace thb::top

#endif  // THB_TOP_TESTS_GC_H
