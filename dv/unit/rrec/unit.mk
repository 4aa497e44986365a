# ==============================================================================
# unit.mk
# Rate recovery unit test under both simulators
# ==============================================================================

RREC_BUILD := $(BUILD_DIR)/rrec
RREC_LIST  := dv/unit/rrec/tb_rrec.f
RREC_MODEL := dv/model/mrn_model_dpi.cpp dv/model/mrn_model.cpp
RREC_SEEDS := 1 2 3
RREC_VLT   := verilator --binary --timing --assert -Wno-fatal --top-module tb_rrec \
              -CFLAGS "-std=c++17 -O1" -j 4

UNIT_TESTS += test-unit-rrec

.PHONY: test-unit-rrec

# Every run must print PASS; the simulator also exits non-zero on a failed
# assertion or $error.
test-unit-rrec:
	mkdir -p $(RREC_BUILD)
	set -e; for seed in $(RREC_SEEDS); do \
	  $(SIM_RUN) -f $(RREC_LIST) $(RREC_MODEL) --top tb_rrec $(SIM_SEED) $$seed \
	    > $(RREC_BUILD)/sim_large_$$seed.log 2>&1; \
	  grep -q 'PASS tb_rrec' $(RREC_BUILD)/sim_large_$$seed.log; \
	done
	$(SIM_RUN) +define+MRN_BUILD_SMALL -f $(RREC_LIST) $(RREC_MODEL) --top tb_rrec $(SIM_SEED) 4 \
	  > $(RREC_BUILD)/sim_small_4.log 2>&1
	grep -q 'PASS tb_rrec' $(RREC_BUILD)/sim_small_4.log
	$(SIM_RUN) -f $(RREC_LIST) $(RREC_MODEL) --top tb_rrec $(SIM_SEED) 5 \
	  $(call SIM_RAND_INIT,5,mrn_rrec) > $(RREC_BUILD)/sim_rand_5.log 2>&1
	grep -q 'PASS tb_rrec' $(RREC_BUILD)/sim_rand_5.log
	$(RREC_VLT) -f $(RREC_LIST) $(abspath $(RREC_MODEL)) --Mdir $(RREC_BUILD)/vlt \
	  > $(RREC_BUILD)/vlt_build.log 2>&1
	$(RREC_BUILD)/vlt/Vtb_rrec +verilator+seed+1 > $(RREC_BUILD)/vlt_run.log 2>&1
	grep -q 'PASS tb_rrec' $(RREC_BUILD)/vlt_run.log
	grep -h MEASURE $(RREC_BUILD)/sim_large_1.log
