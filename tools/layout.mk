# Layout of single units with laypnr under OpenROAD-flow-scripts, one unit at
# a time. layout-UNIT starts from the netlist of synth-UNIT, and pnr-UNIT runs
# synthesis, layout and the equivalence check of the routed netlist
# (equiv.mk). pnr runs every unit of LAYOUT_UNITS in turn. Any unit with a
# synth-UNIT target can be laid out by name.

LAYOUT_ROUTER := $(shell command -v laypnr)
LAYOUT_CORES ?= 3
LAYOUT_UNITS ?= timers axi_master regs format flash heap fe gc scrub ckpt blocks recover lookup packer update \
  dcache
LAYOUT_CONFIG := $(CURDIR)/syn/layout/config.mk

LAYOUT_DIR = $(abspath $(BUILD)/pnr/$(1))
LAYOUT_RESULTS = $(call LAYOUT_DIR,$(1))/results/asap7/thb_$(1)/base

# $(call LAYOUT_RUN,UNIT): the flow in $(BUILD)/pnr/UNIT, then the check of its
# reports. The netlist and constraints go in as the flow's synthesis results,
# and -o keeps the flow from building them again.
define LAYOUT_RUN
@test -n "$(LAYOUT_ROUTER)" || { echo "FAIL $(1): laypnr not found"; exit 1; }
@test -s $(BUILD)/synth/thb_$(1)/thb_$(1).v || { echo "FAIL $(1): no netlist, run make synth-$(1)"; exit 1; }
rm -rf $(call LAYOUT_DIR,$(1))
mkdir -p $(call LAYOUT_RESULTS,$(1))
cp $(BUILD)/synth/thb_$(1)/thb_$(1).v $(call LAYOUT_RESULTS,$(1))/1_2_yosys.v
cp syn/thb.sdc $(call LAYOUT_RESULTS,$(1))/1_2_yosys.sdc
cd $(call LAYOUT_DIR,$(1)) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL nice -n 10 \
  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(LAYOUT_CONFIG) WORK_HOME=$(call LAYOUT_DIR,$(1)) \
  OPENROAD_EXE=$(LAYOUT_ROUTER) NUM_CORES=$(LAYOUT_CORES) \
  LAYOUT_TOP=thb_$(1) LAYOUT_NETLIST=$(abspath $(BUILD)/synth/thb_$(1)/thb_$(1).v) \
  -o $(call LAYOUT_RESULTS,$(1))/1_2_yosys.v -o $(call LAYOUT_RESULTS,$(1))/1_2_yosys.sdc \
  finish > $(call LAYOUT_DIR,$(1))/flow.log 2>&1 || \
  { tail -30 $(call LAYOUT_DIR,$(1))/flow.log; echo "FAIL $(1): flow"; exit 1; }
python3 syn/layout/check.py $(call LAYOUT_DIR,$(1))/reports/asap7/thb_$(1)/base $(1)
endef

.PHONY: pnr
layout-%:
	$(call LAYOUT_RUN,$*)

# A synthesis named on the same command line runs first, so that
# "make synth-UNIT layout-UNIT" under -j lays out the new netlist
$(foreach unit,$(patsubst synth-%,%,$(filter synth-%,$(MAKECMDGOALS))),$(eval layout-$(unit): | synth-$(unit)))

# Synthesis first, then the layout and its equivalence check, in order
pnr-%:
	$(MAKE) synth-$* SYNTH_THREADS=$(LAYOUT_CORES)
	$(MAKE) layout-$*
	$(MAKE) equiv-$*

pnr:
	@fail=0; for unit in $(LAYOUT_UNITS); do $(MAKE) pnr-$$unit || fail=1; done; exit $$fail
