// Checkpoint and recovery tests of the top-level testbench
#ifndef THB_TOP_TESTS_CKPT_H
#define THB_TOP_TESTS_CKPT_H

#include "bench.h"

namespace thb::top {

int test_ckpt_basic(const Args& args);
int test_ckpt_after(const Args& args);
int test_ckpt_reset_during(const Args& args);
int test_ckpt_dr5(const Args& args);
int test_ckpt_case1(const Args& args);
int test_ckpt_dr6(const Args& args);
int test_ckpt_random_reset(const Args& args);
int test_recover_none(const Args& args);
int test_ckpt_flush_error(const Args& args);
int test_ckpt_off_gc_wait(const Args& args);

}  // namespace thb::top

#endif  // THB_TOP_TESTS_CKPT_H
