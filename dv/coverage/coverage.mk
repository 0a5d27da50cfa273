# Line and branch coverage of the RTL in Verilator, outside CI. Included by the Makefile.

COV_DIR ?= $(BUILD)/coverage
COV_SIM := verilator --coverage-line -Wno-fatal
COV_DATA := $(COV_DIR)/data
COV_UNITS := fe lookup cache regs common top

.PHONY: coverage coverage-build coverage-run coverage-report

coverage: coverage-report
	@cat $(COV_DIR)/summary.txt
	@! grep '^unexpected' $(COV_DIR)/results.txt

# The benches of make test, built by their own rules with the simulator
# swapped for Verilator with coverage. The common cells' benches are plain
# SystemVerilog, so they need Verilator's own main and timing.
coverage-build:
	@mkdir -p $(COV_DIR)/common $(COV_DIR)/vtop
	@for bench in $(COMMON_BENCHES); do \
	  $(COV_SIM) --binary --timing --assert -j $(JOBS) -Mdir $(COV_DIR)/common/$$bench \
	    --top-module $$bench -f rtl/common.f -f $(MODELS_F) dv/common/$$bench.sv \
	    > $(COV_DIR)/common/$$bench.build.log 2>&1 \
	    || { tail -20 $(COV_DIR)/common/$$bench.build.log; echo "FAIL $$bench build"; exit 1; }; \
	done
	@$(MAKE) --no-print-directory build-regs build-fe build-cache BUILD=$(COV_DIR) SIM_CC="$(COV_SIM)"
	@$(MAKE) --no-print-directory build-top BUILD=$(COV_DIR) TOP_SIM="$(COV_SIM)" \
	  TOP_DIR=$(COV_DIR)/vtop > $(COV_DIR)/vtop/build.log 2>&1 \
	  || { tail -30 $(COV_DIR)/vtop/build.log; echo "FAIL top build"; exit 1; }

# Every run of the make test lists, each with a data file of its own. A run
# that fails still counts towards coverage, but only one of TOP_KNOWN may fail.
coverage-run: coverage-build
	@rm -rf $(COV_DATA) $(COV_DIR)/logs
	@mkdir -p $(COV_DATA) $(COV_DIR)/logs
	@{ \
	  for bench in $(COMMON_BENCHES); do \
	    echo "common_$$bench $(COV_DIR)/common/$$bench/V$$bench +verilator+seed+$(SEED)"; \
	  done; \
	  grep -v '^#' dv/regs/tests.list | while read -r test seed; do \
	    echo "regs_$${test}_$$seed $(COV_DIR)/regs/obj/regs_sim +test=$$test +seed=$$seed"; \
	  done; \
	  grep -v '^#' dv/fe/tests.list | while read -r test seed; do \
	    echo "fe_$${test}_$$seed $(COV_DIR)/fe/obj/fe_sim +test=$$test +seed=$$seed"; \
	  done; \
	  grep -v '^#' dv/cache/tests.list | while read -r test seed; do \
	    echo "cache_$${test}_$$seed $(COV_DIR)/cache/obj/simv $$test $$seed"; \
	  done; \
	  for test in $(TOP_TESTS); do \
	    for seed in $(TOP_SEEDS); do \
	      echo "top_$${test}_$$seed $(COV_DIR)/vtop/obj/tb_top +test=$$test +seed=$$seed"; \
	    done; \
	  done; \
	  for run in $(TOP_EXTRA) $(TOP_KNOWN); do \
	    echo "top_$${run%%:*}_$${run##*:} $(COV_DIR)/vtop/obj/tb_top +test=$${run%%:*} +seed=$${run##*:}"; \
	  done; \
	} | awk '!seen[$$0]++' > $(COV_DIR)/runs.txt
	@xargs -P $(JOBS) -L 1 bash -c 'name=$$0; \
	  timeout 900 "$$@" +verilator+coverage+file+$(COV_DATA)/$$name.dat \
	    > $(COV_DIR)/logs/$$name.log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ] && [ -s $(COV_DATA)/$$name.dat ]; then \
	    echo "PASS $$name"; \
	  elif [[ " $(foreach run,$(TOP_KNOWN),top_$(subst :,_,$(run))) " == *" $$name "* ]]; then \
	    echo "known FAIL $$name (exit $$status)"; \
	  else \
	    echo "unexpected FAIL $$name (exit $$status)"; \
	  fi' \
	  < $(COV_DIR)/runs.txt | sort > $(COV_DIR)/results.txt
	@echo "coverage runs: $$(grep -c '^PASS' $(COV_DIR)/results.txt) passed," \
	  "$$(grep -c -v '^PASS' $(COV_DIR)/results.txt) failed"

# Runs of different benches hold the same cell under other names, and each
# parameter set is a module of its own, so the instance path and the module
# suffix are dropped before merging to count every source line once.
coverage-report: coverage-run
	@rm -rf $(COV_DIR)/flat $(COV_DIR)/annotated
	@mkdir -p $(COV_DIR)/flat
	@for data in $(COV_DATA)/*.dat; do \
	  sed -E -e ':suffix' -e 's/(\x01page\x02[^\x01]*)__[^\x01]*/\1/' -e 't suffix' \
	    -e 's/(\x01page\x02v_[a-z]+\/([^\x01]*).*\x01h\x02)[^\x27]*\x27/\1\2\x27/' \
	    "$$data" > $(COV_DIR)/flat/$$(basename "$$data"); \
	done
	@verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/flat/*.dat > /dev/null
	@verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null
	@{ \
	  echo "RTL line and branch coverage, Verilator $$(verilator --version | cut -d' ' -f2)"; \
	  echo "runs: $$(grep -c '^PASS' $(COV_DIR)/results.txt) passed," \
	    "$$(grep -c -v '^PASS' $(COV_DIR)/results.txt) failed"; \
	  printf '%-8s %-22s %-22s\n' unit line branch; \
	  for unit in $(COV_UNITS); do \
	    { head -n 1 $(COV_DIR)/merged.dat; \
	      grep -a "$$(printf '\001f\002')rtl/$$unit/" $(COV_DIR)/merged.dat || true; \
	    } > $(COV_DIR)/flat/unit_$$unit.cov; \
	    verilator_coverage --report summary $(COV_DIR)/flat/unit_$$unit.cov \
	      | awk -v unit=$$unit '{ kind = $$1; sub(/^[^:]*: */, ""); gsub(/ +/, ""); sub(/\(/, " (") } \
	          kind == "line" { line = $$0 } kind == "branch" { branch = $$0 } \
	          END { if (line == "") line = branch = "no points"; \
	                printf "%-8s %-22s %-22s\n", unit, line, branch }'; \
	  done; \
	  grep -v '^PASS' $(COV_DIR)/results.txt || true; \
	  echo "annotated sources: $(COV_DIR)/annotated"; \
	} > $(COV_DIR)/summary.txt
