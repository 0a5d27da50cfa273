# Netlist simulation of the synthesized block with the kit's cell models.
# netsim-reset runs dv/top/thb_top_reset_tb.sv in poppy sim from unknown
# values (four states, no specify paths); netsim-top builds the C++ harness of
# dv/top on the netlist through poppy verilate and runs one top-level test.

NETSIM_NETLIST ?= $(BUILD)/synth/thb_top/thb_top.v
NETSIM_CELLS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
NETSIM_DIR := $(BUILD)/netsim
NETSIM_TEST ?= write_basic
NETSIM_JOBS ?= 3

.PHONY: netsim netsim-reset netsim-top build-netsim-top
netsim: netsim-reset netsim-top

netsim-reset:
	@test -s $(NETSIM_NETLIST) || { echo "FAIL netsim-reset: no netlist, run make synth-top"; exit 1; }
	@mkdir -p $(NETSIM_DIR)
	$(SIM_SV) -nospecify --threads $(NETSIM_JOBS) -f $(MODELS_F) $(NETSIM_CELLS) $(NETSIM_NETLIST) \
	  rtl/thb_pkg.sv dv/top/thb_top_reset_tb.sv --top thb_top_reset_tb --seed $(SEED) \
	  > $(NETSIM_DIR)/reset.log 2>&1 || { tail -20 $(NETSIM_DIR)/reset.log; echo "FAIL netsim-reset"; exit 1; }
	@tail -1 $(NETSIM_DIR)/reset.log

# The cell models' timing checks and paths mean nothing without delays, so
# their warnings are off.
build-netsim-top:
	@test -s $(NETSIM_NETLIST) || { echo "FAIL netsim-top: no netlist, run make synth-top"; exit 1; }
	@mkdir -p $(NETSIM_DIR)
	$(SIM_CC) --cc --exe --build -j $(NETSIM_JOBS) --vpi -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-assign unique --x-initial unique --top-module thb_top -Mdir $(NETSIM_DIR)/obj \
	  -f $(MODELS_F) $(NETSIM_CELLS) $(NETSIM_NETLIST) -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS "$(TOP_LDLIBS)" \
	  $(TOP_SOURCES) -o tb_top > $(NETSIM_DIR)/build.log 2>&1 || \
	  { tail -30 $(NETSIM_DIR)/build.log; echo "FAIL netsim-top build"; exit 1; }

netsim-top: build-netsim-top
	$(NETSIM_DIR)/obj/tb_top +test=$(NETSIM_TEST) +seed=$(SEED) > $(NETSIM_DIR)/$(NETSIM_TEST).log 2>&1; \
	  status=$$?; tail -3 $(NETSIM_DIR)/$(NETSIM_TEST).log; exit $$status
