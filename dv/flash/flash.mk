# Flash command unit and format: SystemVerilog benches built as programs by
# the simulator's harness build. Included by the Makefile, which sets BUILD,
# JOBS and SIM_CC.

FLASH_DIR ?= $(BUILD)/flash
FLASH_BENCHES := flash format

.PHONY: build-flash test-flash
build-flash:
	@mkdir -p $(FLASH_DIR)
	@for bench in $(FLASH_BENCHES); do \
	  $(SIM_CC) --binary --timing --assert -j $(JOBS) -Wno-fatal -Mdir $(FLASH_DIR)/obj_$$bench \
	    --top-module thb_$${bench}_tb -f dv/flash/$$bench.f dv/flash/thb_$${bench}_tb.sv -o $${bench}_sim \
	    > $(FLASH_DIR)/build_$$bench.log 2>&1 \
	    || { tail -30 $(FLASH_DIR)/build_$$bench.log; echo "FAIL $$bench build"; exit 1; }; \
	done

test-flash: build-flash
	@fail=0; while read bench test seed; do \
	  log=$(FLASH_DIR)/$$bench.$$test.$$seed.log; \
	  $(FLASH_DIR)/obj_$$bench/$${bench}_sim +test=$$test +verilator+seed+$$seed > $$log 2>&1 \
	    && grep -q "^PASS $$test" $$log && echo "PASS $$bench $$test seed=$$seed" \
	    || { fail=1; echo "FAIL $$bench $$test seed=$$seed"; [ -z "$(FIRST_FAIL)" ] || break; }; \
	done < <(grep -v '^#' dv/flash/tests.list); exit $$fail

# Synthesis of the flash command unit, format and timers, as the Makefile does
# for the other units
CTRL_SYNTH_UNITS := flash format timers
SYNTH_FILES_flash := $(SYNTH_COMMON) -f rtl/flash.f
SYNTH_FILES_format := $(SYNTH_COMMON) -f rtl/ckpt.f
SYNTH_FILES_timers := $(SYNTH_COMMON) -f rtl/regs.f

.PHONY: $(addprefix synth-,$(CTRL_SYNTH_UNITS))
$(addprefix synth-,$(CTRL_SYNTH_UNITS)): synth-%:
	$(call SYNTH_RUN,thb_$*,$(SYNTH_FILES_$*))
