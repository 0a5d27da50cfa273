# Recovery unit: SystemVerilog bench built as a program by the simulator's
# harness build. Included by the Makefile, which sets BUILD, JOBS, SIM_CC,
# FIRST_FAIL and SYNTH_RUN.

RECOVER_DIR ?= $(BUILD)/recover
RECOVER_RTL := rtl/ckpt/thb_recover_stream.sv rtl/ckpt/thb_recover_scan.sv rtl/ckpt/thb_recover_place.sv rtl/ckpt/thb_recover_replay.sv \
  rtl/ckpt/thb_recover_load.sv rtl/ckpt/thb_recover.sv

.PHONY: build-recover test-recover synth-recover
build-recover:
	@mkdir -p $(RECOVER_DIR)
	@$(SIM_CC) --binary --timing --assert -j $(JOBS) -Wno-fatal -Mdir $(RECOVER_DIR)/obj \
	  --top-module thb_recover_tb -f dv/recover/recover.f dv/recover/thb_recover_tb.sv -o recover_sim \
	  > $(RECOVER_DIR)/build.log 2>&1 \
	  || { tail -30 $(RECOVER_DIR)/build.log; echo "FAIL recover build"; exit 1; }

test-recover: build-recover
	@fail=0; while read test seed; do \
	  log=$(RECOVER_DIR)/$$test.$$seed.log; \
	  $(RECOVER_DIR)/obj/recover_sim +test=$$test +verilator+seed+$$seed > $$log 2>&1 \
	    && grep -q "^PASS $$test" $$log && echo "PASS recover $$test seed=$$seed" \
	    || { fail=1; echo "FAIL recover $$test seed=$$seed"; [ -z "$(FIRST_FAIL)" ] || break; }; \
	done < <(grep -v '^#' dv/recover/tests.list); exit $$fail

synth-recover:
	$(call SYNTH_RUN,thb_recover,$(SYNTH_COMMON) $(RECOVER_RTL))
