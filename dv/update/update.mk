# Update engine testbench and its reference model self-test.
# Included by the Makefile, which sets BUILD, JOBS, SIM_CC and LINT_WAIVERS.

UPDATE_DIR ?= $(BUILD)/vupdate
UPDATE_SIM ?= $(SIM_CC)
UPDATE_FILES ?= dv/update/tb_update.f

# Runs that fail on an open design issue (see dv/update/README.rst); they
# still run and print their result, but do not fail the suite
UPDATE_KNOWN ?=

UPDATE_REF_SOURCES := dv/ref/thb_ref.cpp dv/ref/population.cpp dv/ref/heap_image.cpp \
  dv/ref/update_ref.cpp
UPDATE_SOURCES := dv/update/update_bench.cpp dv/update/update_tests.cpp $(UPDATE_REF_SOURCES) \
  dv/tb/axi_dram.cpp
UPDATE_CFLAGS := -std=c++17 -O1 -I$(CURDIR)/dv/ref -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/update

.PHONY: build-update test-update

$(UPDATE_DIR)/update_ref_test: $(UPDATE_REF_SOURCES) dv/update/update_ref_test.cpp $(wildcard dv/ref/*.h)
	@mkdir -p $(@D)
	@$(CXX) -std=c++17 -O2 -Wall -Idv/ref -o $@ $(UPDATE_REF_SOURCES) dv/update/update_ref_test.cpp

# The simulator's own make rebuilds only what changed, so it runs every time
build-update: $(UPDATE_DIR)/update_ref_test
	@$(UPDATE_SIM) --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	  -Wno-fatal --top-module tb_update_top -Mdir $(UPDATE_DIR)/obj -f $(UPDATE_FILES) \
	  $(LINT_WAIVERS) -CFLAGS "$(UPDATE_CFLAGS)" $(UPDATE_SOURCES) -o tb_update \
	  > $(UPDATE_DIR)/build.log 2>&1 || { tail -30 $(UPDATE_DIR)/build.log; echo "FAIL update build"; exit 1; }

test-update: build-update
	@FIRST_FAIL="$(FIRST_FAIL)" dv/update/run_tests.sh $(UPDATE_DIR) $(JOBS) "$(UPDATE_KNOWN)" dv/update/tests.list
