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

# ------------------------------------------------------------------------------
# Equivalence checker
# ------------------------------------------------------------------------------
# Synthesis writes the stages that guide the checker when SYNTH_STAGES names a
# folder. Reference, job file and check, the last one in the run folder:
#   $(EQUIV_REF) --top UNIT -o REF --findings FILE -f FILE_LIST
#   $(EQUIV_JOB) UNIT CLOCK BUDGET_S THREADS GOLDEN_X > JOB
#   $(EQUIV_RUN) JOB
EQUIV_KIT      = $(PDK_ROOT)/ihp-sg13g2/libs.ref
EQUIV_CORNER   = slow_1p08V_125C
EQUIV_MACROS   = $(shell grep -o 'RM_IHPSG13_[A-Za-z0-9_]*' rtl/common/macros/macros.f)
EQUIV_LIBS     = $(EQUIV_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_$(EQUIV_CORNER).lib \
                 $(foreach macro,$(EQUIV_MACROS),$(EQUIV_KIT)/sg13g2_sram/lib/$(macro)_$(EQUIV_CORNER).lib)
EQUIV_STAGES   = SYNTH_STAGES
EQUIV_REF      = gatesyn ref $(addprefix --lib ,$(EQUIV_LIBS))
EQUIV_JOB      = sh tools/equiv_job.sh $(1) $(2) $(3) $(4) $(5) $(EQUIV_LIBS)
EQUIV_RUN      = eqcheck --config

# exit status of the check: 0 is the only pass
EQUIV_VERDICT  = case $(1) in (0) echo equivalent;; (1) echo different;; (2) echo "no answer";; \
                 (3) echo "netlist refused";; (4) echo "job refused";; (124) echo "time-out";; \
                 (*) echo "did not run";; esac

# ------------------------------------------------------------------------------
# Simulator, synthesized netlists
# ------------------------------------------------------------------------------
# Kit's cell models where they lie, no specify timing, registers from x
NETSIM_CELLS   = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v \
                 $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v
NETSIM_OPTS    = -nospecify
