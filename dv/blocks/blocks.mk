# Block table: C++ harness with the descriptor cache, AXI master and DRAM model
BLOCKS_OBJ := $(BUILD)/blocks/obj
.PHONY: build-blocks test-blocks synth-blocks
build-blocks:
	@mkdir -p $(BUILD)/blocks
	@$(SIM_CC) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Mdir $(BLOCKS_OBJ) --top-module tb_blocks_top -f dv/blocks/tb_blocks.f $(LINT_WAIVERS) \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/blocks" \
	  dv/blocks/blocks_tests.cpp dv/blocks/blocks_bench.cpp dv/tb/axi_dram.cpp -o simv \
	  > $(BUILD)/blocks/build.log 2>&1 || { tail -30 $(BUILD)/blocks/build.log; echo "FAIL blocks build"; exit 1; }

test-blocks: build-blocks
	@fail=0; while read test seed; do \
	  $(BLOCKS_OBJ)/simv $$test $$seed > $(BUILD)/blocks/$$test.$$seed.log 2>&1 || { fail=1; [ -z "$(FIRST_FAIL)" ] || break; }; \
	  tail -n 1 $(BUILD)/blocks/$$test.$$seed.log; \
	done < <(grep -v '^#' dv/blocks/tests.list); exit $$fail

# Synthesis of the unit alone at the ASAP7 slow corner
synth-blocks:
	$(call SYNTH_RUN,thb_blocks,+incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f -f rtl/blocks.f)

# Elaboration check of the unit alone: no latch, loop, undriven or multiply driven net
.PHONY: elab-blocks
elab-blocks:
	$(ELAB_CHECK) --top thb_blocks $(addprefix --ours ,$(shell grep -v '^[#+]' $(MODELS_F))) \
	  +incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f -f rtl/blocks.f
