# Thuban-FTL: lint, tests and checks
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

# Targets that do not depend on each other run side by side, also the goals of
# one command line, and a failure does not stop the others. Each keeps its
# output together. Makes started from a recipe share these job slots. A command
# line with clean runs in order, so that nothing builds into a folder being
# removed.
ifeq ($(MAKELEVEL)$(filter clean,$(MAKECMDGOALS)),0)
MAKEFLAGS += -j$(JOBS) --output-sync=target --keep-going
endif

# Coverage builds and long lists of runs start at a lower priority. The formal
# proofs time out by the wall clock (540 s a task), so they must not wait
# behind them.
NICE := nice -n 10

include tools/tools.mk

LINT_WAIVERS := rtl/common/thb_lint.vlt
MODELS_F := dv/models.f

# FIRST_FAIL=1 stops a test list at its first failure (used by the mutant runs)
FIRST_FAIL ?=

# Shipped builds: top module, file list and parameters
SHIPPED := thb_top:rtl/thb_top.f: thb_fe:rtl/thb_fe.f:

.PHONY: all lint elab test model mutants clean
all: lint test elab

TESTS := test-top test-top-sv test-common test-regs test-fe test-cache test-heap test-update test-packer test-blocks \
  test-flash test-ckpt test-recover test-gc test-scrub
test: $(TESTS)

# Common cells: SystemVerilog benches
COMMON_BENCHES := thb_fifo_tb thb_skid_tb thb_rr_arb_tb thb_secded_tb thb_ram_tb thb_reset_sync_tb
.PHONY: test-common
test-common:
	@mkdir -p $(BUILD)/common
	@for bench in $(COMMON_BENCHES); do \
	  $(SIM_SV) -f rtl/common.f -f $(MODELS_F) dv/common/$$bench.sv --top $$bench --seed $(SEED) \
	    > $(BUILD)/common/$$bench.log 2>&1 || { tail -20 $(BUILD)/common/$$bench.log; echo "FAIL $$bench"; exit 1; }; \
	  echo "PASS $$bench"; \
	done

lint:
	@for build in $(SHIPPED); do \
	  IFS=: read -r top list params <<< "$$build"; \
	  echo "lint $$top $$params: verilator"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) --top-module $$top $$params -f $(MODELS_F) -f $$list; \
	  echo "lint $$top $$params: slang"; \
	  slang -q --top $$top $$params -f $(MODELS_F) -f $$list; \
	done

elab:
	$(ELAB_CHECK) --top thb_top $(addprefix --ours ,$(shell grep -v '^[#+]' $(MODELS_F))) -f rtl/thb_top.f

model:
	model/run.sh

# Each mutant copy builds with two jobs, so half as many copies run at once
mutants:
	MUTANT_JOBS=$$(( ($(JOBS) + 1) / 2 )) $(NICE) dv/mutants/run.sh

include tools/synth.mk
include tools/layout.mk
include tools/equiv.mk
include tools/netsim.mk

# Synthesis: each unit with the package and common cells, and the whole block
SYNTH_UNITS := fe lookup dcache axi_master regs update top
SYNTH_COMMON := +incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f
SYNTH_FILES_fe := $(SYNTH_COMMON) -f rtl/fe.f
SYNTH_FILES_lookup := $(SYNTH_COMMON) -f rtl/lookup.f
SYNTH_FILES_dcache := $(SYNTH_COMMON) -f rtl/cache.f
SYNTH_FILES_axi_master := $(SYNTH_COMMON) -f rtl/cache.f
SYNTH_FILES_regs := $(SYNTH_COMMON) -f rtl/regs.f
SYNTH_FILES_update := $(SYNTH_COMMON) -f rtl/update.f
SYNTH_FILES_top := -f rtl/thb_top.f

.PHONY: synth $(addprefix synth-,$(SYNTH_UNITS))
$(addprefix synth-,$(SYNTH_UNITS)): synth-%:
	$(call SYNTH_RUN,thb_$*,$(SYNTH_FILES_$*))

clean:
	rm -rf $(BUILD)

# Descriptor cache and AXI master: C++ harness
CACHE_OBJ := $(BUILD)/cache/obj
.PHONY: build-cache test-cache
build-cache:
	@mkdir -p $(BUILD)/cache
	@g++ -std=c++17 -O2 -Wall -o $(BUILD)/cache/axi_dram_test dv/tb/axi_dram_test.cpp dv/tb/axi_dram.cpp
	@$(SIM_CC) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Mdir $(CACHE_OBJ) --top-module tb_cache_top -f dv/cache/tb_cache.f $(LINT_WAIVERS) \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/cache" \
	  dv/cache/cache_tests.cpp dv/cache/cache_hazard_tests.cpp dv/cache/cache_bench.cpp dv/tb/axi_dram.cpp \
	  -o simv \
	  > $(BUILD)/cache/build.log 2>&1 || { tail -30 $(BUILD)/cache/build.log; echo "FAIL cache build"; exit 1; }

# Every listed run must report, so a list cut short fails
test-cache: build-cache
	@$(BUILD)/cache/axi_dram_test
	@fail=0; runs=0; while read test seed; do \
	  runs=$$((runs + 1)); \
	  $(CACHE_OBJ)/simv $$test $$seed < /dev/null > $(BUILD)/cache/$$test.log 2>&1 || { fail=1; [ -z "$(FIRST_FAIL)" ] || break; }; \
	  tail -n 1 $(BUILD)/cache/$$test.log; \
	done < <(grep -v '^#' dv/cache/tests.list); \
	listed=$$(grep -vc '^#' dv/cache/tests.list); \
	[ $$runs -eq $$listed ] || { echo "FAIL test-cache: $$runs of $$listed runs"; fail=1; }; exit $$fail

# Register unit: C++ harness through APB
.PHONY: build-regs test-regs
build-regs:
	@mkdir -p $(BUILD)/regs
	@$(SIM_CC) --cc --exe --build -j $(JOBS) --assert -O2 -Mdir $(BUILD)/regs/obj --top-module thb_regs_tb \
	  -f dv/regs/regs_tb.f dv/regs/regs_main.cpp -CFLAGS -I$(CURDIR)/include -o regs_sim \
	  > $(BUILD)/regs/build.log 2>&1 || { tail -30 $(BUILD)/regs/build.log; echo "FAIL regs build"; exit 1; }

test-regs: build-regs
	@fail=0; while read test seed; do \
	  $(BUILD)/regs/obj/regs_sim +test=$$test +seed=$$seed > $(BUILD)/regs/$$test.$$seed.log 2>&1 || { fail=1; [ -z "$(FIRST_FAIL)" ] || break; }; \
	  tail -n 1 $(BUILD)/regs/$$test.$$seed.log; \
	done < <(grep -v '^#' dv/regs/tests.list); exit $$fail

# Front end: C++ harness, one build
.PHONY: build-fe test-fe
build-fe:
	@mkdir -p $(BUILD)/fe
	@$(SIM_CC) --cc --exe --build -j $(JOBS) --assert -O2 -Mdir $(BUILD)/fe/obj --top-module thb_fe_tb \
	  -f dv/fe/fe_tb.f dv/fe/fe_env.cpp dv/fe/fe_main.cpp -o fe_sim \
	  > $(BUILD)/fe/build.log 2>&1 || { tail -30 $(BUILD)/fe/build.log; echo "FAIL fe build"; exit 1; }

test-fe: build-fe
	@fail=0; while read test seed; do \
	  $(BUILD)/fe/obj/fe_sim +test=$$test +seed=$$seed > $(BUILD)/fe/$$test.$$seed.log 2>&1 || { fail=1; [ -z "$(FIRST_FAIL)" ] || break; }; \
	  tail -n 1 $(BUILD)/fe/$$test.$$seed.log; \
	done < <(grep -v '^#' dv/fe/tests.list); exit $$fail

# Units of the write path, each with its own bench
include dv/regs/regs.mk
include dv/heap/heap.mk
include dv/update/update.mk
include dv/packer/packer.mk
include dv/blocks/blocks.mk
include dv/flash/flash.mk
include dv/ckpt/ckpt.mk
include dv/recover/recover.mk
include dv/gc/gc.mk
include dv/scrub/scrub.mk

# Top level: reference model self-test and the top-level tests
include dv/top/top.mk
include dv/top/scrub.mk
include dv/coverage/coverage.mk
include formal/formal.mk

# Every unit and the whole block; the unit fragments above add their own targets
synth: $(addprefix synth-,$(SYNTH_UNITS)) synth-heap synth-packer synth-blocks synth-gc synth-scrub \
  synth-ckpt synth-recover $(addprefix synth-,$(CTRL_SYNTH_UNITS))
