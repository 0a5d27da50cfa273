# Scrub engine: SystemVerilog bench built as a program by the simulator's
# harness build, unit synthesis, and line and branch coverage in Verilator.
# Included by the Makefile, which sets BUILD, JOBS, SIM_CC, MODELS_F, FIRST_FAIL
# and SYNTH_RUN.

SCRUB_DIR := $(BUILD)/scrub

.PHONY: build-scrub test-scrub synth-scrub
build-scrub:
	@mkdir -p $(SCRUB_DIR)
	@$(SIM_CC) --binary --timing --assert -j $(JOBS) -Wno-fatal -Mdir $(SCRUB_DIR)/obj \
	  --top-module thb_scrub_tb -f $(MODELS_F) -f dv/scrub/tb_scrub.f -o scrub_sim \
	  > $(SCRUB_DIR)/build.log 2>&1 || { tail -30 $(SCRUB_DIR)/build.log; echo "FAIL scrub build"; exit 1; }

test-scrub: build-scrub
	@fail=0; while read test seed; do \
	  log=$(SCRUB_DIR)/$$test.$$seed.log; \
	  $(SCRUB_DIR)/obj/scrub_sim +test=$$test +verilator+seed+$$seed > $$log 2>&1 \
	    && grep -q "^PASS $$test" $$log && echo "PASS scrub $$test seed=$$seed" \
	    || { fail=1; echo "FAIL scrub $$test seed=$$seed"; [ -z "$(FIRST_FAIL)" ] || break; }; \
	done < <(grep -v '^#' dv/scrub/tests.list); exit $$fail

synth-scrub:
	$(call SYNTH_RUN,thb_scrub,+incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f -f rtl/scrub.f)

# Line and branch coverage of rtl/scrub in Verilator, over every run of the list
SCRUB_COV := $(SCRUB_DIR)/coverage
.PHONY: coverage-scrub
coverage-scrub:
	@mkdir -p $(SCRUB_COV)/data
	@verilator --coverage-line -Wno-fatal --binary --timing --assert -j $(JOBS) -Mdir $(SCRUB_COV)/obj \
	  --top-module thb_scrub_tb -f $(MODELS_F) -f dv/scrub/tb_scrub.f -o scrub_cov \
	  > $(SCRUB_COV)/build.log 2>&1 || { tail -30 $(SCRUB_COV)/build.log; echo "FAIL scrub coverage build"; exit 1; }
	@rm -rf $(SCRUB_COV)/data/*.dat $(SCRUB_COV)/annotated
	@while read test seed; do \
	  $(SCRUB_COV)/obj/scrub_cov +test=$$test +verilator+seed+$$seed \
	    +verilator+coverage+file+$(SCRUB_COV)/data/$$test.$$seed.dat > $(SCRUB_COV)/$$test.$$seed.log 2>&1 \
	    || echo "coverage run $$test $$seed failed"; \
	done < <(grep -v '^#' dv/scrub/tests.list)
	@verilator_coverage --write-info $(SCRUB_COV)/scrub.info $(SCRUB_COV)/data/*.dat
	@verilator_coverage --annotate $(SCRUB_COV)/annotated --annotate-min 1 $(SCRUB_COV)/data/*.dat \
	  > $(SCRUB_COV)/annotate.log
	@for f in rtl/scrub/*.sv; do \
	  awk -v f=$$f -F'[:,]' '$$1=="SF" {on=index($$2,f)>0} \
	    on && $$1=="DA" {lines++; if ($$3 > 0) lines_hit++} \
	    on && $$1=="BRDA" {branches++; if ($$5 != "-" && $$5 > 0) branches_hit++} \
	    END{printf "%s lines %d/%d branches %d/%d\n", f, lines_hit, lines, branches_hit, branches}' \
	    $(SCRUB_COV)/scrub.info; \
	done
