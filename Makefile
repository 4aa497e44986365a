# ==============================================================================
# Makefile
# Lint, elaboration, test and mutant targets
# ==============================================================================

include tools/tools.mk

BUILD_DIR   ?= build
BUILDS      := large small
JOBS        ?= $(shell nproc)
VLT_WAIVERS := lint/waivers.vlt

.PHONY: ci lint lint-verilator lint-slang elab test mutants formal coverage synth synth-unit clean

ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) -j $(JOBS) test
	$(MAKE) mutants
	$(MAKE) formal
	$(MAKE) coverage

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
# Line and branch coverage of the RTL and the cover points, large build
# ------------------------------------------------------------------------------
coverage:
	$(MAKE) -j $(JOBS) coverage-top
	python3 scripts/coverage.py $(TB_BUILD)/cov/merged.dat --min 90 \
	  --exclude dv/coverage/exclusions.txt --known dv/coverage/known_misses.txt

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
