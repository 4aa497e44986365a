======================
maroon-scl test plan
======================

1. Approach
===========

One transaction-level model in C++ (``dv/model``) predicts every completion
record and output buffer. It is written from the interface specification and
3GPP TS 38.212 as py3gpp 0.6.0 implements it, and it is called from the
testbench over DPI-C. The model is itself checked against py3gpp and against
Python implementations written apart from it (``dv/py``). The top-level
testbench (``dv/tb``, ``dv/tests``) drives ``mrn_top`` through its ports only.
The hardest units have testbenches of their own (``dv/unit``). Every
simulation runs under the simulator and under Verilator, on both builds, on
fixed seeds, with random backpressure on every AXI channel.

2. Reference checks
===================

The Python checks below run in ``make test-py``.

===================== ==============================================================
Check                 Compares
===================== ==============================================================
check_encoder.py      Model encoder steps with py3gpp (CRC with mask, G_n, subblock
                      interleaving, repetition), other steps with the standard's
                      formulas
check_construction.py Model construction with the vectors of construction_ref.py
sc_ref.py             Model at L = 1 with a plain fixed-point successive-cancellation
                      decoder, decision by decision
list_ref.py           Every slot, metric and the final choice of the model at L > 1
fl_cascl.py           A floating-point CA-SCL with py3gpp's decoder at L = 1
===================== ==============================================================

3. Unit tests
=============

The unit testbenches below run in ``make test-units``. Each also resets in
mid-traffic and starts once from a random state.

================== ==================================================================
Target             Scope
================== ==================================================================
test-unit-csr      mrn_csr and mrn_cpl: register map, ring rules, SECDED injection,
                   capture bypass, record bursts, error log, and coalescing and
                   statistics against a cycle model of the specification
test-unit-sched    mrn_sched against a reference of fetch order, capture, dispatch,
                   waiting limits and record order
test-unit-dma      mrn_dma against a memory model with reordering and errors, and the
                   RAM wrappers
test-unit-cons     mrn_cons tables against the model and the construction vectors,
                   and mrn_cons with mrn_enc against the model's codewords
test-unit-rrec     mrn_rrec against the model's rate recovery and combining, and the
                   lock table against a reference
test-unit-engine   mrn_sc, mrn_list and mrn_sel against the model's decoder
================== ==================================================================

4. Top-level tests
==================

The top-level tests below run in ``make test-top``. A test named in
``dv/tests/known_issues.txt`` still runs and is reported, but does not fail the
target.

================ ==================================================================
Test             Stimulus and check
================ ==================================================================
enc_dci          ENC_DCI at every aggregation level and a sweep of A
enc_bch          ENC_BCH at E = 864
enc_uci          ENC_UCI for A = 12 to 19 (both nPC_wm values) and larger A with
                 repetition, puncturing and shortening
dec_l1           DEC_UCI and DEC_DCI at L = 1, noiseless and AWGN blocks, planted
                 zero LLRs, shifted inputs, E = 8,192 with saturating sums
dec_alt_n        Back-to-back jobs alternating N = 32 and N = 1,024
dec_alt_l        Back-to-back jobs alternating N while the list size changes
dec_dci_rnti     DEC_DCI with the right and a wrong RNTI
crc_fail         Blocks that fail their CRC
dec_list         Decoding at L = 2, 4 and 8
axi_err_data     SLVERR and DECERR on LLR reads, payload writes, encoder reads and
                 writes, then more traffic
desc_axi_err     SLVERR and DECERR on descriptor reads
cpl_err          SLVERR on a completion write, then recovery through CQ_BASE and
                 resume
ring_wrap        Ring wrap and the doorbell and CQ_CONS rules
priority_age     Strict priority, round robin and age promotion
gen_capture      Commits at t - 2 to t + 4 around a capture in cycle t
bad_desc         Every BAD_DESC rule
unaligned        Payloads and LLRs at many byte offsets and lengths
outstanding      Outstanding limits under heavy backpressure
reset_mid        Reset with transactions outstanding, then a doorbell and an APB
                 access in the first cycle after reset
random_mix       Random jobs of all operations on several queues
rand_init        random_mix from a random start state
throughput       The mix of the throughput target in a steady-state window
occupancy        Decode occupancy at N = 1,024 and K = 128
ecc_inject       Single and double errors injected into context words, with jobs
                 running
commit_isolation Seeded traffic replayed with and without timing-neutral commits on
                 one queue, every other job's completion compared
irq              Group and error interrupts, enables, W1C, the error log and its
                 overflow
doorbell_s64     The doorbell and CQ_CONS rules at 64 entries
cpl_rr           Record order between queues with a backlog of completion writes
comb_chain       A combining sequence with write-back and a final repetition, rule 8,
                 and an abandoned buffer reused with other sizes
comb_cases       A sequence started without COMB_FIRST, a failed COMB_FIRST job,
                 COMB_INV, a write-back held behind another ID, and a write-back
                 SLVERR followed by more decodes
abort            Abort of a full 64-entry ring of decodes at the build's largest L
                 on a descriptor read in steady state, with 100-cycle memory latency
                 and backpressure; the settle time to the last record's write
                 response is compared with 3,000 cycles
abort_cpl_stop   Abort of a queue whose completion stream is stopped, other queues
                 running, then recovery
eng_offline      An engine, then the other, taken offline and back online under
                 random decodes, combining chains, encodes and commits, with
                 ENG_STATUS polled (decoding bit 0 while the LLRs are still read)
================ ==================================================================

The reconfiguration tests below run in the same target. Every record and output
buffer in them is checked by the scoreboard against the model, and every job
must post exactly one record under the generation it captured.

==================== ==============================================================
Test                 Stimulus and check
==================== ==============================================================
eng_offline_dispatch ENG_CTRL written at every cycle from two before the
                     descriptor's last R beat to three after the job's first LLR
                     read, so one write meets the dispatch; the job waits while every
                     engine is offline and is decoded by the online one
eng_offline_lock     A repetition holding its combining lock is recalled from an
                     engine taken offline while the waiting list is full and a later
                     repetition waits for the lock
eng_offline_all      Every engine offline: decodes wait and no payload is written,
                     encodes complete; one engine back online decodes them all
eng_offline_toggle   ENG_CTRL changed every 150 to 600 cycles for 120 steps under
                     decodes, combining chains, encodes and commits
abort_offline        Abort of a combining queue followed at once by an engine
                     offline, as firmware calls them, then the buffers reused
abort_comb_first     Abort of a COMB_FIRST job holding its lock and of one still in
                     the ring, each followed by a repetition of the old sizes without
                     COMB_FIRST, which must find the buffer invalid
abort_comb_wb        Abort while a repetition's write-back is issued and its
                     responses held; the next repetition must combine with the
                     contents from before the aborted one
pause_commit         Pause, commit of a smaller L and resume on a combining queue in
                     traffic, run twice from one seed with and without the commit;
                     other queues' jobs are compared up to the first capture of the
                     new generation and may be at most 16 cycles later
==================== ==============================================================

5. Cover points
===============

The covergroup ``cg_job`` of the scoreboard samples every completion. Its
points are the operation, the status, the rate-matching mode, the list size,
the queue, the BAD_DESC rule and the error kind, with the crosses of operation
and rate-matching mode and of operation and status.

6. Cases waiting for features
=============================

The cases of the plan that had no test have one now (abort_comb_first and
eng_offline_lock). A test whose feature is not complete is listed in
``dv/tests/known_issues.txt``.

7. Mutants
==========

Thirty one-line faults, drawn once with shuf over the RTL lines of the ten
units (half in lines the script classes as control), are listed in
``dv/mutants/mutants.tsv``. They are deliberate test bugs, applied to a copy of
the tree and never to the product. ``make mutants`` runs each against the unit
run named in its row, and a row counts as killed only when that run fails,
including by the cycle watchdog. A build failure or a wall-clock time-out is
not a kill.
