# Equivalence of each routed unit to its RTL with eqcheck. equiv-UNIT takes
# the netlist of layout-UNIT and the synthesis stages of synth-UNIT as hints,
# and passes only on exit 0 (1 is a difference, 2 no answer).

EQUIV_WALL_S ?= 7200
EQUIV_THREADS ?= 3
EQUIV_DIR = $(abspath $(BUILD)/equiv/$(1))

# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so everything is copied one folder below the job.
define EQUIV_RUN
@test -s $(call LAYOUT_RESULTS,$(1))/6_final.v || { echo "FAIL $(1): no routed netlist, run make layout-$(1)"; exit 1; }
@test -d $(BUILD)/synth/thb_$(1)/stages -a -s $(BUILD)/synth/thb_$(1)/sources.txt || \
  { echo "FAIL $(1): no synthesis stages or sources, run make synth-$(1)"; exit 1; }
rm -rf $(call EQUIV_DIR,$(1))
mkdir -p $(call EQUIV_DIR,$(1))/in
TMPDIR=/tmp gatesyn ref --top thb_$(1) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  -o $(call EQUIV_DIR,$(1))/in/ref.v --findings $(call EQUIV_DIR,$(1))/findings.txt \
  $$(cat $(BUILD)/synth/thb_$(1)/sources.txt) > $(call EQUIV_DIR,$(1))/ref.log 2>&1 || \
  { tail -20 $(call EQUIV_DIR,$(1))/ref.log; echo "FAIL $(1): reference"; exit 1; }
cp $(call LAYOUT_RESULTS,$(1))/6_final.v $(call EQUIV_DIR,$(1))/in/net.v
cp -rL $(BUILD)/synth/thb_$(1)/stages $(call EQUIV_DIR,$(1))/in/stages
cp $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS) $(call EQUIV_DIR,$(1))/in/
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: 'thb_$(1)'"; \
  echo "verilog_design2_top: 'thb_$(1)'"; \
  echo "liberty_files: [$(subst $(space),$(comma)$(space),$(strip $(foreach lib,$(notdir $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)),'in/$(lib)')))]"; \
  echo "mode: replace"; \
  echo "golden_x: free"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk_i']"; \
  echo "hints: ['in/stages']"; \
  echo "budget_wall_s: $(EQUIV_WALL_S)"; \
  echo "threads: $(EQUIV_THREADS)"; \
  echo "report_json: 'report.json'"; \
  echo "log_file: 'eqcheck.log'"; } > $(call EQUIV_DIR,$(1))/job.yaml
cd $(call EQUIV_DIR,$(1)) && nice -n 10 eqcheck --config job.yaml > run.log 2>&1; status=$$?; \
  tail -5 run.log; \
  if [ $$status -eq 0 ]; then echo "PASS $(1): routed netlist equal to RTL"; \
  else echo "FAIL $(1): equivalence exit $$status"; exit 1; fi
endef

empty :=
space := $(empty) $(empty)
comma := ,

.PHONY: equiv
equiv-%:
	$(call EQUIV_RUN,$*)

# A layout named on the same command line runs first, as for layout-UNIT
$(foreach unit,$(patsubst layout-%,%,$(filter layout-%,$(MAKECMDGOALS))),$(eval equiv-$(unit): | layout-$(unit)))

equiv:
	@fail=0; for unit in $(LAYOUT_UNITS); do $(MAKE) equiv-$$unit || fail=1; done; exit $$fail
