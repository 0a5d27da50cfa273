# Formal proofs: every task of formal/README.rst, longest first, at most
# FORMAL_JOBS at a time. A task passes only when sby exits with 0, so a
# failed, undecided or timed-out task fails the target.
FORMAL_OUT := $(abspath $(BUILD))/formal
FORMAL_JOBS ?= $(JOBS)
FORMAL_TASKS := thb_fe:simple thb_fe:order thb_heap:bmc thb_dcache_cas:bmc thb_update_cas:bmc \
  thb_fe_lock:prove thb_update_cas:cover thb_update_reloc:cover thb_dcache_cas:cover \
  thb_update_reloc:bmc thb_fe_lock:cover

# Each task times out by the wall clock (540 s), so no more of them run than
# there are job slots, and the other long targets run at a lower priority.
.PHONY: formal
formal:
	@mkdir -p $(FORMAL_OUT)
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(FORMAL_JOBS) -I{} formal/run_task.sh $(FORMAL_OUT) {} \
	  | tee $(FORMAL_OUT)/results.txt
	@! grep -q '^FAIL' $(FORMAL_OUT)/results.txt
