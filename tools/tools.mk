# Commands of the simulator, the synthesis tool and its elaboration check.
# The Makefile names only these variables.

# C++ harness builds (takes Verilator's options)
SIM_CC := poppy verilate

# SystemVerilog benches: compile and run at once, exit 1 on $error
SIM_SV := poppy sim

# Elaboration check: refuses latches, loops, undriven and multiply driven nets
ELAB_CHECK := gatesyn lint --rules chip --no-latches --blackbox thb_clock_gate \
  --ours $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v \
  --ours $(BUILD)/elab/cells.v

# The test mux's cells, taken alone from the kit's models: their files each
# define the same primitives as the sequential one, which lint refuses twice
ELAB_CELLS := INVBUF:INVx1_ASAP7_75t_R AO:AO22x1_ASAP7_75t_R

elab: $(BUILD)/elab/cells.v
$(BUILD)/elab/cells.v: tools/tools.mk
	@mkdir -p $(@D)
	@for entry in $(ELAB_CELLS); do \
	  awk -v cell=$${entry#*:} '$$1 == "module" && $$2 == cell { keep = 1 } keep { print } /^endmodule/ { keep = 0 }' \
	    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_$${entry%%:*}_RVT_TT_201020.v; \
	done > $@
