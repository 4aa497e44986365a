# ==============================================================================
# Makefile
# Lint, elaboration, test and mutant targets
# ==============================================================================

include tools/tools.mk

BUILD_DIR   ?= build
BUILDS      := large small
JOBS        ?= $(shell nproc)
VLT_WAIVERS := lint/waivers.vlt

.PHONY: ci test-rest lint lint-verilator lint-slang elab test mutants mutants-check formal coverage synth synth-unit clean

# ------------------------------------------------------------------------------
# Continuous integration, sized for two cores
# ------------------------------------------------------------------------------
# The checks run in one make call that keeps CI_JOBS slots busy. The scheduler
# proof and the two Verilator builds of the top-level testbench are the longest
# steps, so they start first and the other proofs follow them. Each Verilator
# build compiles on one job, because a proof that shares its core with two
# more processes can run past the time limit of its own file. The Verilator
# runs of test collect the coverage data, so the coverage step only reports on
# them.
CI_JOBS  ?= $(JOBS)
# Top-level tests that ci also runs under the simulator on the large build,
# for its four-state checks of reset and start-up
CI_SIM_TESTS := reset_mid rand_init random_mix
CI_SEEDS := CONS_SEEDS=1 RREC_SEEDS=1 SCHED_SEEDS=1 ENG_SEEDS=1
CI_FIRST  = formal-sched $(TB_BUILD)/large/vlt/Vtb_top $(TB_BUILD)/small/vlt/Vtb_top \
            $(addprefix formal-,$(filter-out sched,$(FORMAL_NAMES)))

.PHONY: ci-checks

ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) -j $(CI_JOBS) -k ci-checks $(CI_SEEDS) TB_SIMS=vlt TB_VLT_JOBS=1
	$(MAKE) -j $(CI_JOBS) test-top TB_BUILDS=large TB_SIMS=sim TB_TESTS="$(CI_SIM_TESTS)" TB_TESTS_large=
	MRN_MUTANT_JOBS=$(CI_JOBS) $(MAKE) mutants
	$(MAKE) coverage-report

# What ci leaves out: the unit-test seeds after the first (the construction,
# rate recovery, scheduler and engine tests), and the top-level tests of both
# builds under the simulator. The Verilator runs that ci keeps give the same
# tests at seed 1 and the coverage data.
test-rest:
	$(MAKE) -j $(JOBS) test-units
	$(MAKE) -j $(JOBS) TB_SIMS=sim test-top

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
include dv/unit/tmr/unit.mk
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

# A file with tasks runs each task in a folder of its own and passes only
# when every task passes.
formal-%:
	@mkdir -p $(BUILD_DIR)/formal
	@proof=$$(ls dv/formal/*/$*.sby) && tasks=$$(sby --dumptasks $$proof) || exit 1; \
	failed=0; \
	for task in $${tasks:-.}; do \
	  name=$*$${tasks:+_$$task}; start=$$(date +%s); \
	  MRN_ROOT=$(CURDIR) timeout $(FORMAL_BACKSTOP) sby -f -d $(BUILD_DIR)/formal/$$name $$proof \
	    $${tasks:+$$task} > $(BUILD_DIR)/formal/$$name.log 2>&1; \
	  took=$$(( $$(date +%s) - start )); \
	  if grep -q "DONE (PASS, rc=0)" $(BUILD_DIR)/formal/$$name.log; then echo "formal $$name: PASS in $$took s"; \
	  else echo "formal $$name: FAIL after $$took s"; tail -n 3 $(BUILD_DIR)/formal/$$name.log; failed=1; fi; \
	done; \
	exit $$failed

# ------------------------------------------------------------------------------
# Mutants
# ------------------------------------------------------------------------------
mutants:
	python3 scripts/mutants.py run

# where each row's line is now, after the RTL changed
mutants-check:
	python3 scripts/mutants.py check

# The checks of ci in their start order, placed after the targets they name
ci-checks: $(CI_FIRST) test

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

# ------------------------------------------------------------------------------
# Equivalence of each unit's netlist with its RTL, outside ci
# ------------------------------------------------------------------------------
# Each unit is synthesized alone with the stages that guide the checker, then
# proved in its own folder within EQUIV_BUDGET seconds. Only an exit of 0
# passes. Units in EQUIV_SMALL_UNITS run at the small build's size, because
# the large mrn_sc gave no answer within 1,800 s.
EQUIV_UNITS       ?= mrn_csr mrn_sched mrn_dma mrn_cons mrn_rrec mrn_enc mrn_cpl mrn_sc mrn_list mrn_sel
EQUIV_SMALL_UNITS ?= mrn_sc
EQUIV_BUDGET      ?= 1800
EQUIV_THREADS     ?= 2
EQUIV_GOLDEN_X    ?= free
EQUIV_ROUTED      ?= 0
EQUIV_DIR         := $(BUILD_DIR)/equiv$(if $(filter 1,$(EQUIV_ROUTED)),-routed)
EQUIV_RUNS        := $(foreach unit,$(EQUIV_UNITS),equiv-$(if $(filter $(unit),$(EQUIV_SMALL_UNITS)),small,large)-$(unit))

.PHONY: equiv equiv-routed $(EQUIV_RUNS)

equiv:
	@mkdir -p $(EQUIV_DIR)
	-@$(MAKE) --no-print-directory -k -j 2 $(EQUIV_RUNS)
	@printf "%-8s %-10s %-16s %10s %10s %10s\n" build unit verdict cells "synth, s" "check, s" \
	  > $(EQUIV_DIR)/summary.txt; \
	for run in $(EQUIV_RUNS); do \
	  name=$${run#equiv-}; \
	  if [ -f $(EQUIV_DIR)/$${name%%-*}/$${name#*-}/result.txt ]; then \
	    cat $(EQUIV_DIR)/$${name%%-*}/$${name#*-}/result.txt >> $(EQUIV_DIR)/summary.txt; \
	  else \
	    printf "%-8s %-10s %-16s\n" $${name%%-*} $${name#*-} "no result" >> $(EQUIV_DIR)/summary.txt; \
	  fi; \
	done; \
	cat $(EQUIV_DIR)/summary.txt; \
	awk 'NR > 1 && $$3 != "equivalent" { bad = 1 } END { exit bad }' $(EQUIV_DIR)/summary.txt

# The routed netlists of make pnr, each against the RTL of its unit, with the
# stages of a new synthesis of the unit as hints
equiv-routed:
	$(MAKE) equiv EQUIV_ROUTED=1

# One unit: equiv-BUILD-UNIT
$(EQUIV_RUNS):
	@name=$(patsubst equiv-%,%,$@); build=$${name%%-*}; unit=$${name#*-}; \
	run=$(EQUIV_DIR)/$$build/$$unit; in=$$run/in; \
	rm -rf $$run; mkdir -p $$in; \
	echo "equiv $$build $$unit: synthesis"; \
	start=$$(date +%s); \
	SYNTH_TOP=$$unit $(EQUIV_STAGES)=$$in/stages $(SYNTH_RUN) syn/mrn_$${build}_syn.f syn/mrn_top.sdc \
	  rtl/common/macros/macros.f $$in $(SYNTH_THREADS) > $$in/report.txt 2> $$in/messages.log; \
	status=$$?; synth_time=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && [ "$(EQUIV_ROUTED)" = 1 ]; then \
	  routed=$(BUILD_DIR)/pnr/$$build/$$unit/results/ihp-sg13g2/$$unit/base/6_final.v; \
	  if [ -f $$routed ]; then cp $$routed $$in/$${unit}_syn.v; \
	  else echo "equiv $$build $$unit: no routed netlist $$routed"; status=1; fi; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  $(EQUIV_REF) --top $$unit -o $$in/ref.v --findings $$in/findings.txt -f syn/mrn_$${build}_syn.f \
	    > $$in/ref.log 2>&1; status=$$?; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  $(call EQUIV_JOB,$$unit,clk_i,$(EQUIV_BUDGET),$(EQUIV_THREADS),$(EQUIV_GOLDEN_X)) > $$run/job.yaml; \
	  status=$$?; \
	fi; \
	if [ $$status -eq 0 ]; then \
	  echo "equiv $$build $$unit: check"; \
	  start=$$(date +%s); \
	  ( cd $$run && timeout $$(( $(EQUIV_BUDGET) + 300 )) $(EQUIV_RUN) job.yaml > check.log 2>&1 ); \
	  status=$$?; check_time=$$(( $$(date +%s) - start )); \
	  verdict=$$($(call EQUIV_VERDICT,$$status)); \
	else \
	  check_time=-; verdict="not run"; \
	fi; \
	cells=$$(awk '/^cells / { print $$2; exit }' $$in/report.txt); \
	printf "%-8s %-10s %-16s %10s %10s %10s\n" $$build $$unit "$$verdict" "$${cells:--}" $$synth_time \
	  $$check_time | tee $$run/result.txt; \
	test "$$verdict" = equivalent

# ------------------------------------------------------------------------------
# Netlist simulation from unknown values, outside ci
# ------------------------------------------------------------------------------
# Each unit is synthesized alone and placed behind its RTL ports, then run in
# its own unit testbench with the kit's cell models and the SRAM macro models.
# The wrapper fails a run on an unknown control output after the first reset.
# Each build keeps its netlists in a folder of its own, because a netlist is
# rebuilt only when a source changes and must never be taken from the other
# build.
NETSIM_BUILD       ?= small
NETSIM_DIR         := $(BUILD_DIR)/netlist/$(NETSIM_BUILD)
NETSIM_PARALLEL    ?= 2
NETSIM_TESTS       ?= csr sched dma enc rrec engine top-enc_dci top-dec_l1
NETSIM_JOBS        ?= 40
NETSIM_TIMEOUT     ?= 1800
NETSIM_LARGE_LIMIT ?= 5400
NETSIM_TOP_LIMIT   ?= 1200
NETSIM_MODEL       := dv/model/mrn_model_dpi.cpp dv/model/mrn_model.cpp
NETSIM_SOURCES     := syn/mrn_syn_src.f $(wildcard rtl/*.sv rtl/*/*.sv rtl/*/*.f)
NETSIM_GATE        =  $(NETSIM_DIR)/$(1)/$(1)_gate.sv
NETSIM_COMMA       := ,
NETSIM_DEFINE      := +define+MRN_BUILD_$(shell echo $(NETSIM_BUILD) | tr a-z A-Z)
NETSIM_COMMON      =  $(NETSIM_DEFINE) $(NETSIM_CELLS) -f rtl/common/macros/macros.f $(NETSIM_OPTS)

.PHONY: netlist-sim $(addprefix netsim-,$(filter-out top-%,$(NETSIM_TESTS)))

netlist-sim:
	@mkdir -p $(NETSIM_DIR)
	@rm -f $(NETSIM_DIR)/*.result
	-@$(MAKE) --no-print-directory -k -j $(NETSIM_PARALLEL) $(addprefix netsim-,$(NETSIM_TESTS))
	@for test in $(NETSIM_TESTS); do \
	  if [ -f $(NETSIM_DIR)/$$test.result ]; then cat $(NETSIM_DIR)/$$test.result; \
	  else printf "%-12s %-7s %s\n" $$test FAIL "netlist not built"; fi; \
	done | tee $(NETSIM_DIR)/summary.txt; \
	! grep -qv " PASS " $(NETSIM_DIR)/summary.txt

# One unit's netlist, then the netlist behind the unit's RTL ports
$(NETSIM_DIR)/%_syn.v: $(NETSIM_SOURCES)
	@unit=$(notdir $*); out=$(@D); \
	rm -rf $$out; mkdir -p $$out; \
	echo "netlist $(NETSIM_BUILD) $$unit: synthesis"; \
	SYNTH_TOP=$$unit $(SYNTH_RUN) syn/mrn_$(NETSIM_BUILD)_syn.f syn/mrn_top.sdc \
	  rtl/common/macros/macros.f $$out $(SYNTH_THREADS) > $$out/report.txt 2> $$out/messages.log \
	  || { tail -n 5 $$out/messages.log; exit 1; }

$(NETSIM_DIR)/%_gate.sv: $(NETSIM_DIR)/%_syn.v dv/netlist/gate_wrap.py
	@unit=$(notdir $*); \
	python3 dv/netlist/gate_wrap.py --unit $$unit --netlist $< \
	  --rtl $$( [ $$unit = mrn_top ] && echo rtl/mrn_top.sv || echo rtl/$${unit#mrn_}/$$unit.sv ) \
	  $(if $(filter %/mrn_sched,$(@D)),--instance "mrn_sched_table_view u_table ();") \
	  --out $@ > $(@D)/wrap.log || { cat $(@D)/wrap.log; exit 1; }

.PRECIOUS: $(NETSIM_DIR)/%_syn.v

# The large build's engine netlist decodes two or three jobs a minute under
# load, so its unit runs take a limit of their own.
NETSIM_UNIT_LIMIT  = $(if $(filter large,$(NETSIM_BUILD)),$(NETSIM_LARGE_LIMIT),$(NETSIM_TIMEOUT))

# run TEST LIST MODEL GATES TOP ARGS PASS_TEXT
define netsim_run
	@start=$$(date +%s); log=$(NETSIM_DIR)/$(1).log; \
	timeout $(if $(filter top-%,$(1)),$(NETSIM_TOP_LIMIT),$(NETSIM_UNIT_LIMIT)) \
	  $(SIM_RUN) -f $(2) $(3) $(NETSIM_COMMON) $(4) --top $(5) $(6) > $$log 2>&1; \
	status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "$(7)" $$log && ! grep -q "control output .* unknown" $$log; \
	then result=PASS; elif [ $$status -eq 124 ]; then result=TIMEOUT; else result=FAIL; fi; \
	printf "%-12s %-7s %6d s  %s\n" $(1) $$result $$seconds "$(strip $(6))" | tee $(NETSIM_DIR)/$(1).result; \
	test $$result = PASS
endef

netsim-csr: $(call NETSIM_GATE,mrn_csr) $(call NETSIM_GATE,mrn_cpl)
	$(call netsim_run,csr,dv/netlist/csr_tb.f,,$^,tb_csrcpl,$(SIM_SEED) 2,csr tb: done)

netsim-sched: $(call NETSIM_GATE,mrn_sched)
	$(call netsim_run,sched,dv/netlist/sched_tb.f,+define+MRN_NETLIST,$^,tb,$(SIM_SEED) 1 +seed=1,^1 passed$(NETSIM_COMMA) 0 failed)

netsim-dma: $(call NETSIM_GATE,mrn_dma)
	$(call netsim_run,dma,dv/netlist/dma_tb.f,,$^,tb,$(SIM_SEED) 2,dma tb: done)

netsim-enc: $(call NETSIM_GATE,mrn_cons) $(call NETSIM_GATE,mrn_enc)
	$(call netsim_run,enc,dv/netlist/enc_tb.f,$(NETSIM_MODEL),$^,tb_enc,$(SIM_SEED) 4,PASS tb_enc)

netsim-rrec: $(call NETSIM_GATE,mrn_rrec)
	$(call netsim_run,rrec,dv/netlist/rrec_tb.f,$(NETSIM_MODEL),$^,tb_rrec,$(SIM_SEED) 4,PASS tb_rrec)

netsim-engine: $(call NETSIM_GATE,mrn_sc) $(call NETSIM_GATE,mrn_list) $(call NETSIM_GATE,mrn_sel)
	$(call netsim_run,engine,dv/netlist/engine_tb.f,$(NETSIM_MODEL),$^,tb,--timescale 1ns/1ps \
	  $(SIM_SEED) 3 +jobs=$(NETSIM_JOBS),PASS test-unit-engine)

# Top-level tests on the whole netlist, one target each: netsim-top-TEST
netsim-top-%: $(call NETSIM_GATE,mrn_top)
	$(call netsim_run,top-$*,dv/netlist/top_tb.f,$(TB_MODEL),$<,tb_top,$(SIM_SEED) 1 +SEED=1 \
	  +TEST=$*,TEST $* PASS)
