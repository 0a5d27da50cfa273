# GC relocation engine: C++ harness with models of its neighbours, and unit
# synthesis. Included by the Makefile, which sets BUILD, JOBS, SIM_CC, MODELS_F,
# LINT_WAIVERS, FIRST_FAIL and SYNTH_RUN.

GC_DIR := $(BUILD)/gc
GC_SOURCES := dv/gc/gc_env.cpp dv/gc/gc_main.cpp

.PHONY: build-gc test-gc synth-gc
build-gc:
	@mkdir -p $(GC_DIR)
	@$(SIM_CC) --cc --exe --build -j $(JOBS) --assert -O2 -Mdir $(GC_DIR)/obj --top-module thb_gc_tb \
	  -f $(MODELS_F) -f dv/gc/gc_tb.f $(LINT_WAIVERS) -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/gc" \
	  $(GC_SOURCES) -o gc_sim \
	  > $(GC_DIR)/build.log 2>&1 || { tail -30 $(GC_DIR)/build.log; echo "FAIL gc build"; exit 1; }

test-gc: build-gc
	@fail=0; while read test seed; do \
	  $(GC_DIR)/obj/gc_sim +test=$$test +seed=$$seed > $(GC_DIR)/$$test.$$seed.log 2>&1 || { fail=1; [ -z "$(FIRST_FAIL)" ] || break; }; \
	  tail -n 1 $(GC_DIR)/$$test.$$seed.log; \
	done < <(grep -v '^#' dv/gc/tests.list); exit $$fail

synth-gc:
	$(call SYNTH_RUN,thb_gc,+incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f -f rtl/gc.f)
