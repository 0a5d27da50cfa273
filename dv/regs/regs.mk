# Register unit: more seeds of the randomized tests, after the ones in tests.list
REGS_SEEDS ?= 4 5 6 7 8
REGS_SEED_TESTS := regs_map regs_irq regs_counters regs_reset regs_random regs_cmd regs_timers

.PHONY: test-regs-seeds
test-regs-seeds: build-regs
	@fail=0; for test in $(REGS_SEED_TESTS); do for seed in $(REGS_SEEDS); do \
	  $(BUILD)/regs/obj/regs_sim +test=$$test +seed=$$seed > $(BUILD)/regs/$$test.$$seed.log 2>&1 || fail=1; \
	  tail -n 1 $(BUILD)/regs/$$test.$$seed.log; \
	done; done; exit $$fail
