# ==============================================================================
# list_sweep.mk
# Longer seed sweep of the list decoding tests
# ==============================================================================

LIST_SWEEP_DIR   := $(TB_BUILD)/list_sweep
LIST_SWEEP_SEEDS ?= 2 3 4 5 6 7 8 9 10 11
LIST_SWEEP_TESTS ?= $(filter-out list_tie,$(TB_TESTS_LIST))
LIST_SWEEP_JOBS  ?= 600

.PHONY: list-sweep

# ------------------------------------------------------------------------------
# Every build, simulator, seed and test; LIST_JOBS raises the random job counts
# ------------------------------------------------------------------------------
# A Verilator run passes as in test-top, with no assertion message in its log.
list-sweep: $(if $(filter vlt,$(TB_SIMS)),$(foreach b,$(TB_BUILDS),$(TB_BUILD)/$(b)/vlt/Vtb_top))
	@mkdir -p $(LIST_SWEEP_DIR); failed=0; \
	for build in $(TB_BUILDS); do for seed in $(LIST_SWEEP_SEEDS); do for test in $(LIST_SWEEP_TESTS); do \
	  log=$(LIST_SWEEP_DIR)/$$build.$$test.$$seed; \
	  if echo " $(TB_SIMS) " | grep -q " sim "; then \
	    if timeout $(TB_TIMEOUT) $(SIM_RUN) -f $(subst %,$$build,$(TB_RTL)) -f $(TB_CHK) -f $(TB_FILES) \
	         $(TB_MODEL) --top tb_top $(SIM_SEED) $$seed +SEED=$$seed +TEST=$$test \
	         +LIST_JOBS=$(LIST_SWEEP_JOBS) > $$log.sim.log 2>&1 && grep -q "TEST $$test PASS" $$log.sim.log; \
	    then echo "$$build sim $$test seed $$seed: PASS"; \
	    else echo "$$build sim $$test seed $$seed: FAIL"; failed=$$((failed + 1)); fi; \
	  fi; \
	  if echo " $(TB_SIMS) " | grep -q " vlt "; then \
	    if timeout $(TB_TIMEOUT) $(TB_BUILD)/$$build/vlt/Vtb_top +SEED=$$seed +TEST=$$test \
	         +LIST_JOBS=$(LIST_SWEEP_JOBS) +verilator+seed+$$seed +verilator+error+limit+1000 \
	         +verilator+coverage+file+$$log.dat > $$log.vlt.log 2>&1 && \
	       grep -q "TEST $$test PASS" $$log.vlt.log && ! grep -q "%Error" $$log.vlt.log; \
	    then echo "$$build vlt $$test seed $$seed: PASS"; \
	    else echo "$$build vlt $$test seed $$seed: FAIL"; failed=$$((failed + 1)); fi; \
	  fi; \
	done; done; done; \
	echo "list sweep: $$failed runs failed"; test $$failed -eq 0
