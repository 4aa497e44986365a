# ==============================================================================
# unit.mk
# Reset and load test of the voted register and array
# ==============================================================================

TMR_BUILD := $(BUILD_DIR)/tmr
TMR_FILES := dv/unit/tmr/tb.f
TMR_VLT   := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style

UNIT_TESTS += test-unit-tmr

.PHONY: test-unit-tmr

# run LOG SEED ARGS: simulator run that must reach the end of the sequence
define tmr_sim
	$(SIM_RUN) -f $(TMR_FILES) --top tb_tmr $(SIM_SEED) $(2) $(3) > $(TMR_BUILD)/$(1).log 2>&1 \
	  || { tail -20 $(TMR_BUILD)/$(1).log; exit 1; }
	grep -q "tmr tb: done" $(TMR_BUILD)/$(1).log
endef

# The second run starts every register from a random value instead of x, and
# the third runs in Verilator, so the checker runs in both simulators.
test-unit-tmr:
	@mkdir -p $(TMR_BUILD)
	$(call tmr_sim,sim_1,1,)
	$(call tmr_sim,sim_random_2,2,$(call SIM_RAND_INIT,2,tb_tmr))
	$(TMR_VLT) -f $(TMR_FILES) --top-module tb_tmr -Mdir $(TMR_BUILD)/vlt > $(TMR_BUILD)/vlt_build.log 2>&1 \
	  || { tail -20 $(TMR_BUILD)/vlt_build.log; exit 1; }
	$(TMR_BUILD)/vlt/Vtb_tmr +verilator+seed+3 > $(TMR_BUILD)/vlt_3.log 2>&1 \
	  || { tail -20 $(TMR_BUILD)/vlt_3.log; exit 1; }
	grep -q "tmr tb: done" $(TMR_BUILD)/vlt_3.log
	@echo "test-unit-tmr passed"
