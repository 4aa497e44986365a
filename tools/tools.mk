# ==============================================================================
# tools.mk
# Commands of the simulator, synthesis, router and equivalence checker
# ==============================================================================

# simulator: compile and run in one step
SIM_RUN        = poppy sim
SIM_SEED       = --seed
SIM_RAND_INIT  = --two-state=random:$(1) --two-state-module $(2)

# synthesis read-in check with the chip rules
ELAB_RUN       = gatesyn lint --rules chip --no-latches

# simulator: compile and elaborate only
SIM_ELAB       = poppy elab

# synthesis and timing at the slow corner:
#   $(SYNTH_RUN) FILE_LIST SDC MACRO_MODEL_LIST OUT_DIR THREADS
SYNTH_RUN      = TMPDIR=$${TMPDIR:-/tmp} gatesyn tools/synth.tcl

# router under the stock OpenROAD flow, run from the repository root:
#   $(PNR_RUN) DESIGN_CONFIG=CONFIG WORK_HOME=DIR [VARIABLE=VALUE ...] TARGETS
PNR_EXE        = $(shell command -v laypnr)
PNR_RUN        = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE)
