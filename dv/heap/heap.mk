# Heap allocator testbench and synthesis. Included by the Makefile, which sets
# BUILD, JOBS, SIM_CC, LINT_WAIVERS and FIRST_FAIL.

HEAP_DIR := $(BUILD)/heap
HEAP_SOURCES := dv/heap/heap_tests.cpp dv/heap/heap_bench.cpp dv/tb/axi_dram.cpp

.PHONY: build-heap test-heap synth-heap
build-heap:
	@mkdir -p $(HEAP_DIR)
	@$(SIM_CC) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Mdir $(HEAP_DIR)/obj --top-module tb_heap_top -f dv/heap/tb_heap.f $(LINT_WAIVERS) \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/heap" \
	  $(HEAP_SOURCES) -o heap_sim \
	  > $(HEAP_DIR)/build.log 2>&1 || { tail -30 $(HEAP_DIR)/build.log; echo "FAIL heap build"; exit 1; }

test-heap: build-heap
	@fail=0; while read test seed; do \
	  $(HEAP_DIR)/obj/heap_sim $$test $$seed > $(HEAP_DIR)/$$test.$$seed.log 2>&1 || { fail=1; [ -z "$(FIRST_FAIL)" ] || break; }; \
	  tail -n 1 $(HEAP_DIR)/$$test.$$seed.log; \
	done < <(grep -v '^#' dv/heap/tests.list); exit $$fail

synth-heap:
	$(call SYNTH_RUN,thb_heap,+incdir+rtl/common rtl/thb_pkg.sv -f rtl/common.f -f rtl/heap.f)
