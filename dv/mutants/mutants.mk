# ==============================================================================
# mutants.mk
# Unit runs and proofs that the mutant script applies to patched copies
# ==============================================================================

MUT_BUILD := $(BUILD_DIR)/mut
MUT_MODEL := dv/model/mrn_model_dpi.cpp dv/model/mrn_model.cpp
MUT_CASES := $(MUT_BUILD)/construction.lst
comma     := ,

# name, file list, model sources, top, run arguments, pass marker, seeds, build
define mut_test
.PHONY: mut-$(1) mut-$(1)-build
mut-$(1)-build:
	@mkdir -p $(MUT_BUILD)
	@TMPDIR=$(abspath $(MUT_BUILD)) $(SIM_ELAB) +define+$(or $(8),MRN_BUILD_LARGE) -f $(2) $(3) \
	  --top $(4) > $(MUT_BUILD)/$(1)_elab.log 2>&1
mut-$(1):
	@mkdir -p $(MUT_BUILD)
	@ls dv/tests/cases/construction_*.txt > $(MUT_CASES)
	@for seed in $(or $(7),1); do \
	  TMPDIR=$(abspath $(MUT_BUILD)) $(SIM_RUN) +define+$(or $(8),MRN_BUILD_LARGE) -f $(2) $(3) --top $(4) $(5) \
	    $(SIM_SEED) $$$$seed > $(MUT_BUILD)/$(1)_$$$$seed.log 2>&1 && \
	    grep -q "$(6)" $(MUT_BUILD)/$(1)_$$$$seed.log || exit 1; \
	done
endef

$(eval $(call mut_test,csr,dv/unit/csr/tb.f,,tb_csrcpl,,csr tb: done))
$(eval $(call mut_test,sched,dv/unit/sched/tb.f,,tb,+seed=1,^1 passed$(comma) 0 failed))
$(eval $(call mut_test,dma,dv/unit/dma/tb.f,,tb,,dma tb: done))
$(eval $(call mut_test,cons,dv/unit/cons/cons_tb.f,$(MUT_MODEL),tb,+CASES=$(abspath $(MUT_CASES)),PASS tb_cons))
$(eval $(call mut_test,enc,dv/unit/cons/enc_tb.f,$(MUT_MODEL),tb_enc,,PASS tb_enc))
$(eval $(call mut_test,rrec,dv/unit/rrec/tb_rrec.f,$(MUT_MODEL),tb_rrec,,PASS tb_rrec))
$(eval $(call mut_test,engine,dv/unit/engine/files.f,$(MUT_MODEL),tb,+jobs=40 --timescale 1ns/1ps,PASS test-unit-engine,1 2))
$(eval $(call mut_test,engine-small,dv/unit/engine/files.f,$(MUT_MODEL),tb,+jobs=40 --timescale 1ns/1ps,PASS test-unit-engine,3,MRN_BUILD_SMALL))
$(eval $(call mut_test,top-priority_age,dv/mutants/top_large.f,$(MUT_MODEL),tb_top,+SEED=1 +TEST=priority_age,TEST priority_age PASS))
$(eval $(call mut_test,top-abort_burst,dv/mutants/top_large.f,$(MUT_MODEL),tb_top,+SEED=1 +TEST=abort_burst,TEST abort_burst PASS))

# ------------------------------------------------------------------------------
# Proof of the triplicated register
# ------------------------------------------------------------------------------
# A row is caught only by a counterexample. A task that ends without one and
# without a pass prints NO VERDICT, which the mutant script counts as no kill.
MUT_TMR_TASKS := reg1 reg1_noreset reg4 reg4_noreset

.PHONY: mut-tmr mut-tmr-build
mut-tmr-build:
	@slang -q --top mrn_tmr_reg rtl/pkg/mrn_cfg_pkg.sv rtl/common/mrn_tmr_copy.sv rtl/common/mrn_tmr_reg.sv

mut-tmr:
	@mkdir -p $(MUT_BUILD)
	@for task in $(MUT_TMR_TASKS); do \
	  MRN_ROOT=$(CURDIR) timeout 600 sby -f -d $(MUT_BUILD)/tmr_$$task dv/formal/tmr/tmr.sby $$task \
	    > $(MUT_BUILD)/tmr_$$task.log 2>&1; \
	  if grep -q "DONE (FAIL" $(MUT_BUILD)/tmr_$$task.log; then echo "tmr $$task: counterexample"; exit 1; fi; \
	  grep -q "DONE (PASS, rc=0)" $(MUT_BUILD)/tmr_$$task.log || { echo "tmr $$task: NO VERDICT"; exit 1; }; \
	done
