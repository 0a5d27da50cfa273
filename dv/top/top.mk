# Top-level testbench and the reference model self-tests.
# Included by the Makefile, which sets BUILD, JOBS and SIM_CC.

TOP_DIR ?= $(BUILD)/vtop
TOP_SIM ?= $(SIM_CC)
TOP_SEEDS ?= 1

# Seeds that once found a design fault, and runs that fail on an open one
# (see dv/top/README.rst)
TOP_EXTRA ?= reset:14 random_mix:14 corrupt:2 soak_recover:2
# soak_recover seed 6 found the end checks reading the block table while a
# checkpoint held back by its retry delay started
TOP_EXTRA += soak_recover:6
# soak_recover seed 5 stopped with GC reading units never programmed after a
# recovery, then on the watchdog while GC's scan timing changed, and then on
# the watchdog once a failed heap write had made the heap give its lists up
TOP_EXTRA += soak_recover:5
# power_low: the lookup engine's enable is high on about 31% of cycles at 5%
# lookup load, about 35 cycles per lookup against a budget of 11, and the
# cache's on about 16%.
TOP_KNOWN ?= power_low:1
# power_mix: on its 4 LBs, after the mixed trace's random overwrites, the
# cache's enable is high on 14.3% of cycles and the update engine's on 12.3%.
# Each lone overwrite reads and writes its whole descriptor, and the update
# engine, which sets the saturated rate, has almost no waiting cycles left to
# gate (README, known issues).
TOP_KNOWN += power_mix:1
# anchor_aside_batch: on its 24 PBs GC sets victims aside but never holds 16
# while the host never waits, so it asks for no checkpoint and the batching
# check fails (0 victims by 0 checkpoints on seed 1). The end checks of the
# bench also take the set-aside PBs (state 7) for an error. The first version,
# on 40 PBs, did not finish within the run's time limit on a loaded machine.
TOP_KNOWN += anchor_aside_batch:1
# power_steady: the acceptance measurement of the power target, 4 LBs on 16 PBs.
# On seeds 1 to 3 the update engine's enable is high on 12.0% to 13.4% of
# cycles and the cache's on 13.3% to 15.1%.
TOP_KNOWN += power_steady:1
# soak_recover seeds 5 and 6 (and 4, outside the suite): after the second
# recovery GC's victim takes the lent spare and the pool never gets back above
# the image. On seed 6 GC retires the victim as bad, because a unit whose
# program failed after the last commit before the power loss reads
# uncorrectable, and on seed 5 the old image PB fails its erase in the release
# that erases the victim. The block table hands GC no further victim and the
# 64 writes taken before DRIVE_FULL wait until the watchdog (README, known
# issues).
TOP_KNOWN += soak_recover:5 soak_recover:6

TOP_REF_SOURCES := dv/ref/thb_ref.cpp dv/ref/population.cpp dv/ref/heap_image.cpp
TOP_WRITE_REF_SOURCES := dv/ref/write_ref.cpp dv/ref/flash_model.cpp
TOP_SOURCES := dv/top/env.cpp dv/top/drive.cpp dv/top/bench.cpp dv/top/tests_descriptor.cpp \
  dv/top/tests_errors.cpp dv/top/tests_system.cpp dv/top/tests_perf.cpp dv/top/tests_write.cpp dv/top/tests_gc.cpp \
  dv/top/main.cpp $(TOP_REF_SOURCES) $(TOP_WRITE_REF_SOURCES) dv/tb/axi_dram.cpp
TOP_SOURCES += dv/top/sys_bench.cpp dv/top/tests_scrub.cpp dv/top/mixed_trace.cpp \
  dv/ref/comp_sizes.cpp
TOP_SOURCES += dv/top/ckpt_bench.cpp dv/top/tests_ckpt.cpp dv/top/tests_recovery.cpp dv/top/tests_space.cpp
TOP_SOURCES += dv/top/tests_anchor.cpp dv/top/tests_ports.cpp dv/top/tests_aside.cpp dv/top/tests_refill.cpp
TOP_SOURCES += dv/top/tests_lost.cpp
TOP_LDLIBS := -lzstd -llz4
TOP_CFLAGS := -std=c++17 -O1 -I$(CURDIR)/dv/ref -I$(CURDIR)/dv/tb -I$(CURDIR)/include

# Longest first, so that the parallel run ends together
TOP_TESTS := gc_race gc_dr9 gc_dr4 gc_dr8 gc_soak gc_r2 gc_dr1 power_mix power_steady seq_fill write_raw write_reserve write_flash_fail write_reset \
  write_heap_full write_mem_errors write_outgrow write_straddle write_runs256 write_plain_cm0 \
  write_basic perf_miss perf_rle_page perf_hit power_low perf_rle random_mix reset backpressure \
  span_lines tag_reuse enable spec_examples block_form straddle compressed_cm0 page_runs \
  nonzero_slot null_missing ppa_straddle worst_case rle_maps rle_widths dr2_neighbours corrupt mem_errors \
  ecc_errors tag_in_use lpn_range release_errors
TOP_TESTS := ckpt_random_reset ckpt_case1 ckpt_dr6 ckpt_dr5 $(TOP_TESTS) ckpt_reset_during \
  ckpt_after ckpt_basic ckpt_flush_error recover_none
TOP_TESTS := soak_all scrub_reserve scrub_gc_fence scrub_fence_last scrub_race scrub_basic \
  scrub_partial $(TOP_TESTS)
TOP_TESTS := w4_gc w4_scrub drive_full full_same_lpn full_edge w4_host cache_wr_refuse cache_wr_refuse_all \
  wb_stall_lost \
  gc_oob_unc format_refuse \
  gc_scrub_fail gc_lookup_err scrub_fence_open $(TOP_TESTS)
TOP_TESTS := aside_order aside_power aside_small aside_image_fail aside_image_fail4 aside_rebuild_list anchor_log anchor_soak anchor_image_fail anchor_gc_barred anchor_aside_batch anchor_aside_small anchor_erase_fail \
  anchor_unc anchor_suspect anchor_space_rule anchor_lend $(TOP_TESTS)
TOP_TESTS := soak_recover recover_heap_lists heap_refill_err heap_write_err ckpt_off_gc_wait recover_w2_wrap ckpt_w1_erase ckpt_w1_program \
  ckpt_w1_flush recover_w5_record recover_w5_both recover_err_write recover_gc_heap \
  recover_gc_heap_sized recover_err_open recover_unc_count ckpt_w1_size $(TOP_TESTS) \
  recover_w3_gap recover_w3_unc recover_ckpt_fail \
  recover_w3_unc0 ckpt_retry_order
TOP_TESTS := gc_unc_next bad_pb_counts bad_pb_counts_gc offline_tokens ckpt_retry_skip batch_hold_close $(TOP_TESTS)
TOP_TESTS := refill_fail_lb4 refill_recover_live refill_format_live refill_victim_list refill_fail_lb1 $(TOP_TESTS)

# LBs of the sequential fill in seq-fill-top, the figure the README quotes,
# and further plusargs for it
SEQ_FILL_LBS ?= 64
SEQ_FILL_ARGS ?=

.PHONY: test-top build-top seq-fill-top

$(TOP_DIR)/ref_selftest: $(TOP_REF_SOURCES) dv/ref/ref_selftest.cpp $(wildcard dv/ref/*.h)
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -o $@ $(TOP_REF_SOURCES) dv/ref/ref_selftest.cpp

$(TOP_DIR)/write_ref_selftest: $(TOP_REF_SOURCES) $(TOP_WRITE_REF_SOURCES) \
  dv/top/write_ref_selftest.cpp $(wildcard dv/ref/*.h)
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Idv/ref -o $@ $(TOP_REF_SOURCES) $(TOP_WRITE_REF_SOURCES) \
	  dv/top/write_ref_selftest.cpp

# Initial values of variables, random per seed unless a build sets 0
TOP_X_INITIAL ?= unique

# The simulator's own make rebuilds only what changed, so it runs every time.
# Lint warnings do not stop the build because make lint reports them.
build-top:
	$(TOP_SIM) --cc --exe --build -j $(JOBS) --assert --vpi -Wno-fatal \
	  --x-assign unique --x-initial $(TOP_X_INITIAL) --x-initial-edge --top-module thb_top -Mdir $(TOP_DIR)/obj \
	  -f dv/top/tb_top.f -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS "$(TOP_LDLIBS)" $(TOP_SOURCES) -o tb_top

# power_mix on the mixed trace's own 64 LBs, the figure reported against the
# power target. The CI run of power_mix fills 4 LBs to keep it short.
POWER_MIX_LBS ?= 64

.PHONY: power-mix-full
power-mix-full: build-top
	mkdir -p $(TOP_DIR)/logs
	$(TOP_DIR)/obj/tb_top +test=power_mix +seed=1 +lbs=$(POWER_MIX_LBS) \
	  > $(TOP_DIR)/logs/power_mix_$(POWER_MIX_LBS).log; \
	  status=$$?; grep -E "saturated rate|clock enable high|^PASS|^FAIL" \
	  $(TOP_DIR)/logs/power_mix_$(POWER_MIX_LBS).log; exit $$status

# power_steady on seeds 1 to 3, with POWER_STEADY_LBS LBs on 16 PBs
POWER_STEADY_LBS ?= 4
POWER_STEADY_SEEDS ?= 1 2 3

.PHONY: power-steady
power-steady: build-top
	mkdir -p $(TOP_DIR)/logs
	status=0; for seed in $(POWER_STEADY_SEEDS); do \
	  log=$(TOP_DIR)/logs/power_steady_$(POWER_STEADY_LBS).$$seed.log; \
	  $(TOP_DIR)/obj/tb_top +test=power_steady +seed=$$seed +lbs=$(POWER_STEADY_LBS) > $$log || status=1; \
	  echo "seed $$seed"; grep -E "saturated rate|clock enable high|^PASS|^FAIL" $$log; \
	done; exit $$status

# TOP_ARGS adds plusargs to every test, for example +flash_in_order
TOP_ARGS ?=

test-top: build-top $(TOP_DIR)/ref_selftest $(TOP_DIR)/write_ref_selftest
	TOP_ARGS="$(TOP_ARGS)" FIRST_FAIL="$(FIRST_FAIL)" $(NICE) dv/top/run_tests.sh $(TOP_DIR) $(JOBS) "$(TOP_SEEDS)" "$(TOP_EXTRA)" "$(TOP_KNOWN)" $(TOP_TESTS)

# The lookup path's tests alone, which the lookup engine's mutant rows run
TOP_LOOKUP_TESTS := random_mix reset backpressure span_lines tag_reuse enable spec_examples \
  block_form straddle compressed_cm0 page_runs nonzero_slot null_missing ppa_straddle worst_case \
  rle_maps rle_widths dr2_neighbours corrupt mem_errors ecc_errors tag_in_use lpn_range release_errors \
  perf_hit perf_miss perf_rle

.PHONY: build-top-lookup test-top-lookup
build-top-lookup: build-top
test-top-lookup: build-top $(TOP_DIR)/ref_selftest $(TOP_DIR)/write_ref_selftest
	TOP_ARGS="$(TOP_ARGS)" FIRST_FAIL="$(FIRST_FAIL)" dv/top/run_tests.sh $(TOP_DIR) $(JOBS) "$(TOP_SEEDS)" "$(TOP_EXTRA)" "" \
	  $(TOP_LOOKUP_TESTS)

# The recovery soak (or SOAK_TESTS) on more seeds than the suite's. With
# SOAK_ARGS="+power_cycles=4" several seeds stop in the remaining cases of a
# lent or kept PB lost (the README's known issues give the seeds).
SOAK_TESTS ?= soak_recover
SOAK_SEEDS ?= 3 4 5 6
SOAK_ARGS ?=

.PHONY: soak-top
soak-top: build-top
	mkdir -p $(TOP_DIR)/logs
	for test in $(SOAK_TESTS); do for seed in $(SOAK_SEEDS); do echo "$$test $$seed"; done; done | \
	  xargs -P $(JOBS) -L 1 sh -c '$(NICE) $(TOP_DIR)/obj/tb_top +test=$$0 +seed=$$1 $(SOAK_ARGS) \
	  > $(TOP_DIR)/logs/$$0.$$1.log 2>&1; echo "$$(tail -n 1 $(TOP_DIR)/logs/$$0.$$1.log) seed $$1"' | \
	  tee $(TOP_DIR)/soak_results.txt
	! grep -qv '^PASS' $(TOP_DIR)/soak_results.txt

seq-fill-top: build-top
	mkdir -p $(TOP_DIR)/logs
	$(TOP_DIR)/obj/tb_top +test=seq_fill +seed=1 +lbs=$(SEQ_FILL_LBS) $(SEQ_FILL_ARGS) \
	  > $(TOP_DIR)/logs/seq_fill_$(SEQ_FILL_LBS).log; \
	  status=$$?; grep -E "sequential fill:|^PASS|^FAIL" $(TOP_DIR)/logs/seq_fill_$(SEQ_FILL_LBS).log; \
	  exit $$status

# SystemVerilog benches of the RTL block, in the simulator's own runner
TOP_SV_BENCHES := thb_top_scan_reset_tb

.PHONY: test-top-sv
test-top-sv:
	@mkdir -p $(TOP_DIR)/sv
	@for bench in $(TOP_SV_BENCHES); do \
	  $(SIM_SV) -f $(MODELS_F) -f rtl/thb_top.f dv/top/$$bench.sv --top $$bench --seed $(SEED) \
	    > $(TOP_DIR)/sv/$$bench.log 2>&1 || { grep -A1 '^ERROR\|^FAIL' $(TOP_DIR)/sv/$$bench.log | head -20; \
	    echo "FAIL $$bench"; exit 1; }; \
	  echo "PASS $$bench"; \
	done
