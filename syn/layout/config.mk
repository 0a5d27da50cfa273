# Layout of one unit of Thuban-FTL in the stock flow on ASAP7.
# LAYOUT_TOP names the module, LAYOUT_NETLIST its synthesized netlist.

LAYOUT_HOME := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(LAYOUT_TOP)
export DESIGN_NICKNAME = $(LAYOUT_TOP)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(abspath $(LAYOUT_HOME)/../thb.sdc)

# Port delays from the clock at our registers, corner by corner (thb.sdc)
export THB_PORTS_AT_TREE = 1

# Slow corner for sizing and setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Every macro that the RAM wrappers can place; a unit reads those it lacks
# without harm
LAYOUT_MACROS = fakeram7_128x64 fakeram7_2048x39 fakeram7_256x256 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x256 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# A 10 um halo moved the router's violations at the register files' pins to
# other macros and raised their count (syn/README.rst), so we keep 2 um.
export MACRO_PLACE_HALO = 2 2
# Register-file pin edges on the M5 grid, with no pin vias inside them
export POST_MACRO_PLACE_TCL = $(abspath $(LAYOUT_HOME)/macro_edges.tcl)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 45
export PLACE_DENSITY_LB_ADDON ?= 0.2

# Units have wide ports (the flash command unit 7,763 pins on a core of
# 78 um), so pins take every track on two layers each way
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Repair every endpoint, not only the worst ones
export TNS_END_PERCENT = 100

# On the checkpoint unit's extracted wires, repair to zero hold slack ended
# 0.8 ps short at both corners, so that unit repairs hold with a margin
ifeq ($(LAYOUT_TOP),thb_ckpt)
export HOLD_SLACK_MARGIN = 5
endif

# Reset timing after placement, sign-off report at the end
export PRE_CTS_TCL = $(abspath $(LAYOUT_HOME)/reset_timing.tcl)
export POST_FINAL_REPORT_TCL = $(abspath $(LAYOUT_HOME)/signoff.tcl)
