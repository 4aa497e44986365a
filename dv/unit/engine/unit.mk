# ==============================================================================
# unit.mk
# Engine unit test: mrn_sc, mrn_list and mrn_sel with the bit-true model
# ==============================================================================

ENG_BUILD  := $(BUILD_DIR)/engine
ENG_LIST   := dv/unit/engine/files.f
ENG_MODEL  := dv/model/mrn_model_dpi.cpp dv/model/mrn_model.cpp
ENG_TIME   := --timescale 1ns/1ps
ENG_SEEDS  := 1 2
ENG_VLT    := verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
              -Wno-lint -Wno-style $(ENG_TIME) -CFLAGS "-std=c++17 -O1" -j 4

UNIT_TESTS += test-unit-engine

.PHONY: test-unit-engine

# Every run must print PASS; the simulator also exits non-zero on a failed
# assertion or $error.
test-unit-engine:
	mkdir -p $(ENG_BUILD)
	set -e; for seed in $(ENG_SEEDS); do \
	  $(SIM_RUN) +define+MRN_BUILD_LARGE -f $(ENG_LIST) $(ENG_MODEL) --top tb $(ENG_TIME) \
	    $(SIM_SEED) $$seed +jobs=40 > $(ENG_BUILD)/sim_large_$$seed.log 2>&1; \
	  grep -q 'PASS test-unit-engine' $(ENG_BUILD)/sim_large_$$seed.log; \
	done
	$(SIM_RUN) +define+MRN_BUILD_SMALL -f $(ENG_LIST) $(ENG_MODEL) --top tb $(ENG_TIME) \
	  $(SIM_SEED) 3 +jobs=40 > $(ENG_BUILD)/sim_small_3.log 2>&1
	grep -q 'PASS test-unit-engine' $(ENG_BUILD)/sim_small_3.log
	$(SIM_RUN) +define+MRN_BUILD_LARGE -f $(ENG_LIST) $(ENG_MODEL) --top tb $(ENG_TIME) \
	  $(SIM_SEED) 4 +jobs=20 $(call SIM_RAND_INIT,4,mrn_sc) > $(ENG_BUILD)/sim_rand_4.log 2>&1
	grep -q 'PASS test-unit-engine' $(ENG_BUILD)/sim_rand_4.log
	$(ENG_VLT) +define+MRN_BUILD_LARGE --top-module tb -f $(ENG_LIST) $(abspath $(ENG_MODEL)) \
	  --Mdir $(ENG_BUILD)/vlt > $(ENG_BUILD)/vlt_build.log 2>&1
	$(ENG_BUILD)/vlt/Vtb +verilator+seed+5 +jobs=40 \
	  +verilator+coverage+file+$(ENG_BUILD)/cov_engine.dat > $(ENG_BUILD)/vlt_run.log 2>&1
	grep -q 'PASS test-unit-engine' $(ENG_BUILD)/vlt_run.log
	grep 'occupancy N=1024' $(ENG_BUILD)/vlt_run.log
