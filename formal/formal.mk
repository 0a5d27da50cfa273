# Formal proofs: every task of formal/README.rst, run side by side. A task
# passes only when sby exits with 0, so a failed, undecided or timed-out task
# fails the target.
FORMAL_OUT := $(abspath $(BUILD))/formal
FORMAL_TASKS := thb_fe_lock:prove thb_fe_lock:cover thb_fe:simple thb_fe:order \
  thb_dcache_cas:bmc thb_dcache_cas:cover thb_update_cas:bmc thb_update_cas:cover thb_heap:bmc

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_OUT)
	@pids=(); for job in $(FORMAL_TASKS); do \
	  IFS=: read -r file task <<< "$$job"; \
	  ( cd formal && TMPDIR=/tmp sby -f -d $(FORMAL_OUT)/$$file.$$task $$file.sby $$task \
	      > $(FORMAL_OUT)/$$file.$$task.log 2>&1 ) & pids+=($$!); \
	done; \
	fail=0; i=0; for job in $(FORMAL_TASKS); do \
	  if wait $${pids[$$i]}; then echo "PASS formal $$job"; \
	  else fail=1; echo "FAIL formal $$job"; tail -n 5 $(FORMAL_OUT)/$${job/:/.}.log; fi; \
	  i=$$((i + 1)); \
	done; exit $$fail
