# Write packer: C++ harness with its own reference model, and unit synthesis.
# Included by the Makefile, which sets BUILD, JOBS, SIM_CC, MODELS_F,
# SYNTH_COMMON and SYNTH_RUN.

PACKER_DIR := $(BUILD)/packer
PACKER_SOURCES := dv/packer/packer_env.cpp dv/packer/packer_model.cpp dv/packer/packer_main.cpp

# Runs that fail on an open issue, listed in dv/packer/README.rst
PACKER_KNOWN ?=

.PHONY: build-packer test-packer synth-packer
build-packer:
	@mkdir -p $(PACKER_DIR)
	@$(SIM_CC) --cc --exe --build -j $(JOBS) --assert -O2 -Mdir $(PACKER_DIR)/obj --top-module thb_packer_tb \
	  -f $(MODELS_F) -f dv/packer/packer_tb.f -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/packer" \
	  $(PACKER_SOURCES) -o packer_sim \
	  > $(PACKER_DIR)/build.log 2>&1 || { tail -30 $(PACKER_DIR)/build.log; echo "FAIL packer build"; exit 1; }

test-packer: build-packer
	@fail=0; while read test seed; do \
	  log=$(PACKER_DIR)/$$test.$$seed.log; \
	  if $(PACKER_DIR)/obj/packer_sim +test=$$test +seed=$$seed > $$log 2>&1; then \
	    tail -n 1 $$log; \
	  elif [[ " $(PACKER_KNOWN) " == *" $$test "* ]]; then \
	    echo "KNOWN $$(tail -n 1 $$log)"; \
	  else \
	    tail -n 1 $$log; fail=1; [ -z "$(FIRST_FAIL)" ] || break; \
	  fi; \
	done < <(grep -v '^#' dv/packer/tests.list); exit $$fail

synth-packer:
	$(call SYNTH_RUN,thb_packer,$(SYNTH_COMMON) -f rtl/packer.f)
