# Mixed trace: bits per mapped LU once scrub has settled. Included by the
# Makefile after dv/top/top.mk, whose build-top it uses. The 64-LB trace runs
# for over an hour in the simulator, so it stays out of the suite.
# MIXED_TRACE_ARGS=+lbs=16 gives a run of about a quarter of that.

MIXED_TRACE_SEED ?= 1
MIXED_TRACE_ARGS ?=
MIXED_TRACE_LOG = $(TOP_DIR)/logs/mixed_trace.$(MIXED_TRACE_SEED).log

.PHONY: mixed-trace
mixed-trace: build-top
	mkdir -p $(TOP_DIR)/logs
	$(TOP_DIR)/obj/tb_top +test=mixed_trace +seed=$(MIXED_TRACE_SEED) $(MIXED_TRACE_ARGS) \
	  > $(MIXED_TRACE_LOG); \
	  status=$$?; grep -E "bits per mapped LU|sizes:|^PASS|^FAIL" $(MIXED_TRACE_LOG); \
	  exit $$status
