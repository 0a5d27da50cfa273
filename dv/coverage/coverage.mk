# Line, branch and cover-point coverage of the RTL in Verilator. Included by
# the Makefile after every bench fragment.

COV_DIR ?= $(BUILD)/coverage
COV_DATA := $(COV_DIR)/data
COV_SIM := verilator --coverage-line --coverage-user -Wno-fatal -Wno-MODDUP
COV_POINTS := dv/coverage/cover.f
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90

# Benches whose own build rule takes the coverage build in place of the simulator
COV_BENCHES := regs fe cache heap update packer blocks flash ckpt recover gc scrub

.PHONY: coverage coverage-build coverage-run coverage-report
.PHONY: coverage-build-common coverage-build-top $(addprefix coverage-build-,$(COV_BENCHES))

coverage: coverage-report
	@dv/coverage/check.pl $(COV_DIR) $(COV_LINE_MIN) $(COV_BRANCH_MIN)

# The cover points come after the file lists and carry their own copy of the
# package, because Verilator wants a package parsed before a module imports it.
$(addprefix coverage-build-,$(COV_BENCHES)): coverage-build-%:
	@mkdir -p $(COV_DIR)
	@$(NICE) $(MAKE) --no-print-directory build-$* BUILD=$(COV_DIR) JOBS=2 \
	  SIM_CC="$(COV_SIM) -f $(COV_POINTS)" > $(COV_DIR)/build-$*.log 2>&1 \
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
	  TOP_SIM="$(COV_SIM) -f $(COV_POINTS)" > $(COV_DIR)/build-top.log 2>&1 \
	  || { tail -30 $(COV_DIR)/build-top.log; echo "FAIL coverage build top"; exit 1; }

# The top-level build is the longest, so it starts first
coverage-build:
	@$(MAKE) --no-print-directory coverage-build-top coverage-build-common \
	  $(addprefix coverage-build-,$(COV_BENCHES))

# Every run of the make test lists, each writing a data file of its own, longest
# first. A run on a known list may fail and still counts towards coverage.
COV_KNOWN := $(foreach run,$(TOP_KNOWN),top_$(subst :,_,$(run))) \
  $(foreach test,$(PACKER_KNOWN),packer_$(test)_%) \
  $(foreach run,$(UPDATE_KNOWN),update_$(subst :,_,$(run)))

coverage-run: coverage-build
	@rm -rf $(COV_DATA) $(COV_DIR)/logs
	@mkdir -p $(COV_DATA) $(COV_DIR)/logs
	@{ \
	  for test in $(TOP_TESTS); do \
	    for seed in $(TOP_SEEDS); do \
	      echo "top_$${test}_$$seed $(COV_DIR)/vtop/obj/tb_top +test=$$test +seed=$$seed"; \
	    done; \
	  done; \
	  for run in $(TOP_EXTRA) $(TOP_KNOWN); do \
	    echo "top_$${run%%:*}_$${run##*:} $(COV_DIR)/vtop/obj/tb_top +test=$${run%%:*} +seed=$${run##*:}"; \
	  done; \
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
	} | awk '!seen[$$1]++' > $(COV_DIR)/runs.txt
	@COV_DATA=$(COV_DATA) COV_LOGS=$(COV_DIR)/logs COV_KNOWN="$(COV_KNOWN)" \
	  $(NICE) xargs -P $(JOBS) -L 1 dv/coverage/run_one.sh < $(COV_DIR)/runs.txt | sort > $(COV_DIR)/results.txt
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
