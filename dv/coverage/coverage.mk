# Line, branch and cover-point coverage of the RTL in Verilator. Included by
# the Makefile after every bench fragment.

COV_DIR ?= $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data

# The generated model is cut into files of about 5,000 statements, kept apart,
# so that its compile spreads over the jobs. Unsplit, the top-level bench left
# a few functions that took the compiler half an hour each.
COV_SPLIT := --output-split 5000 --output-split-cfuncs 5000 --output-groups 0
COV_SIM := verilator --coverage-line --coverage-user -Wno-fatal -Wno-MODDUP $(COV_SPLIT)

# The top-level bench's model compiles at -O1 and its constructors and initial
# code, which run once, at -O0. The bench's own -O flag is dropped, because it
# would override these.
COV_TOP_OPT := -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'

# The recovery bench's test program becomes one coroutine of about 40 MB of
# C++ once instrumented, which no split can cut. At the default -Os the
# compiler spent 31 minutes on it (22 of processor time) without finishing,
# and at -O0 it takes 75 s, so that bench builds at -O0 throughout.
COV_OPT_recover := -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0'

# The top-level bench starts from zeros here. Verilator gives a flop no
# negedge on a synchronized reset whose random initial value is already 0, so
# such a flop keeps its random value until the first clock edge, and the top's
# check that every port is quiet in reset fails at cycle 1 on about one seed
# in four. The simulator of make test starts from X and sees the edge.
COV_TOP_X_INITIAL := 0
COV_POINTS := dv/coverage/cover.f
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90

# Benches whose own build rule takes the coverage build in place of the simulator
COV_BENCHES := regs fe cache heap update packer blocks flash ckpt recover gc scrub

.PHONY: coverage coverage-run coverage-report
.PHONY: coverage-build-common coverage-build-top $(addprefix coverage-build-,$(COV_BENCHES))

coverage: coverage-report
	@dv/coverage/check.pl $(COV_DIR) $(COV_LINE_MIN) $(COV_BRANCH_MIN)

# The cover points come after the file lists and carry their own copy of the
# package, because Verilator wants a package parsed before a module imports it.
$(addprefix coverage-build-,$(COV_BENCHES)): coverage-build-%:
	@mkdir -p $(COV_DIR)
	@$(NICE) $(MAKE) --no-print-directory build-$* BUILD=$(COV_DIR) JOBS=2 \
	  SIM_CC="$(COV_SIM) $(COV_OPT_$*) -f $(COV_POINTS)" > $(COV_DIR)/build-$*.log 2>&1 \
	  || { tail -30 $(COV_DIR)/build-$*.log; echo "FAIL coverage build $*"; exit 1; }

# The common cells' benches are plain SystemVerilog with Verilator's own main
coverage-build-common:
	@mkdir -p $(COV_DIR)/common
	@for bench in $(COMMON_BENCHES); do \
	  $(NICE) $(COV_SIM) --binary --timing --assert -j 2 -Mdir $(COV_DIR)/common/$$bench \
	    --top-module $$bench -f rtl/common.f -f $(MODELS_F) dv/common/$$bench.sv \
	    > $(COV_DIR)/common/$$bench.build.log 2>&1 \
	    || { tail -20 $(COV_DIR)/common/$$bench.build.log; echo "FAIL coverage build $$bench"; exit 1; }; \
	done

coverage-build-top:
	@mkdir -p $(COV_DIR)/vtop
	@$(NICE) $(MAKE) --no-print-directory build-top BUILD=$(COV_DIR) TOP_DIR=$(COV_DIR)/vtop JOBS=$(JOBS) \
	  TOP_SIM="$(COV_SIM) $(COV_TOP_OPT) -f $(COV_POINTS)" TOP_CFLAGS="$(filter-out -O%,$(TOP_CFLAGS))" \
	  TOP_X_INITIAL=$(COV_TOP_X_INITIAL) \
	  > $(COV_DIR)/build-top.log 2>&1 \
	  || { tail -30 $(COV_DIR)/build-top.log; echo "FAIL coverage build top"; exit 1; }

# Runs of the top-level bench as test:seed. Instrumented, the whole list of
# make test takes hours, so coverage runs the lookup path's tests and a few
# short write-path and system tests (doc/verification.rst, "Coverage").
# COV_TOP_RUNS=all takes every run of make test.
COV_TOP_SUBSET := $(TOP_LOOKUP_TESTS) write_basic write_outgrow write_heap_full write_mem_errors \
  write_straddle format_refuse drive_full ckpt_basic ckpt_flush_error recover_none scrub_basic \
  cache_wr_refuse gc_r2 ckpt_reset_during
COV_TOP_RUNS ?= $(addsuffix :1,$(COV_TOP_SUBSET))
ifeq ($(COV_TOP_RUNS),all)
override COV_TOP_RUNS := $(foreach test,$(TOP_TESTS),$(foreach seed,$(TOP_SEEDS),$(test):$(seed))) \
  $(TOP_EXTRA) $(TOP_KNOWN)
endif

# A run on a known list may fail and still counts towards coverage
COV_KNOWN := $(foreach run,$(TOP_KNOWN),top_$(subst :,_,$(run))) \
  $(foreach test,$(PACKER_KNOWN),packer_$(test)_%) \
  $(foreach run,$(UPDATE_KNOWN),update_$(subst :,_,$(run)))

COV_RUN = COV_DATA=$(COV_DATA) COV_LOGS=$(COV_DIR)/logs COV_KNOWN="$(COV_KNOWN)" \
  $(NICE) xargs -P $(JOBS) -L 1 dv/coverage/run_one.sh

.PHONY: coverage-data coverage-run-units coverage-run-top

coverage-data:
	@rm -rf $(COV_DATA) $(COV_DIR)/logs
	@mkdir -p $(COV_DATA) $(COV_DIR)/logs

# The unit benches run as soon as they are built, beside the top-level build,
# each run writing a data file of its own
coverage-run-units: coverage-data coverage-build-common $(addprefix coverage-build-,$(COV_BENCHES))
	@{ \
	  grep -v '^#' dv/update/tests.list | while read -r test seed; do \
	    echo "update_$${test}_$$seed $(COV_DIR)/vupdate/obj/tb_update $$test $$seed"; \
	  done; \
	  for bench in regs fe gc packer; do \
	    grep -v '^#' dv/$$bench/tests.list | while read -r test seed; do \
	      echo "$${bench}_$${test}_$$seed $(COV_DIR)/$$bench/obj/$${bench}_sim +test=$$test +seed=$$seed"; \
	    done; \
	  done; \
	  grep -v '^#' dv/cache/tests.list | while read -r test seed; do \
	    echo "cache_$${test}_$$seed $(COV_DIR)/cache/obj/simv $$test $$seed"; \
	  done; \
	  grep -v '^#' dv/blocks/tests.list | while read -r test seed; do \
	    echo "blocks_$${test}_$$seed $(COV_DIR)/blocks/obj/simv $$test $$seed"; \
	  done; \
	  grep -v '^#' dv/heap/tests.list | while read -r test seed; do \
	    echo "heap_$${test}_$$seed $(COV_DIR)/heap/obj/heap_sim $$test $$seed"; \
	  done; \
	  for bench in ckpt recover scrub; do \
	    grep -v '^#' dv/$$bench/tests.list | while read -r test seed; do \
	      echo "$${bench}_$${test}_$$seed $(COV_DIR)/$$bench/obj/$${bench}_sim +test=$$test +verilator+seed+$$seed"; \
	    done; \
	  done; \
	  grep -v '^#' dv/flash/tests.list | while read -r bench test seed; do \
	    echo "$${bench}_$${test}_$$seed $(COV_DIR)/flash/obj_$$bench/$${bench}_sim +test=$$test +verilator+seed+$$seed"; \
	  done; \
	  for bench in $(COMMON_BENCHES); do \
	    echo "common_$$bench $(COV_DIR)/common/$$bench/V$$bench +verilator+seed+$(SEED)"; \
	  done; \
	} | awk '!seen[$$1]++' > $(COV_DIR)/runs-units.txt
	@$(COV_RUN) < $(COV_DIR)/runs-units.txt > $(COV_DIR)/results-units.txt

# The top-level runs in the order of the list, longest first
coverage-run-top: coverage-data coverage-build-top
	@for run in $(COV_TOP_RUNS); do \
	  echo "top_$${run%%:*}_$${run##*:} $(COV_DIR)/vtop/obj/tb_top +test=$${run%%:*} +seed=$${run##*:}"; \
	done | awk '!seen[$$1]++' > $(COV_DIR)/runs-top.txt
	@$(COV_RUN) < $(COV_DIR)/runs-top.txt > $(COV_DIR)/results-top.txt

# The top-level build is the longest, so it starts first
coverage-run: coverage-run-top coverage-run-units
	@sort $(COV_DIR)/results-units.txt $(COV_DIR)/results-top.txt > $(COV_DIR)/results.txt
	@echo "coverage runs: $$(grep -c '^PASS' $(COV_DIR)/results.txt) passed," \
	  "$$(grep -c -v '^PASS' $(COV_DIR)/results.txt) failed"

# Each bench's runs are merged first, then report.pl counts every source line
# once across benches, parameter sets and instances
coverage-report: coverage-run
	@rm -rf $(COV_DIR)/merged
	@mkdir -p $(COV_DIR)/merged
	@ls $(COV_DATA) | sed 's/_.*//' | sort -u | xargs -P $(JOBS) -I{} \
	  sh -c 'verilator_coverage --write $(COV_DIR)/merged/{}.dat $(COV_DATA)/{}_*.dat > /dev/null'
	@dv/coverage/report.pl $(COV_DIR) dv/coverage/exclusions.txt $(COV_DIR)/merged/*.dat
	@cat $(COV_DIR)/summary.txt
