// Space tests of the top-level testbench: reserve, drive full and bad victims
#ifndef THB_TOP_TESTS_SPACE_H
#define THB_TOP_TESTS_SPACE_H

#include "bench.h"

namespace thb::top {

int test_w4_host(const Args& args);
int test_w4_gc(const Args& args);
int test_w4_scrub(const Args& args);
int test_gc_scrub_fail(const Args& args);
int test_format_refuse(const Args& args);
int test_drive_full(const Args& args);
int test_full_same_lpn(const Args& args);
int test_full_edge(const Args& args);
int test_gc_oob_unc(const Args& args);
int test_gc_lookup_err(const Args& args);
int test_cache_wr_refuse(const Args& args);
int test_cache_wr_refuse_all(const Args& args);

}  // namespace thb::top

#endif  // THB_TOP_TESTS_SPACE_H
