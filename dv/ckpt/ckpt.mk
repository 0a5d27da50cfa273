# Checkpoint unit: a SystemVerilog bench built as a program by the simulator's
# harness build. Included by the Makefile, which sets BUILD, JOBS and SIM_CC.

CKPT_DIR ?= $(BUILD)/ckpt

.PHONY: build-ckpt test-ckpt synth-ckpt
build-ckpt:
	@mkdir -p $(CKPT_DIR)
	@$(SIM_CC) --binary --timing --assert -j $(JOBS) -Wno-fatal -Mdir $(CKPT_DIR)/obj \
	  --top-module thb_ckpt_tb -f dv/ckpt/ckpt.f dv/ckpt/thb_ckpt_tb.sv -o ckpt_sim \
	  > $(CKPT_DIR)/build.log 2>&1 \
	  || { tail -30 $(CKPT_DIR)/build.log; echo "FAIL ckpt build"; exit 1; }

test-ckpt: build-ckpt
	@fail=0; while read test seed; do \
	  log=$(CKPT_DIR)/$$test.$$seed.log; \
	  $(CKPT_DIR)/obj/ckpt_sim +test=$$test +verilator+seed+$$seed > $$log 2>&1 \
	    && grep -q "^PASS $$test" $$log && echo "PASS ckpt $$test seed=$$seed" \
	    || { fail=1; echo "FAIL ckpt $$test seed=$$seed"; [ -z "$(FIRST_FAIL)" ] || break; }; \
	done < <(grep -v '^#' dv/ckpt/tests.list); exit $$fail

# Synthesis of the unit alone at the ASAP7 slow corner
synth-ckpt:
	$(call SYNTH_RUN,thb_ckpt,$(SYNTH_COMMON) -f rtl/ckpt.f)
