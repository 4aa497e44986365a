# ==============================================================================
# unit.mk
# Unit testbench of mrn_dma
# ==============================================================================

DMA_BUILD := $(BUILD_DIR)/dma
DMA_FILES := dv/unit/dma/tb.f
RAM_FILES := dv/unit/dma/ram.f

# The testbench build waives lint and style warnings, because lint of the RTL
# runs in its own target and the testbench classes are not synthesized.
DMA_VLT := verilator --binary --timing --assert --coverage-line --coverage-user \
           -Wno-fatal -Wno-lint -Wno-style -j 0

UNIT_TESTS += test-unit-dma

.PHONY: test-unit-dma

# run LOG SEED ARGS: simulator run that must reach the end of the sequence
define dma_sim
	$(SIM_RUN) -f $(DMA_FILES) $(3) --top tb $(SIM_SEED) $(2) > $(DMA_BUILD)/$(1).log 2>&1 \
	  || { tail -20 $(DMA_BUILD)/$(1).log; exit 1; }
	grep -q "dma tb: done" $(DMA_BUILD)/$(1).log
endef

test-unit-dma:
	@mkdir -p $(DMA_BUILD)
	$(call dma_sim,sim_large_1,1,+define+MRN_BUILD_LARGE)
	$(call dma_sim,sim_small_2,2,+define+MRN_BUILD_SMALL)
	$(call dma_sim,sim_random_3,3,+define+MRN_BUILD_LARGE $(call SIM_RAND_INIT,3,mrn_dma))
	$(DMA_VLT) +define+MRN_BUILD_LARGE -f $(DMA_FILES) --top-module tb \
	  -Mdir $(DMA_BUILD)/vlt -o Vtb > $(DMA_BUILD)/vlt_build.log 2>&1 \
	  || { tail -20 $(DMA_BUILD)/vlt_build.log; exit 1; }
	$(DMA_BUILD)/vlt/Vtb +verilator+seed+4 +verilator+coverage+file+$(DMA_BUILD)/coverage.dat \
	  > $(DMA_BUILD)/vlt_4.log 2>&1 || { tail -20 $(DMA_BUILD)/vlt_4.log; exit 1; }
	grep -q "dma tb: done" $(DMA_BUILD)/vlt_4.log
	$(SIM_RUN) -f $(RAM_FILES) --top tb_ram $(SIM_SEED) 5 > $(DMA_BUILD)/ram_5.log 2>&1 \
	  || { tail -20 $(DMA_BUILD)/ram_5.log; exit 1; }
	grep -q "ram tb: done" $(DMA_BUILD)/ram_5.log
	$(DMA_VLT) -f $(RAM_FILES) --top-module tb_ram -Mdir $(DMA_BUILD)/vlt_ram -o Vtb_ram \
	  > $(DMA_BUILD)/vlt_ram_build.log 2>&1 || { tail -20 $(DMA_BUILD)/vlt_ram_build.log; exit 1; }
	$(DMA_BUILD)/vlt_ram/Vtb_ram +verilator+seed+6 +verilator+coverage+file+$(DMA_BUILD)/coverage_ram.dat \
	  > $(DMA_BUILD)/vlt_ram_6.log 2>&1 || { tail -20 $(DMA_BUILD)/vlt_ram_6.log; exit 1; }
	grep -q "ram tb: done" $(DMA_BUILD)/vlt_ram_6.log
	@echo "test-unit-dma passed"
