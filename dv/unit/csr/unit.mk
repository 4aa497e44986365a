# ==============================================================================
# unit.mk
# Directed test of mrn_csr and mrn_cpl
# ==============================================================================

CSR_BUILD := $(BUILD_DIR)/csr
CSR_FILES := dv/unit/csr/tb.f

# The upset run substitutes a copy that the testbench can flip.
CSR_UPSET_FILES := dv/unit/csr/tb_upset.f

# Lint of the RTL runs in its own target, so the testbench build waives it.
CSR_VLT := verilator --binary --timing --assert --coverage-line -Wno-fatal -Wno-lint -Wno-style -j 2

UNIT_TESTS += test-unit-csr

.PHONY: test-unit-csr

# run LOG SEED ARGS: simulator run that must reach the end of the sequence
define csr_sim
	$(SIM_RUN) -f $(CSR_FILES) $(3) --top tb_csrcpl $(SIM_SEED) $(2) > $(CSR_BUILD)/$(1).log 2>&1 \
	  || { tail -20 $(CSR_BUILD)/$(1).log; exit 1; }
	grep -q "csr tb: done" $(CSR_BUILD)/$(1).log
endef

test-unit-csr:
	@mkdir -p $(CSR_BUILD)
	$(call csr_sim,sim_large_1,1,+define+MRN_BUILD_LARGE)
	$(call csr_sim,sim_small_2,2,+define+MRN_BUILD_SMALL)
	$(call csr_sim,sim_random_3,3,+define+MRN_BUILD_LARGE $(call SIM_RAND_INIT,3,mrn_csr))
	$(call csr_sim,sim_random_4,4,+define+MRN_BUILD_SMALL $(call SIM_RAND_INIT,4,mrn_cpl))
	$(SIM_RUN) -f $(CSR_UPSET_FILES) +define+MRN_BUILD_LARGE +define+MRN_UPSET_COPY --top tb_csrcpl \
	  $(SIM_SEED) 6 > $(CSR_BUILD)/sim_upset_6.log 2>&1 || { tail -20 $(CSR_BUILD)/sim_upset_6.log; exit 1; }
	grep -q "csr tb: done" $(CSR_BUILD)/sim_upset_6.log
	$(CSR_VLT) +define+MRN_BUILD_LARGE -f $(CSR_FILES) --top-module tb_csrcpl \
	  -Mdir $(CSR_BUILD)/vlt -o Vtb > $(CSR_BUILD)/vlt_build.log 2>&1 \
	  || { tail -20 $(CSR_BUILD)/vlt_build.log; exit 1; }
	$(CSR_BUILD)/vlt/Vtb +verilator+seed+5 +verilator+coverage+file+$(CSR_BUILD)/coverage.dat \
	  > $(CSR_BUILD)/vlt_5.log 2>&1 || { tail -20 $(CSR_BUILD)/vlt_5.log; exit 1; }
	grep -q "csr tb: done" $(CSR_BUILD)/vlt_5.log
	@echo "test-unit-csr passed"
