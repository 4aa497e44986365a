# ==============================================================================
# unit.mk
# Construction unit test and construction-encoder chain test
# ==============================================================================

CONS_BUILD    := $(BUILD_DIR)/consenc
CONS_LIST     := dv/unit/cons/cons_tb.f
CONS_ENC_LIST := dv/unit/cons/enc_tb.f
CONS_MODEL    := dv/model/mrn_model_dpi.cpp dv/model/mrn_model.cpp
CONS_SEEDS    := 1 2 3
CONS_CASES    := $(CONS_BUILD)/construction.lst
CONS_ARGS     := +CASES=$(CONS_CASES)
CONS_VLT      := verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint \
                 -Wno-style -CFLAGS "-std=c++17 -O1" -j 4

UNIT_TESTS += test-unit-cons

.PHONY: test-unit-cons

# Every run must print PASS; the simulator also exits non-zero on a failed
# assertion or $error.
test-unit-cons:
	mkdir -p $(CONS_BUILD)
	ls dv/tests/cases/construction_*.txt > $(CONS_CASES)
	set -e; for seed in $(CONS_SEEDS); do \
	  $(SIM_RUN) -f $(CONS_LIST) $(CONS_MODEL) --top tb $(CONS_ARGS) $(SIM_SEED) $$seed \
	    > $(CONS_BUILD)/sim_large_$$seed.log 2>&1; \
	  grep -q 'PASS tb_cons' $(CONS_BUILD)/sim_large_$$seed.log; \
	  $(SIM_RUN) -f $(CONS_ENC_LIST) $(CONS_MODEL) --top tb_enc $(SIM_SEED) $$seed \
	    > $(CONS_BUILD)/enc_large_$$seed.log 2>&1; \
	  grep -q 'PASS tb_enc' $(CONS_BUILD)/enc_large_$$seed.log; \
	done
	$(SIM_RUN) +define+MRN_BUILD_SMALL -f $(CONS_LIST) $(CONS_MODEL) --top tb $(CONS_ARGS) $(SIM_SEED) 4 \
	  > $(CONS_BUILD)/sim_small_4.log 2>&1
	grep -q 'PASS tb_cons' $(CONS_BUILD)/sim_small_4.log
	$(SIM_RUN) +define+MRN_BUILD_SMALL -f $(CONS_ENC_LIST) $(CONS_MODEL) --top tb_enc $(SIM_SEED) 4 \
	  > $(CONS_BUILD)/enc_small_4.log 2>&1
	grep -q 'PASS tb_enc' $(CONS_BUILD)/enc_small_4.log
	$(SIM_RUN) -f $(CONS_LIST) $(CONS_MODEL) --top tb $(CONS_ARGS) $(SIM_SEED) 5 \
	  $(call SIM_RAND_INIT,5,mrn_cons) > $(CONS_BUILD)/sim_rand_5.log 2>&1
	grep -q 'PASS tb_cons' $(CONS_BUILD)/sim_rand_5.log
	$(SIM_RUN) -f $(CONS_ENC_LIST) $(CONS_MODEL) --top tb_enc $(SIM_SEED) 5 \
	  $(call SIM_RAND_INIT,5,mrn_enc) > $(CONS_BUILD)/enc_rand_5.log 2>&1
	grep -q 'PASS tb_enc' $(CONS_BUILD)/enc_rand_5.log
	$(CONS_VLT) --top-module tb -f $(CONS_LIST) $(abspath $(CONS_MODEL)) --Mdir $(CONS_BUILD)/vlt \
	  > $(CONS_BUILD)/vlt_build.log 2>&1
	$(CONS_BUILD)/vlt/Vtb +verilator+seed+1 $(CONS_ARGS) \
	  +verilator+coverage+file+$(CONS_BUILD)/cov_cons.dat > $(CONS_BUILD)/vlt_run.log 2>&1
	grep -q 'PASS tb_cons' $(CONS_BUILD)/vlt_run.log
	$(CONS_VLT) --top-module tb_enc -f $(CONS_ENC_LIST) $(abspath $(CONS_MODEL)) \
	  --Mdir $(CONS_BUILD)/vlt_enc > $(CONS_BUILD)/vlt_enc_build.log 2>&1
	$(CONS_BUILD)/vlt_enc/Vtb_enc +verilator+seed+1 \
	  +verilator+coverage+file+$(CONS_BUILD)/cov_enc.dat > $(CONS_BUILD)/vlt_enc_run.log 2>&1
	grep -q 'PASS tb_enc' $(CONS_BUILD)/vlt_enc_run.log
	grep -h MEASURE $(CONS_BUILD)/sim_large_1.log $(CONS_BUILD)/enc_large_1.log
