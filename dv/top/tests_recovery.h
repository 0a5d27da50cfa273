// Recovery tests of the top-level testbench
#ifndef THB_TOP_TESTS_RECOVERY_H
#define THB_TOP_TESTS_RECOVERY_H

#include "bench.h"

namespace thb::top {

int test_ckpt_retry_order(const Args& args);
int test_recover_w3_gap(const Args& args);
int test_recover_ckpt_fail(const Args& args);
int test_recover_w3_unc(const Args& args);
int test_recover_w3_unc0(const Args& args);
int test_recover_w2_wrap(const Args& args);
int test_ckpt_w1_erase(const Args& args);
int test_ckpt_w1_program(const Args& args);
int test_ckpt_w1_flush(const Args& args);
int test_ckpt_w1_size(const Args& args);
int test_recover_w5_record(const Args& args);
int test_recover_w5_both(const Args& args);
int test_recover_err_write(const Args& args);
int test_recover_gc_heap(const Args& args);
int test_recover_gc_heap_sized(const Args& args);
int test_recover_err_open(const Args& args);
int test_recover_unc_count(const Args& args);
int test_recover_heap_lists(const Args& args);
int test_heap_refill_err(const Args& args);
int test_heap_write_err(const Args& args);
int test_soak_recover(const Args& args);

}  // namespace thb::top

#endif  // THB_TOP_TESTS_RECOVERY_H
