# Synthesis at the ASAP7 slow corner (RVT, NLDM), one gatesyn run per top.
# $(call SYNTH_RUN,TOP,SOURCES) writes the netlist and reports to
# $(BUILD)/synth/TOP. SOURCES takes file-list words (files, -f LIST).

SYNTH_SDC ?= syn/thb.sdc
SYNTH_THREADS ?= $(JOBS)
SYNTH_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM

# Cells, then the macros that the RAM wrappers can place. The first file sets
# the time unit (ps), and the macro files are in ns.
SYNTH_CELL_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACROS = $(basename $(notdir $(shell grep -v '^[#+]' $(MODELS_F))))
SYNTH_MACRO_LIBS = $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))

define SYNTH_RUN
@mkdir -p $(BUILD)/synth/$(1)
@echo '$(2)' > $(BUILD)/synth/$(1)/sources.txt
TMPDIR=/tmp gatesyn tools/synth.tcl $(1) $(BUILD)/synth/$(1) $(SYNTH_SDC) '$(2)' $(SYNTH_THREADS) \
  $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) 2>&1 | tee $(BUILD)/synth/$(1)/synth.log
@grep -h 'FLOW-04[0-6]' $(BUILD)/synth/$(1)/synth.log >> $(BUILD)/synth/$(1)/summary.rpt
@python3 tools/synth_check.py $(BUILD)/synth/$(1) $(1) syn/README.rst
endef
