# ==============================================================================
# tb.mk
# Top-level tests on both builds, simulator and Verilator
# ==============================================================================

TB_BUILD      := build/tb
TB_FILES      := dv/tb/tb.f
TB_CHK        := rtl/mrn_chk.f
TB_SOURCES    := $(wildcard dv/tb/*.sv dv/tb/*.f dv/tests/*.sv dv/coverage/*.sv dv/model/*.svh rtl/*.sv rtl/*/*.sv \
                   rtl/*.f rtl/*/*.f)
TB_MODEL      := dv/model/mrn_model_dpi.cpp dv/model/mrn_model.cpp
TB_KNOWN      := dv/tests/known_issues.txt
TB_SEED       ?= 1
TB_TIMEOUT    ?= 1800
# Plusargs given to every run, such as +ENC_RATE_MIN=N for the enc_rate test
TB_PLUSARGS   ?=
TB_BUILDS     ?= large small
TB_SIMS       ?= sim vlt
# The RTL file lists of the testbench replace the shipped register copy of the
# triplicated primitive by one that a test can upset. Synthesis, lint and the
# netlist runs keep the shipped copy.
TB_RTL        ?= dv/tb/rtl_%.f

TB_TESTS_BASE := enc_dci enc_bch enc_uci dec_l1 dec_alt_n dec_alt_l dec_dci_rnti crc_fail \
                 axi_err_data desc_axi_err cpl_err ring_wrap priority_age gen_capture bad_desc \
                 unaligned outstanding reset_mid random_mix rand_init throughput enc_rate occupancy \
                 dec_list comb_chain abort eng_offline ecc_inject commit_isolation irq doorbell_s64 \
                 cpl_rr abort_cpl_stop comb_cases
TB_TESTS_RECFG := eng_offline_dispatch eng_offline_lock eng_offline_all eng_offline_toggle \
                  abort_offline abort_comb_first abort_comb_wb pause_commit abort_contend \
                  abort_burst offline_reonline abort_tag_err enc_fail_cycles reg_version
TB_TESTS_LIST  := list_rand_short list_rand_mid list_rand_long list_tie list_alt_nl list_rep_sat \
                  list_commit_fetch
TB_TESTS_IRQ   := axi_limits irq_coal stat_counters
TB_TESTS_COV   := cov_abort_ops cov_abort_place cov_recall_place cov_uci_err cov_irq_groups \
                  cov_bursts cov_burst_lengths
TB_TESTS_INFLIGHT := abort_inflight
TB_TESTS_SETTLE := abort_hold abort_four abort_all abort_doorbell abort_lengths abort_skip \
                   abort_skip_long abort_skip_refused abort_skip_refused_short
TB_TESTS_RECOVER := abort_tag_slverr abort_comb_tag abort_recall abort_cpl_comb abort_comb_reread
TB_TESTS_SCRUB := scrub_regs scrub_single scrub_double_once scrub_commit_offsets scrub_period_zero \
                  scrub_capture_double scrub_doorbell_meet
TB_TESTS_UPSET := upset_random
TB_TESTS_BUS   := reads_in_flight ecc_inject_wide tag_read_page
TB_TESTS_EDGE  := dec_root_node comb_bad_desc
TB_TESTS      := $(TB_TESTS_BASE) $(TB_TESTS_RECFG) $(TB_TESTS_LIST) $(TB_TESTS_IRQ) $(TB_TESTS_COV) \
                 $(TB_TESTS_INFLIGHT) $(TB_TESTS_SETTLE) $(TB_TESTS_RECOVER) $(TB_TESTS_SCRUB) \
                 $(TB_TESTS_UPSET) $(TB_TESTS_BUS) $(TB_TESTS_EDGE)

# Tests that need two engines or triplicated state, or a buffer count below
# what COMB_BUF can name
TB_TESTS_large := comb_wb_recall upset_random_2 upset_random_3 upset_directed
TB_TESTS_small := abort_comb_range

# Only the per-cycle code is optimized. The code that runs once at start-up
# stays unoptimized, the compiler's default, because at -O1 it took the larger
# share of the build time.
TB_VLT_JOBS   ?= 2
TB_VLT_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-assign unique --x-initial unique --top-module tb_top \
                 -CFLAGS "-std=c++17" -MAKEFLAGS "OPT_FAST=-O1" -j $(TB_VLT_JOBS)

# Verilator runs always collect line, branch and cover-point data, so the test
# runs are also the coverage runs and no test is run twice.
TB_VLT_COV    ?= --coverage-line --coverage-user

TB_LEAVE      ?=
TB_RESULTS    := $(filter-out $(TB_LEAVE),$(foreach b,$(TB_BUILDS),$(foreach s,$(TB_SIMS),\
                   $(foreach t,$(TB_TESTS) $(TB_TESTS_$(b)),$(TB_BUILD)/$(b)/$(s)/$(t).res))))

.PHONY: test-top tb-selftest tb-force coverage-top coverage-report

# ------------------------------------------------------------------------------
# Summary line, where known issues are run and reported but do not fail the target
# ------------------------------------------------------------------------------
test-top: $(TB_RESULTS)
	@passed=0; failed=0; blocking=0; \
	for res in $(TB_RESULTS); do \
	  test=$$(basename $$res .res); \
	  if grep -q '^PASS' $$res; then passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    if grep -q "^$$test:" $(TB_KNOWN); then echo "known issue: $$res"; \
	    else echo "FAILED: $$res"; blocking=$$((blocking + 1)); fi; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$blocking -eq 0

tb-force:

# ------------------------------------------------------------------------------
# Simulator runs, one per build and test
# ------------------------------------------------------------------------------
define TB_SIM_RULE
$(TB_BUILD)/$(1)/sim/%.res: tb-force
	@mkdir -p $$(@D)
	@if timeout $(TB_TIMEOUT) $(SIM_RUN) -f $(subst %,$(1),$(TB_RTL)) -f $(TB_CHK) -f $(TB_FILES) $(TB_MODEL) \
	    --top tb_top $(SIM_SEED) $(TB_SEED) +SEED=$(TB_SEED) +TEST=$$* $(TB_PLUSARGS) \
	    $$(if $$(filter rand_init,$$*),$$(call SIM_RAND_INIT,$(TB_SEED),mrn_top)) \
	    > $$(@D)/$$*.log 2>&1 && grep -q "TEST $$* PASS" $$(@D)/$$*.log; \
	 then echo PASS > $$@; else echo FAIL > $$@; fi
	@echo "$(1) sim $$*: $$$$(cat $$@)"

# A failed Verilator build leaves no binary, so every run of that build fails.
# Verilator runs go on past a failed assertion, so its message fails the run.
$(TB_BUILD)/$(1)/vlt/Vtb_top: $(TB_SOURCES) $(TB_FILES) $(TB_MODEL)
	@mkdir -p $(TB_BUILD)/$(1)/vlt
	@rm -f $$@
	@verilator $(TB_VLT_FLAGS) $(TB_VLT_COV) -f $(subst %,$(1),$(TB_RTL)) -f $(TB_CHK) -f $(TB_FILES) \
	  $(abspath $(TB_MODEL)) -Mdir $(TB_BUILD)/$(1)/vlt/obj > $(TB_BUILD)/$(1)/vlt/build.log 2>&1 \
	  && cp $(TB_BUILD)/$(1)/vlt/obj/Vtb_top $$@ || echo "$(1) Verilator build failed"

$(TB_BUILD)/$(1)/vlt/%.res: $(TB_BUILD)/$(1)/vlt/Vtb_top tb-force
	@mkdir -p $$(@D)
	@rm -f $$(@D)/$$*.dat
	@if test -x $(TB_BUILD)/$(1)/vlt/Vtb_top && \
	    timeout $(TB_TIMEOUT) $(TB_BUILD)/$(1)/vlt/Vtb_top +SEED=$(TB_SEED) +TEST=$$* $(TB_PLUSARGS) \
	    +verilator+seed+$(TB_SEED) +verilator+error+limit+1000 $$(if $$(filter rand_init,$$*),+verilator+rand+reset+2) \
	    $(if $(TB_VLT_COV),+verilator+coverage+file+$$(@D)/$$*.dat) \
	    > $$(@D)/$$*.log 2>&1 && grep -q "TEST $$* PASS" $$(@D)/$$*.log && \
	    ! grep -q "%Error" $$(@D)/$$*.log; \
	 then echo PASS > $$@; else echo FAIL > $$@; fi
	@echo "$(1) vlt $$*: $$$$(cat $$@)"
endef

$(foreach b,$(TB_BUILDS),$(eval $(call TB_SIM_RULE,$(b))))

# ------------------------------------------------------------------------------
# Line, branch and cover-point figures of each build from its Verilator runs
# ------------------------------------------------------------------------------
# A test whose run left no data file fails the report, known issue or not.
coverage-top:
	$(MAKE) TB_SIMS=vlt test-top

coverage-report:
	@failed=0; \
	for build in $(TB_BUILDS); do \
	  files=""; \
	  case $$build in large) extra="$(TB_TESTS_large)" ;; *) extra="$(TB_TESTS_small)" ;; esac; \
	  for test in $(TB_TESTS) $$extra; do \
	    dat=$(TB_BUILD)/$$build/vlt/$$test.dat; \
	    if test -s $$dat; then files="$$files $$dat"; \
	    else echo "coverage $$build: no data from $$test"; failed=1; fi; \
	  done; \
	  verilator_coverage --write $(TB_BUILD)/$$build/merged.dat $$files || { failed=1; continue; }; \
	  echo "coverage $$build"; \
	  python3 scripts/coverage.py $(TB_BUILD)/$$build/merged.dat --build $$build --min 90 \
	    --exclude dv/coverage/exclusions.txt --known dv/coverage/known_misses.txt || failed=1; \
	done; \
	test $$failed -eq 0

# ------------------------------------------------------------------------------
# Self-test of the AXI memory slave, needs no design
# ------------------------------------------------------------------------------
tb-selftest:
	@mkdir -p $(TB_BUILD)/self
	$(SIM_RUN) dv/tb/mrn_tb_apb_if.sv dv/tb/mrn_tb_axi_if.sv dv/tb/mrn_tb_pkg.sv \
	  dv/tb/tb_axi_self.sv --top tb_axi_self $(SIM_SEED) $(TB_SEED) +SEED=$(TB_SEED) \
	  > $(TB_BUILD)/self/sim.log 2>&1 || (tail -5 $(TB_BUILD)/self/sim.log; exit 1)
	grep -q "TEST axi_self PASS" $(TB_BUILD)/self/sim.log
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --top-module tb_axi_self \
	  dv/tb/mrn_tb_apb_if.sv dv/tb/mrn_tb_axi_if.sv dv/tb/mrn_tb_pkg.sv dv/tb/tb_axi_self.sv \
	  -Mdir $(TB_BUILD)/self/obj > $(TB_BUILD)/self/vlt_build.log 2>&1
	$(TB_BUILD)/self/obj/Vtb_axi_self +SEED=$(TB_SEED) > $(TB_BUILD)/self/vlt.log 2>&1 || true
	grep -q "TEST axi_self PASS" $(TB_BUILD)/self/vlt.log
	@echo "axi_self PASS on both simulators"
