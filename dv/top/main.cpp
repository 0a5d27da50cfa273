// Top-level tests: test table and entry point
#include <cstdio>
#include <cstdlib>
#include <string>

#include "bench.h"
#include "tests_scrub.h"
#include "tests_ckpt.h"
#include "tests_recovery.h"
#include "tests_space.h"

using namespace thb::top;

namespace thb::top {
int test_anchor_log(const Args& args);
int test_anchor_image_fail(const Args& args);
int test_anchor_erase_fail(const Args& args);
int test_anchor_unc(const Args& args);
int test_anchor_suspect(const Args& args);
int test_anchor_gc_barred(const Args& args);
int test_anchor_aside_batch(const Args& args);
int test_anchor_aside_small(const Args& args);
int test_anchor_space_rule(const Args& args);
int test_aside_order(const Args& args);
int test_aside_power(const Args& args);
int test_aside_small(const Args& args);
int test_aside_image_fail(const Args& args);
int test_aside_image_fail4(const Args& args);
int test_aside_rebuild_list(const Args& args);
int test_anchor_lend(const Args& args);
int test_anchor_soak(const Args& args);
int test_batch_hold_close(const Args& args);
int test_gc_unc_next(const Args& args);
int test_bad_pb_counts(const Args& args);
int test_bad_pb_counts_gc(const Args& args);
int test_offline_tokens(const Args& args);
int test_ckpt_retry_skip(const Args& args);
int test_refill_fail_lb1(const Args& args);
int test_refill_fail_lb4(const Args& args);
int test_refill_victim_list(const Args& args);
int test_refill_recover_live(const Args& args);
int test_refill_format_live(const Args& args);
int test_wb_stall_lost(const Args& args);
}  // namespace thb::top

namespace {

// ---------------------------------------------------------------------------
// Test table
// ---------------------------------------------------------------------------

struct Test {
  const char* name;
  int (*run)(const Args&);
};

const Test kTests[] = {
    {"spec_examples", test_spec_examples},
    {"block_form", test_block_form},
    {"straddle", test_straddle},
    {"compressed_cm0", test_compressed},
    {"page_runs", test_page_runs},
    {"nonzero_slot", test_nonzero_slot},
    {"null_missing", test_null_missing},
    {"span_lines", test_span_lines},
    {"ppa_straddle", test_ppa_straddle},
    {"worst_case", test_worst_case},
    {"rle_maps", test_rle_maps},
    {"rle_widths", test_rle_widths},
    {"dr2_neighbours", test_dr2_neighbours},
    {"corrupt", test_corrupt},
    {"mem_errors", test_mem_errors},
    {"ecc_errors", test_ecc_errors},
    {"tag_reuse", test_tag_reuse},
    {"tag_in_use", test_tag_in_use},
    {"lpn_range", test_lpn_range},
    {"release_errors", test_release_errors},
    {"backpressure", test_backpressure},
    {"reset", test_reset},
    {"enable", test_enable},
    {"test_enable", test_test_enable},
    {"random_mix", test_random_mix},
    {"perf_hit", test_perf_hit},
    {"perf_miss", test_perf_miss},
    {"perf_rle", test_perf_rle},
    {"perf_rle_page", test_perf_rle_page},
    {"power_low", test_power_low},
    {"write_basic", test_write_basic},
    {"seq_fill", test_seq_fill},
    {"write_raw", test_write_raw},
    {"write_straddle", test_write_straddle},
    {"write_runs256", test_write_runs256},
    {"write_plain_cm0", test_write_plain_cm0},
    {"write_outgrow", test_write_outgrow},
    {"write_heap_full", test_write_heap_full},
    {"write_mem_errors", test_write_mem_errors},
    {"write_flash_fail", test_write_flash_fail},
    {"write_reserve", test_write_reserve},
    {"write_reset", test_write_reset},
    {"power_mix", test_power_mix},
    {"power_steady", test_power_steady},
    {"gc_race", test_gc_race},
    {"gc_dr1", test_gc_dr1},
    {"gc_dr4", test_gc_dr4},
    {"gc_dr8", test_gc_dr8},
    {"gc_dr9", test_gc_dr9},
    {"gc_r2", test_gc_r2},
    {"gc_soak", test_gc_soak},
    {"w4_host", test_w4_host},
    {"w4_gc", test_w4_gc},
    {"w4_scrub", test_w4_scrub},
    {"gc_scrub_fail", test_gc_scrub_fail},
    {"format_refuse", test_format_refuse},
    {"drive_full", test_drive_full},
    {"full_same_lpn", test_full_same_lpn},
    {"full_edge", test_full_edge},
    {"gc_oob_unc", test_gc_oob_unc},
    {"gc_lookup_err", test_gc_lookup_err},
    {"cache_wr_refuse", test_cache_wr_refuse},
    {"cache_wr_refuse_all", test_cache_wr_refuse_all},
    {"scrub_basic", test_scrub_basic},
    {"scrub_partial", test_scrub_partial},
    {"scrub_race", test_scrub_race},
    {"scrub_gc_fence", test_scrub_gc_fence},
    {"scrub_fence_open", test_scrub_fence_open},
    {"scrub_fence_last", test_scrub_fence_last},
    {"scrub_reserve", test_scrub_reserve},
    {"soak_all", test_soak_all},
    {"mixed_trace", test_mixed_trace},
    {"ckpt_basic", test_ckpt_basic},
    {"ckpt_after", test_ckpt_after},
    {"ckpt_reset_during", test_ckpt_reset_during},
    {"ckpt_dr5", test_ckpt_dr5},
    {"ckpt_case1", test_ckpt_case1},
    {"ckpt_dr6", test_ckpt_dr6},
    {"ckpt_random_reset", test_ckpt_random_reset},
    {"recover_none", test_recover_none},
    {"ckpt_flush_error", test_ckpt_flush_error},
    {"ckpt_off_gc_wait", test_ckpt_off_gc_wait},
    {"ckpt_retry_order", test_ckpt_retry_order},
    {"recover_w3_gap", test_recover_w3_gap},
    {"recover_ckpt_fail", test_recover_ckpt_fail},
    {"recover_w3_unc", test_recover_w3_unc},
    {"recover_w3_unc0", test_recover_w3_unc0},
    {"recover_w2_wrap", test_recover_w2_wrap},
    {"ckpt_w1_erase", test_ckpt_w1_erase},
    {"ckpt_w1_program", test_ckpt_w1_program},
    {"ckpt_w1_flush", test_ckpt_w1_flush},
    {"ckpt_w1_size", test_ckpt_w1_size},
    {"recover_w5_record", test_recover_w5_record},
    {"recover_w5_both", test_recover_w5_both},
    {"recover_err_write", test_recover_err_write},
    {"recover_gc_heap", test_recover_gc_heap},
    {"recover_gc_heap_sized", test_recover_gc_heap_sized},
    {"recover_err_open", test_recover_err_open},
    {"recover_unc_count", test_recover_unc_count},
    {"recover_heap_lists", test_recover_heap_lists},
    {"heap_refill_err", test_heap_refill_err},
    {"heap_write_err", test_heap_write_err},
    {"soak_recover", test_soak_recover},
    {"anchor_log", test_anchor_log},
    {"anchor_image_fail", test_anchor_image_fail},
    {"anchor_erase_fail", test_anchor_erase_fail},
    {"anchor_unc", test_anchor_unc},
    {"anchor_suspect", test_anchor_suspect},
    {"anchor_gc_barred", test_anchor_gc_barred},
    {"anchor_aside_batch", test_anchor_aside_batch},
    {"anchor_aside_small", test_anchor_aside_small},
    {"anchor_space_rule", test_anchor_space_rule},
    {"aside_order", test_aside_order},
    {"aside_power", test_aside_power},
    {"aside_small", test_aside_small},
    {"aside_image_fail", test_aside_image_fail},
    {"aside_image_fail4", test_aside_image_fail4},
    {"aside_rebuild_list", test_aside_rebuild_list},
    {"anchor_lend", test_anchor_lend},
    {"anchor_soak", test_anchor_soak},
    {"batch_hold_close", test_batch_hold_close},
    {"gc_unc_next", test_gc_unc_next},
    {"bad_pb_counts", test_bad_pb_counts},
    {"bad_pb_counts_gc", test_bad_pb_counts_gc},
    {"offline_tokens", test_offline_tokens},
    {"ckpt_retry_skip", test_ckpt_retry_skip},
    {"refill_fail_lb1", test_refill_fail_lb1},
    {"refill_fail_lb4", test_refill_fail_lb4},
    {"refill_victim_list", test_refill_victim_list},
    {"refill_recover_live", test_refill_recover_live},
    {"refill_format_live", test_refill_format_live},
    {"wb_stall_lost", test_wb_stall_lost},
};

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) name = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg == "+list") {
      for (const Test& test : kTests) std::printf("%s\n", test.name);
      return 0;
    }
  }
  for (const Test& test : kTests) {
    if (name == test.name) return test.run(Args{argc, argv, seed});
  }
  std::printf("FAIL %s (no such test)\n", name.empty() ? "tb_top" : name.c_str());
  return 1;
}
