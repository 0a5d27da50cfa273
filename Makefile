# Thuban-FTL: lint, tests and checks
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

LINT_WAIVERS := rtl/common/thb_lint.vlt
MODELS_F := dv/models.f

# Shipped builds: top module and its file list
SHIPPED := thb_top:rtl/thb_top.f

.PHONY: all lint elab test model clean
all: lint test elab

TESTS := test-common
test: $(TESTS)

# Common cells: SystemVerilog benches
COMMON_BENCHES := thb_fifo_tb thb_skid_tb thb_rr_arb_tb thb_secded_tb thb_ram_tb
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
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "lint $$top: verilator"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) --top-module $$top -f $(MODELS_F) -f $$list; \
	  echo "lint $$top: slang"; \
	  slang -q --top $$top -f $(MODELS_F) -f $$list; \
	done

elab:
	$(ELAB_CHECK) --top thb_top $(addprefix --ours ,$(shell grep -v '^[#+]' $(MODELS_F))) -f rtl/thb_top.f

model:
	model/run.sh

clean:
	rm -rf $(BUILD)
