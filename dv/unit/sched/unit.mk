# ==============================================================================
# unit.mk
# Unit testbench of mrn_sched in the simulator and Verilator
# ==============================================================================

SCHED_DIR    := $(BUILD_DIR)/sched
SCHED_TB_F   := dv/unit/sched/tb.f
SCHED_SEEDS  := 1 2 3 4 5
SCHED_BUILDS := LARGE SMALL
# Lint and style warnings are waived for the testbench build only, because the
# RTL is linted with -Wall by the lint target and the classes are not.
SCHED_VLT    := --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style \
                -MAKEFLAGS "OPT_FAST=-O1" --top-module tb -f $(SCHED_TB_F)

UNIT_TESTS += test-unit-sched

.PHONY: test-unit-sched

# Every run must print the pass line, so a run that stops early fails.
test-unit-sched:
	@mkdir -p $(SCHED_DIR)
	@for build in $(SCHED_BUILDS); do \
	  for seed in $(SCHED_SEEDS); do \
	    log=$(SCHED_DIR)/sim_$${build}_$$seed.log; \
	    echo "sched unit $$build seed $$seed, simulator"; \
	    TMPDIR=$(abspath $(SCHED_DIR)) $(SIM_RUN) -f $(SCHED_TB_F) +define+MRN_BUILD_$$build --top tb \
	      $(SIM_SEED) $$seed +seed=$$seed $(call SIM_RAND_INIT,$$seed,mrn_sched) > $$log 2>&1 && \
	      grep -q '^1 passed, 0 failed' $$log || { tail -20 $$log; exit 1; }; \
	  done; \
	  echo "sched unit $$build, Verilator build"; \
	  verilator $(SCHED_VLT) +define+MRN_BUILD_$$build -Mdir $(SCHED_DIR)/vl_$$build -o tb \
	    > $(SCHED_DIR)/vl_$$build.log 2>&1 || { tail -20 $(SCHED_DIR)/vl_$$build.log; exit 1; }; \
	  for seed in $(SCHED_SEEDS); do \
	    log=$(SCHED_DIR)/vl_$${build}_$$seed.log; \
	    echo "sched unit $$build seed $$seed, Verilator"; \
	    $(SCHED_DIR)/vl_$$build/tb +seed=$$seed +verilator+seed+$$seed \
	      +verilator+coverage+file+$(SCHED_DIR)/cov_$${build}_$$seed.dat > $$log 2>&1 && \
	      grep -q '^1 passed, 0 failed' $$log || { tail -20 $$log; exit 1; }; \
	  done; \
	done
