# Top-level lookup-path testbench and the reference model self-test.
# Included by the Makefile, which sets BUILD, JOBS and SIM_CC.

TOP_DIR ?= $(BUILD)/vtop
TOP_SIM ?= $(SIM_CC)
TOP_SEEDS ?= 1

# Seeds that once found a design fault, and runs that fail on an open one
# (see dv/top/README.rst)
TOP_EXTRA ?= reset:14 random_mix:14 corrupt:2
TOP_KNOWN ?= perf_rle_page:1 power_low:1

TOP_REF_SOURCES := dv/ref/thb_ref.cpp dv/ref/population.cpp dv/ref/heap_image.cpp
TOP_SOURCES := dv/top/env.cpp dv/top/bench.cpp dv/top/tests_descriptor.cpp \
  dv/top/tests_errors.cpp dv/top/tests_system.cpp dv/top/tests_perf.cpp dv/top/main.cpp \
  $(TOP_REF_SOURCES) dv/tb/axi_dram.cpp
TOP_CFLAGS := -std=c++17 -O1 -I$(CURDIR)/dv/ref -I$(CURDIR)/dv/tb -I$(CURDIR)/include

TOP_TESTS := spec_examples block_form straddle compressed_cm0 page_runs nonzero_slot \
  null_missing span_lines ppa_straddle worst_case rle_maps dr2_neighbours corrupt \
  mem_errors ecc_errors tag_reuse tag_in_use lpn_range release_errors write_refused \
  backpressure reset enable random_mix perf_hit perf_miss perf_rle \
  perf_rle_page power_low

.PHONY: test-top build-top

$(TOP_DIR)/ref_selftest: $(TOP_REF_SOURCES) dv/ref/ref_selftest.cpp $(wildcard dv/ref/*.h)
	mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -o $@ $(TOP_REF_SOURCES) dv/ref/ref_selftest.cpp

# The simulator's own make rebuilds only what changed, so it runs every time.
# Lint warnings do not stop the build because make lint reports them.
build-top:
	$(TOP_SIM) --cc --exe --build -j $(JOBS) --assert --vpi -Wno-fatal \
	  --x-assign unique --x-initial unique --top-module thb_top -Mdir $(TOP_DIR)/obj \
	  -f dv/top/tb_top.f -CFLAGS "$(TOP_CFLAGS)" $(TOP_SOURCES) -o tb_top

test-top: build-top $(TOP_DIR)/ref_selftest
	dv/top/run_tests.sh $(TOP_DIR) $(JOBS) "$(TOP_SEEDS)" "$(TOP_EXTRA)" "$(TOP_KNOWN)" $(TOP_TESTS)
