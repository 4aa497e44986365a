# ==============================================================================
# Makefile
# Lint, elaboration, test and mutant targets
# ==============================================================================

include tools/tools.mk

BUILD_DIR   ?= build
BUILDS      := large small
JOBS        ?= $(shell nproc)
VLT_WAIVERS := lint/waivers.vlt

.PHONY: ci test-rest lint lint-verilator lint-slang elab test mutants formal coverage synth synth-unit clean

# ------------------------------------------------------------------------------
# Continuous integration, sized for two cores
# ------------------------------------------------------------------------------
# The Verilator runs of test collect the coverage data, so the coverage step
# only reports on them. Mutants and proofs run side by side, one worker each.
CI_SEEDS := CONS_SEEDS=1 RREC_SEEDS=1 SCHED_SEEDS=1
CI_LEAVE := TB_LEAVE='$(TB_BUILD)/small/sim/%'

ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) -j $(JOBS) test $(CI_SEEDS) $(CI_LEAVE)
	$(MAKE) -j 2 mutants formal
	$(MAKE) coverage-report

# What ci leaves out: unit-test seeds after the first, and the small build's
# top-level tests under the simulator
test-rest:
	$(MAKE) -j $(JOBS) test-units
	$(MAKE) -j $(JOBS) TB_BUILDS=small TB_SIMS=sim test-top

# ------------------------------------------------------------------------------
# Lint
# ------------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@for build in $(BUILDS); do \
	  echo "lint verilator $$build"; \
	  verilator --lint-only -Wall --top-module mrn_top $(VLT_WAIVERS) -f rtl/mrn_$$build.f || exit 1; \
	done

lint-slang:
	@for build in $(BUILDS); do \
	  echo "lint slang $$build"; \
	  slang --top mrn_top -Werror -f rtl/mrn_$$build.f -q || exit 1; \
	done

# ------------------------------------------------------------------------------
# Elaboration with the chip rules
# ------------------------------------------------------------------------------
elab:
	@for build in $(BUILDS); do \
	  echo "elab $$build"; \
	  $(ELAB_RUN) --top mrn_top -f rtl/mrn_$$build.f || exit 1; \
	done

# ------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------
UNIT_TESTS :=
include dv/unit/csr/unit.mk
include dv/unit/sched/unit.mk
include dv/unit/dma/unit.mk
include dv/unit/cons/unit.mk
include dv/unit/rrec/unit.mk
include dv/unit/engine/unit.mk
include dv/tb/tb.mk
include dv/tests/list_sweep.mk
include dv/model/model.mk
include dv/mutants/mutants.mk
include dv/ber/ber.mk

test: test-units test-top test-py

test-units: $(UNIT_TESTS)

test-py: model-cli model-dpi
	python3 dv/py/run_checks.py

# ------------------------------------------------------------------------------
# Synthesis and timing, slow corner
# ------------------------------------------------------------------------------
SYNTH_BUILDS  ?= large
SYNTH_THREADS ?= 4
SYNTH_UNITS   ?= mrn_cons mrn_enc

synth:
	@for build in $(SYNTH_BUILDS); do \
	  out=$(BUILD_DIR)/synth/$$build; \
	  echo "synth $$build"; \
	  mkdir -p $$out; \
	  $(SYNTH_RUN) syn/mrn_$${build}_syn.f syn/mrn_top.sdc rtl/common/macros/macros.f \
	    $$out $(SYNTH_THREADS) > $$out/report.txt 2> $$out/messages.log \
	    || { tail -n 5 $$out/messages.log; exit 1; }; \
	done

# Units alone, with the top level's port delays on their ports
synth-unit:
	@for build in $(SYNTH_BUILDS); do \
	  for unit in $(SYNTH_UNITS); do \
	    out=$(BUILD_DIR)/synth/unit/$$build/$$unit; \
	    echo "synth $$build $$unit"; \
	    mkdir -p $$out; \
	    SYNTH_TOP=$$unit $(SYNTH_RUN) syn/mrn_$${build}_syn.f syn/mrn_top.sdc rtl/common/macros/macros.f \
	      $$out $(SYNTH_THREADS) > $$out/report.txt 2> $$out/messages.log \
	      || { tail -n 5 $$out/messages.log; exit 1; }; \
	  done; \
	done

# ------------------------------------------------------------------------------
# Line and branch coverage of the RTL and the cover points, both builds
# ------------------------------------------------------------------------------
coverage:
	$(MAKE) -j $(JOBS) coverage-top
	$(MAKE) coverage-report

# ------------------------------------------------------------------------------
# Proofs at two queues and two engines, two at a time, each under the time
# limit of its own file
# ------------------------------------------------------------------------------
FORMAL_PROOFS   := $(wildcard dv/formal/*/*.sby)
FORMAL_NAMES    := sched $(filter-out sched,$(basename $(notdir $(FORMAL_PROOFS))))
FORMAL_BACKSTOP := 900

formal:
	@mkdir -p $(BUILD_DIR)/formal
	@$(MAKE) --no-print-directory -j 2 -k $(addprefix formal-,$(FORMAL_NAMES))

formal-%:
	@proof=$$(ls dv/formal/*/$*.sby); start=$$(date +%s); \
	MRN_ROOT=$(CURDIR) timeout $(FORMAL_BACKSTOP) sby -f -d $(BUILD_DIR)/formal/$* $$proof \
	  > $(BUILD_DIR)/formal/$*.log 2>&1; \
	took=$$(( $$(date +%s) - start )); \
	if grep -q "DONE (PASS, rc=0)" $(BUILD_DIR)/formal/$*.log; then echo "formal $*: PASS in $$took s"; \
	else echo "formal $*: FAIL after $$took s"; tail -n 3 $(BUILD_DIR)/formal/$*.log; exit 1; fi

# ------------------------------------------------------------------------------
# Mutants
# ------------------------------------------------------------------------------
mutants:
	python3 scripts/mutants.py run

clean:
	rm -rf $(BUILD_DIR)

# ------------------------------------------------------------------------------
# Layout of one unit, from its synthesis netlist to the routed design
# ------------------------------------------------------------------------------
PNR_UNIT     ?= mrn_cons
PNR_BUILD    ?= large
PNR_CORES    ?= 3
PNR_LIMIT    ?= 0
PNR_DIR       = $(BUILD_DIR)/pnr/$(PNR_BUILD)/$(PNR_UNIT)
PNR_NETLIST   = $(BUILD_DIR)/synth/unit/$(PNR_BUILD)/$(PNR_UNIT)/$(PNR_UNIT)_syn.v
PNR_REPORT    = $(PNR_DIR)/logs/ihp-sg13g2/$(PNR_UNIT)/base/6_report.log
SYNTH_INPUTS := $(shell find rtl syn -name '*.sv' -o -name '*.svh' -o -name '*.f') \
                syn/mrn_top.sdc tools/synth.tcl

.PHONY: pnr

$(BUILD_DIR)/synth/unit/%_syn.v: $(SYNTH_INPUTS)
	$(MAKE) synth-unit SYNTH_BUILDS=$(word 1,$(subst /, ,$*)) SYNTH_UNITS=$(word 2,$(subst /, ,$*))

pnr: $(PNR_NETLIST)
	@test -n "$(PNR_EXE)" || { echo "pnr: the router is not installed"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	date +%s > $(PNR_DIR)/start.txt
	timeout $(PNR_LIMIT) $(PNR_RUN) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR) \
	  PNR_UNIT=$(PNR_UNIT) SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_NETLIST) NUM_CORES=$(PNR_CORES) \
	  $(CURDIR)/$(PNR_REPORT) > $(PNR_DIR)/flow.log 2>&1 \
	  || { status=$$?; tail -n 20 $(PNR_DIR)/flow.log; \
	       test $$status -ne 124 || echo "pnr: $(PNR_UNIT) stopped after $(PNR_LIMIT)"; exit 1; }
	date +%s > $(PNR_DIR)/end.txt
	python3 scripts/pnr_report.py --header $(PNR_DIR) $(PNR_UNIT) $(PNR_BUILD)
