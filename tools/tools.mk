# Commands of the simulator, the synthesis tool and its elaboration check.
# The Makefile names only these variables.

# C++ harness builds (takes Verilator's options)
SIM_CC := poppy verilate

# SystemVerilog benches: compile and run at once, exit 1 on $error
SIM_SV := poppy sim

# Elaboration check: refuses latches, loops, undriven and multiply driven nets
ELAB_CHECK := gatesyn lint --rules chip --no-latches --blackbox thb_clock_gate \
  --ours $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
