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
fixed seeds, with random backpressure on every AXI channel. ``make ci`` runs
the top-level tests under Verilator and three of them (``reset_mid``,
``rand_init`` and ``random_mix``) also under the simulator on the large
build, and ``make test-rest`` runs the other simulator runs and the later
unit-test seeds.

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
                   statistics against a cycle model of the specification. Every
                   STATUS bit of a queue is read while the scheduler stand-in
                   reports it paused, aborting, with its completion stream
                   stopped or not idle, alone and in pairs (except paused with
                   aborting, which the scheduler never reports), with no stop
                   command, after a pause and after an abort, against the rule of
                   the interface specification, section 5.3.
test-unit-sched    mrn_sched: every fetch pick against an arbitration reference with
                   age promotion and tag reads, capture, dispatch, waiting limits,
                   record order, share order of several aborts and one
                   contents-valid clear per aborted COMB_FIRST descriptor.
                   Two aborts each find a job of the queue complete behind
                   another queue's decode, one with its rate-recovery report
                   in and one refused by construction, which the engine
                   stand-in drops. A last phase writes six to eight aborts
                   on the large build (three on the small) in random queue
                   order while the first one's tag reads run, so that
                   several queues wait for a share at once
test-unit-dma      mrn_dma against a memory model with reordering and errors, and the
                   RAM wrappers
test-unit-cons     mrn_cons tables against the model and the construction vectors,
                   and mrn_cons with mrn_enc against the model's codewords
test-unit-rrec     mrn_rrec against the model's rate recovery and combining, and the
                   lock table against a reference
test-unit-engine   mrn_sc, mrn_list and mrn_sel against the model's decoder.
                   While a decode at N = 1,024 runs, a waiting job of an
                   aborted queue (complete, with a header marked bad, or
                   still being written when the abort rises) must be
                   recalled within 4 cycles of the abort or of its
                   completion, with no report, and the decode must go on.
                   The abort of a waiting job is also swept one cycle at a
                   time across a short decode up to its end
test-unit-tmr      mrn_tmr_reg (1 and 4 bits, with and without reset) and
                   mrn_tmr_ram, each with three copies and with one side by side
                   on the same random loads, writes, reads and resets of one to
                   six cycles, with loads in the first and last reset cycle and
                   in the first cycle after reset. Both builds must match a
                   reference register wherever its value is defined, keep a
                   load in the last reset cycle and show the reset value after
                   a reset without a load
================== ==================================================================

4. Top-level tests
==================

The top-level tests below run in ``make test-top``. A test named in
``dv/tests/known_issues.txt`` still runs and is reported, but does not fail the
target.

The scoreboard predicts the context and generation of every job from the
commit history and the R channel. A job whose descriptor's last R beat is
accepted in cycle t captures a commit whose access completes in cycle a when
a + 1 is at most t + 2 (interface specification, section 7.2), so the last
captured access completes in cycle t + 1, the capture boundary. For a merged
tag read t is the last beat of the job's own descriptor. The generation of
every record is checked, ABORTED records included.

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
dec_root_node    DEC_UCI at E = 32 with a Rate-1 root (A = 21) and a
                 single-parity-check root (A = 20). Directed blocks at L = 2
                 and the build's largest L, where the Rate-1 block must end
                 CRC_FAIL with metric 0 and payload 3F 6F 05 on the large
                 build, which the model is first held to. Then at least 120
                 jobs per list size at Es/N0 of 1 to 5 dB, and on the large
                 build at least 8 per list size whose model outcome changes
                 when the root is split into two children of 16
axi_err_data     SLVERR and DECERR on LLR reads, payload writes, encoder reads and
                 writes, then more traffic
desc_axi_err     SLVERR and DECERR on descriptor reads
cpl_err          SLVERR on a completion write, then recovery through CQ_BASE and
                 resume
ring_wrap        Ring wrap and the doorbell and CQ_CONS rules
priority_age     Strict priority, round robin and age promotion
gen_capture      The descriptor's last R beat placed on a known cycle and a commit
                 of the other operation class completing 4, 2 and 1 cycles before
                 the capture boundary, on it, and 1 and 2 cycles after it; the
                 generation and status (BAD_DESC when captured) of each record
                 are checked against the rule as well as by the scoreboard
bad_desc         Every BAD_DESC rule
unaligned        Payloads and LLRs at many byte offsets and lengths
outstanding      Outstanding limits under heavy backpressure
reset_mid        Reset with transactions outstanding, then a doorbell and an APB
                 access in the first cycle after reset
random_mix       Random jobs of all operations on several queues
rand_init        random_mix from a random start state
throughput       The mix of the throughput target in a steady-state window
enc_rate         ENC_DCI and ENC_BCH alone at E = 864 on every queue of the build,
                 rings kept full, with the memory model of ``throughput``. The
                 encodes completed in an 80,000-cycle window after 10,000 cycles of
                 traffic are reported. No count fails the test unless a lower bound is given
                 as ``+ENC_RATE_MIN=N`` (``TB_PLUSARGS`` of make)
occupancy        Decode occupancy at N = 1,024 and K = 128
ecc_inject       Single and double errors injected into context words, with jobs
                 running
commit_isolation Seeded traffic replayed with and without timing-neutral commits on
                 one queue, every other job's completion compared. Commits on
                 that queue are aimed at the planned last R beat of its
                 descriptor reads (section 4.7) one cycle before, on and one
                 cycle after the capture boundary, and each of the three must
                 be reached at least once
irq              Group and error interrupts, enables, W1C, the error log and its
                 overflow
doorbell_s64     The doorbell and CQ_CONS rules at 64 entries
cpl_rr           Record order between queues with a backlog of completion writes
comb_chain       A combining sequence with write-back and a final repetition, rule 8,
                 and an abandoned buffer reused with other sizes
comb_cases       A sequence started without COMB_FIRST, a failed COMB_FIRST job,
                 COMB_INV, a write-back held behind another ID, and a write-back
                 SLVERR followed by more decodes
comb_bad_desc    A COMB_FIRST job refused under rule 7 (A = 11, E = 8,193 or
                 E = 8,292) behind a sequence start on its buffer and ahead of
                 a repetition, in one doorbell. It must end BAD_DESC with
                 COMB_VALID 0, and the repetition starts from zeros. Then more
                 such jobs than the job table has entries on two buffers,
                 followed by sequences on both, and new sequences on both
                 buffers from another queue, which find no owner left
abort            Abort of a full 64-entry ring of decodes at the build's largest L
                 on a descriptor read in steady state, with 100-cycle memory latency
                 and backpressure; the settle time, measured as section 4.4 gives,
                 is compared with 3,000 cycles
abort_cpl_stop   Abort of a queue whose completion stream is stopped, other queues
                 running, then recovery
eng_offline      An engine, then the other, taken offline and back online under
                 random decodes, combining chains, encodes and commits, with
                 ENG_STATUS polled (decoding bit 0 while the LLRs are still read).
                 Once the engine's payload address is held at AWREADY before it
                 goes offline, and OFFLINE_IDLE must stay clear for 4,000 cycles.
                 From the read that first shows OFFLINE_IDLE until ENG_CTRL
                 clears it, the engine makes no AXI access (section 4.2)
================ ==================================================================

4.1 Interrupt, statistics and bus limit tests
---------------------------------------------

The tests below use a predictor of their own (``mrn_irq_model``) beside the
scoreboard. It sees only the ports: the write response of every record, the
APB accesses and the context each job captured, which the scoreboard derives
from the commit history. From these it computes IRQ_STATUS for every cycle
with the rules of the interface specification (section 13.1) and compares
``irq_o`` in every cycle and every IRQ_STATUS read with it. It also counts each
record for its queue and status in the cycle after its write response, and
checks every STAT_CPL read against that count, clears included.

============= ==================================================================
Test          Stimulus and check
============= ==================================================================
axi_limits    Descriptor fetch, LLR reads at E = 8,192, encoder payload reads,
              codeword, payload, combining and record writes on every queue at
              400 cycles of read and write latency. The memory model's own count
              must reach exactly 16 reads and 8 writes outstanding and never
              exceed them, with the bound checkers on.
irq_coal      Threshold 0 and 1, threshold 8 with a run of 8 records and of 7
              with the timer, the timer after one record, two groups
              interleaved under acknowledges, an acknowledge swept across the
              cycle of a record's count, two groups signalling in one cycle, a
              commit that moves a queue to another group with records counted
              and with jobs in flight, a threshold lowered below the count, a
              timer rewritten while it runs, a masked group, the error
              interrupt of a refused doorbell, and a reset in mid-count followed
              by an IRQ_STATUS read in the first cycle after it. Every edge of
              ``irq_o`` and ``irq_err_o`` is predicted.
stat_counters A random mix giving every status, with AXI errors on descriptor,
              LLR and payload reads, on payload and codeword writes and on a
              record write, STAT_CLEAR under traffic and in runs that meet
              record counts, single and double context errors, ABORTED records
              from a paused queue, engine 0 offline under decode traffic,
              decodes reported without a payload (an LLR read error, A below
              its limit, a recall and an abort after dispatch) with every
              engine but engine 0 offline, and a reset in mid-traffic with a
              counter read in the first cycle after it. Every counter is
              compared with the testbench's own count when the block is idle.
============= ==================================================================

Engine busy cycles are predicted as the sum of the cycle counts (record word
2) of every decode record, payload or not, because a job that never reached
an engine reports 0 cycles. A job is tied to its engine by the write ID of
its payload. A decode without a payload belongs to engine 0 while it is the
only engine online, and otherwise to either engine, so each engine's counter
is then checked against a range and the sum of both exactly. A recalled job
counts once, with the cycle count of its record. The AXI error counters are
predicted from the error responses that the memory model gave, one a burst.

4.2 Reconfiguration tests
-------------------------

The reconfiguration tests below run in the same target. Every record and output
buffer in them is checked by the scoreboard against the model, and every job
must post exactly one record under the generation it captured.

In ``eng_offline``, ``eng_offline_lock`` and ``eng_offline_all`` an engine
makes no AXI access from the completion cycle of the ENG_STATUS read that
first shows its OFFLINE_IDLE until the completion cycle of the ENG_CTRL write
that puts it back online. The testbench lays an access to engine e where it
carries ID 3 + e: an AWVALID cycle, the beats of the W burst that pairs with
that address in order, and the B handshake. Rate recovery serves every engine
on ID 1, so its AR and AW requests, write-back beats and responses count only
while every engine is offline and idle. Reads and writes on the other IDs are
not laid to an engine.

==================== ==============================================================
Test                 Stimulus and check
==================== ==============================================================
eng_offline_dispatch ENG_CTRL written at every cycle from two before the
                     descriptor's last R beat to three after the job's first LLR
                     read, so one write meets the dispatch; the job waits while every
                     engine is offline and is decoded by the online one
eng_offline_lock     A repetition holding its combining lock is recalled from an
                     engine taken offline while the waiting list is full and a later
                     repetition waits for the lock; no AXI access of an offline and
                     idle engine (section 4.2)
eng_offline_all      Every engine offline: decodes wait, encodes complete and no
                     engine makes an AXI access (section 4.2); one engine back
                     online decodes them all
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
                     new generation and may be at most 16 cycles later. Then three
                     times a pause with a descriptor read of the queue issued, a
                     commit of another L and LLR shift one cycle before, on and one
                     cycle after that job's capture boundary, and a resume; the
                     generation is checked against the rule and the decode by the
                     model at the captured context
abort_contend        Rule V1: queue 0 at priority 0 with a full 64-entry ring of
                     decodes at the build's largest L is aborted while every other
                     queue (3 small, 15 large) keeps a full 16-entry ring of encodes
                     or decodes at priority 1 to 3 throughout; the settle time is
                     measured as in ``abort`` and the record bursts are checked
                     as in ``abort_burst``
abort_burst          Rule V2: ``abort`` with the records of every tag read of the
                     aborted queue checked against its record bursts at the AXI
                     write port
comb_wb_recall       Rule V3, large build: SLVERR on a repetition's write-back while
                     it waits on engine 1 behind a long decode, then engine 1 offline;
                     the record is AXI_ERR, the LLRs are read once, no payload is
                     written, and the next repetition combines with the contents
                     from before the failed one
abort_comb_range     Rule V4, small build: a COMB_FIRST descriptor with COMB_BUF 20
                     read by an abort while buffer 4 holds a valid sequence; the
                     record is ABORTED and buffer 4 combines correctly afterwards
offline_reonline     Rule V6: engine 1 (engine 0 on the small build) decodes a long
                     job while a short one waits complete in its input buffer;
                     ENG_CTRL is set and cleared 60 cycles later, before the decode
                     ends, and the short job must be decoded there with its LLRs
                     read once; then the same with the engine kept offline, where
                     the short job is recalled and its LLRs are not read again while
                     ENG_STATUS still shows the decode running
abort_tag_err        Rule V8: a paused queue is aborted with SLVERR on one beat of the
                     first grouped tag read, on the tag beat of its second descriptor
                     and in a second round on the other beat; only that record has
                     TAG 0, and every record is ABORTED
enc_fail_cycles      ENC_DCI and ENC_UCI outside the limits of A or E and ENC_DCI with
                     a payload read error, each behind a long ENC_UCI encode; every
                     cycle count is at most the time from capture to record, and
                     above 0 for the failed jobs
reg_version          VERSION after reset, after writes of ones and zeros, and in the
                     first cycle after a second reset
==================== ==============================================================

The rules below come from the cases V1 to V8 of the design review and apply
to the tests above. ``abort_recall`` (section 4.6) sweeps an abort across
the recall of a job (rule V7).

===== ==========================================================================
Rule  Requirement
===== ==========================================================================
V1    An abort settles within 3,000 cycles under any traffic on other queues,
      measured as ``abort`` measures it, with no tolerance.
V2    Two consecutive records of one tag read leave as consecutive beats of
      one write burst, unless the burst of the first already holds 16
      records, the second opens a 4 KB page of the completion ring, or a
      commit between their captures changed the queue's IRQ_GROUP.
V3    A combining job whose write-back got SLVERR and whose engine then goes
      offline retires AXI_ERR, releases its lock without a flip and is not
      decoded again.
V4    An aborted COMB_FIRST descriptor whose COMB_BUF is at or above the
      build's buffer count invalidates nothing, and its record is ABORTED.
V6    The recall of a job that waits behind a running decode on an engine
      taken offline happens when that decode ends, with ENG_CTRL as it is
      then. An engine put back online before then decodes the job.
V7    An abort and a recall of the same job in one cycle: the abort wins
      (ABORTED, no second dispatch, lock released with no flip).
V8    On a grouped tag read with an error response on some beats, only the
      record of a descriptor carried by an errored beat has TAG 0. All are
      ABORTED.
===== ==========================================================================

An encode that fails before it is encoded (BAD_DESC in construction, a read
error on its payload) reports its own cycle count from its own start. The
busy counters count every job an engine reports, payload or not. VERSION
(0x038) reads 0x0000_0101.

The record bursts of an abort are checked against rule V2 from the ports
alone. Every descriptor read of the queue issued after the abort's APB write
is a tag read, and its address and length give the ring slots of its
descriptors. Every record write burst of the queue up to the last ABORTED
record gives, from its AW address and length, the burst and beat of each
slot it carries. For each pair of neighbouring descriptors of one tag read,
the two records must be consecutive beats of one burst, or one of the
exceptions of rule V2 must hold. Any other split fails the test, so a design
that sends the records one at a time fails on the first tag read of two or
more descriptors. An abort without such a read fails too, because it leaves
the rule untested. Only the first write of a slot after the abort is used,
and no test that calls the check gives a record write an error response.
``abort_contend`` applies the same check to its aborted queue.

COMB_BUF is six bits wide, so the large build with 64 buffers cannot be given
a descriptor at or above its count, and ``abort_comb_range`` runs on the small
build only. ``comb_wb_recall`` needs two engines and runs on the large build
only.

4.3 Cover point tests
---------------------

The tests below exist to reach cover points that the other tests leave open.
Their records and output buffers are checked by the scoreboard like those of
every other test.

================== ==================================================================
Test               Stimulus and check
================== ==================================================================
cov_abort_ops      Rings of ENC_BCH, ENC_UCI and DEC_DCI jobs aborted after 20 to
                   920 cycles, resumed and followed by more jobs
cov_abort_place    Long and short decodes aborted after 0 to 2,500 cycles, then a
                   ring of encodes aborted while their record writes wait for
                   their responses
cov_recall_place   Every engine or engine 0 taken offline 0 to 900 cycles after a
                   doorbell of three decodes, and back online 600 cycles later
cov_uci_err        ENC_UCI with SLVERR on the payload read and DECERR on the
                   codeword write, and an unaligned OUT_ADDR on every operation
cov_irq_groups     Threshold 1, threshold 4 and the timer on every interrupt group
cov_bursts         Runs of 1 to 20 encodes with record write responses held, runs
                   of 1 to 16 under heavy backpressure, then runs of 2 to 16 with
                   record and codeword write responses held and the codeword
                   responses released first. Then, nine times, a queue whose
                   completion ring has a 4 KB page opening at slot 9 to 17 gets
                   two encodes and 16 accepted descriptors behind eight held
                   record writes of another queue and is aborted, so that its run
                   of tag records is cut at the page. Last, a queue with 24
                   accepted descriptors is aborted while the record write
                   addresses are held, with a page opening at slot 5 to 23
cov_burst_lengths  Runs of 9 and of 11 to 15 tag records. A codeword write of
                   another queue is held at the write address channel, three
                   lone tag records of two other aborted queues take the first
                   record bursts, and a queue whose completion ring has a 4 KB
                   page opening at slot n is aborted with n + 4 accepted
                   descriptors. A length that does not form is tried again with
                   two lone records. The burst lengths are reported and not
                   checked, and the abort's bursts are checked against rule V2
                   as in ``abort_burst``
================== ==================================================================

4.4 Abort settle tests
----------------------

The settle time of an abort is measured as the interface specification
defines it (section 17.2), from the cycle in which the abort's APB write
completes to the later of the B handshake of the queue's last ABORTED record
and the cycle in which ABORTING clears. One measurement in the base test class
serves every test that gives a settle time, ``abort`` and ``abort_contend``
included. From the abort's write on, it reads the queue's STATUS every 32
cycles while records of the queue are owed, which catches an early clear, and
back to back, one read every two cycles, once the scoreboard has seen every
record complete. The clear therefore lies after the later of the last read
that showed ABORTING set and the last record's handshake, and no later than
the first read that showed it clear. The figure is taken at that first read,
so it is at most two cycles high while no other access holds the APB bus, and
each run reports the interval. ABORTING must not clear before the last
record's handshake, PAUSED must be clear in every read that shows ABORTING,
and the read that shows ABORTING clear must show PAUSED and no job in flight.
The figure is compared with 3,000 cycles in ``abort``, ``abort_contend``,
``abort_hold``, ``abort_four``, the four ``abort_skip`` tests and for queue 2
of ``abort_doorbell``, and it is reported without a limit in the others.

Apart from ``abort_lengths`` and the combining rings of the two
``abort_skip_refused`` tests, every aborted queue of the tests below has a
full 64-entry ring of DEC_UCI at A = 117 and E = 1,024 (N = 1,024) at the
build's largest L, and the memory has 100-cycle read and write latency and
random backpressure. Aborts of several queues are written
back to back, one APB write every two cycles, with the completion poller
held off so that no other access falls between them. Every record is
checked by the scoreboard, and a job that completed before its abort took it
must carry its own status. The generation of every record written after the
abort is compared with the queue's generation, which differs from queue to
queue, and the record bursts of every aborted queue are checked against
rule V2 as in ``abort_burst``.

============== ================================================================
Test           Stimulus and check
============== ================================================================
abort_hold     Case W1 of the design review: queue 1 at priority 3 keeps a
               full ring of long decodes, the other queues run rings of 16
               encodes or decodes at priority 1 and 2, and age promotion is
               turned off once every queue has run. Queue 0 and the other
               decode queues are then paused until queue 1 alone holds the
               decode room, which is two waiting decodes and one decoding and
               one buffered on each engine (6 entries on the large build, 4 on
               the small build), and queue 0 holds nothing. Queue 0 is resumed
               with a full ring, fetches into the room left over (2 decodes on
               the large build, none on the small) and is aborted as soon as
               both counts are seen. A count is taken at the ports, as the
               descriptors read without a record. The other decode queues are
               resumed after the abort. Settle at most 3,000 cycles.
abort_four     Queues 0 to 3 with full rings in steady state, so that their
               jobs are spread over every unit, aborted by four consecutive
               writes. Each settles within 3,000 cycles of its own write, is
               left paused with SQ_CONS equal to SQ_PROD and nothing in flight.
abort_all      Every queue of the build (16 large, 4 small) with a full ring,
               aborted by consecutive writes from the highest queue down. The
               settle of each queue, its place in the order of the writes and
               the cycle of its first tag read are reported, and the settles
               have no limit. Beyond the fourth abort each queue waits for a
               share of the tag buffer. On the large build the test passes
               when every job posts one record, every queue is left paused
               with SQ_CONS equal to SQ_PROD, the first tag reads of the fifth
               to the sixteenth queue written follow the order of the writes,
               and no queue reads its first tag while three others provably
               hold shares and a queue written before it has not yet read. A
               queue provably holds a share from its first tag read to its
               last. The first of the two order checks is stricter than the
               specification, because the order of tag reads among queues
               that hold shares is free, so it can fail when two shares are
               given before either queue reads. The small build has four
               queues, no more than the four shares, so neither order is
               checked there.
abort_doorbell Case T5 of the design review: queue 1 with 48 jobs and queue 2
               with a full ring aborted by consecutive writes, then doorbells
               on queue 1 that the ring rule would accept, one just after the abort and
               one once SQ_CONS has reached SQ_PROD while ABORTING is still
               set. Each must be refused with SQ_PROD unchanged, DB_REFUSED
               set, a DOORBELL log entry holding the written value and no
               PSLVERR. Queue 2 settles within 3,000 cycles.
abort_lengths  Runs of 1 to 16 tag records: the write channel is filled with
               eight record writes of an encode queue whose responses are held,
               a paused queue with that many accepted descriptors is aborted,
               and the responses are released once its tag reads are in. The
               burst lengths are reported for the record burst cover points and
               not checked, because the block chooses where runs of several tag
               reads split. The held responses lengthen the settle, which is
               reported without a limit.
abort_skip     Case U3 of the design review: queue 1 at priority 3 gives each
               engine one decode at N = 1,024 and the build's largest L, and
               queue 0 at priority 0 with a full ring puts one short decode
               (A = 40, E = 256) into each engine's second input buffer behind
               it. Queue 0 is aborted 300 cycles after the last LLR read of
               those jobs, with every engine decoding, so the engines drop
               the jobs behind during their decodes. Settle at most 3,000
               cycles. The decodes in front must have run on every engine,
               and each job behind them must be ABORTED with its LLRs read
               once and no payload written. STATUS and then ENG_STATUS are
               read and reported, not checked, once the queue's last record
               is written.
============== ================================================================

Three more tests place the aborted ring behind decodes that outlast the
limit, because the settle must hold under any traffic on other queues. Queue
0 at priority 3 gives each engine one DEC_UCI decode at E = 1,024 and the
build's largest L. The highest queue (15 large, 3 small) at priority 0 gets
its full ring 400 to 900 cycles after queue 0's doorbell and is aborted 150
to 500 cycles after its own, both offsets drawn from the test's seed. The
settle must stay within 3,000 cycles, queue 0's decodes complete with the
model's results, and no aborted job writes its payload. The tests are listed
below.

======================== ======================================================
Test                     Queue 0 decodes and aborted ring
======================== ======================================================
abort_skip_long          A = 700 (about 4,800 cycles a decode). The ring holds
                         DEC_UCI at A = 117 and E = 1,024.
abort_skip_refused       A = 700. The aborted queue has COMB_EN set. Its first
                         NE + 1 jobs are COMB_FIRST jobs that construction
                         refuses under rule 7 (A = 11, or E from 8,193 to
                         8,292), and the rest are COMB_FIRST decodes, job k
                         on buffer k mod NB. The buffers of the refused jobs,
                         of the next two and of the last job are left valid
                         by short sequences before the test. After the resume
                         a repetition without COMB_FIRST on each of them must
                         start from zeros, since every one was cleared.
abort_skip_refused_short As abort_skip_refused, with A = 117 on queue 0.
======================== ======================================================

COMB_VALID of every record and the contents-valid bit behind each repetition
are checked by the scoreboard as sections 16 and 17.2 of the interface
specification give them.

4.5 Jobs in flight of an aborted queue
--------------------------------------

The test below checks that an aborted queue keeps its jobs in flight until
the write response of its last record (interface specification, sections
5.3 and 17.2).

============== ================================================================
Test           Stimulus and check
============== ================================================================
abort_inflight A full 64-entry ring of decodes at the build's largest L is
               aborted after four descriptor reads. Once 48 records are issued
               the memory model holds the record write responses, and when no
               record has been issued for 300 cycles, STATUS, RING_SIZE and
               SQ_BASE are accessed in turn for 400 cycles while every
               completed record is consumed. Every STATUS read up to the last
               record's B handshake must show ABORTING set, PAUSED clear and
               jobs in flight above 0 (while the responses are held, exactly
               SQ_CONS less the completed records), and every RING_SIZE and
               SQ_BASE write up to it must be refused with PSLVERR, leave the
               register unchanged and not clear SQ_CONS. From 33 cycles after
               that handshake STATUS must show ABORTING clear, PAUSED set and 0
               jobs, and PAUSED is never set with ABORTING. Once the records
               are consumed the ring writes are accepted, and the resized ring
               runs four more decodes.
============== ================================================================

4.6 Abort recovery tests
------------------------

The tests below check the abort after a failed record write, the abort of
combining sequences and an abort that meets a recall. They run on the main
scoreboard, which follows a stopped completion stream as the interface
specification gives it (sections 12.3, 15.2 and 17.2):

* A record burst completes only when its response is OKAY and its first
  record is the one at CQ_PROD. After a burst fails, the queue may still
  issue bursts that continue behind it, before or after the resume, and none
  of them completes. The rewrite must start at the failed record after a
  resume and, for an aborting queue, after every earlier burst of the queue
  has its response.
* After the resume of a queue whose stream stopped during its abort, the
  first descriptor read must be at the first tag job without a completed
  record. A read after the abort's APB write counts as a tag read. A
  single-descriptor read within 32 cycles of that write may also be a fetch
  that was already on its way, so it is accepted as either.
* The memory model keeps nothing of a write with an error response, so the
  scoreboard takes the data of every record burst from the W channel. A
  record written again must keep the status, COMB_VALID, metric, generation
  and cycle count of its first hand-off, unless its descriptor was read
  again for its tag. A job whose first hand-off was not ABORTED must not be
  reported ABORTED by a later abort.
* An aborted COMB_FIRST job clears contents-valid of its buffer at its first
  hand-off, also when that write fails, and its record has COMB_VALID 0. A
  record written again raises no second clear.

The scoreboard also checks the generation of every record, so every ABORTED
record must carry the generation of its job's last descriptor read. A settle
in these tests runs from the abort's APB write to the later of the last
record's B handshake and the first STATUS read that shows ABORTING clear,
which can be up to 11 cycles late.

The stimulus of each test is given below.

================= ==================================================================
Test              Stimulus
================= ==================================================================
abort_tag_slverr  Queues 0 and 1 hold full 64-entry rings of decodes at the build's
                  largest L, with 100-cycle memory latency and backpressure, and
                  are aborted by consecutive APB writes once both have completed
                  records. The record of the eighth descriptor that queue 0 has
                  not yet read gets SLVERR, so a burst of its tag records fails.
                  Queue 0 then gets a commit, a new CQ_BASE and a resume. In a
                  second part queue 2 is stopped by SLVERR on its third record,
                  queues 2 and 3 are aborted by consecutive APB writes, and queue
                  2 gets a new CQ_BASE and a resume.
abort_comb_tag    Buffer 9 holds an abandoned sequence of two repetitions. A
                  COMB_FIRST descriptor and two more repetitions of the sequence
                  are read by the abort, once on a paused queue and once behind six
                  decodes of other buffers. Each time a new sequence without
                  COMB_FIRST follows on buffer 9.
abort_recall      A repetition on buffer 3 (A = 40, E = 256, L = 2) with every engine
                  taken offline just after its first LLR read. The abort's APB write
                  completes at every cycle from 10 before to 6 after the decode start
                  that the same job shows in ENG_STATUS with the engines online,
                  and the engines are brought back online 400 cycles later. A last
                  repetition ends the sequence.
abort_cpl_comb    The second repetition of a sequence on buffer 5 gets SLVERR on its
                  record write, with a third repetition and four decodes of other
                  buffers behind it. The queue is aborted while its stream is
                  stopped, then given a new CQ_BASE and resumed, and a last
                  repetition ends the sequence.
abort_comb_reread Two cases on combining queues. In the first, queue 2 is paused
                  with a COMB_FIRST descriptor and a repetition for buffer 5 and
                  aborted, and the burst of their tag records gets SLVERR. Queue 3
                  then runs two repetitions on buffer 5 with COMB_FIRST on the
                  first, queue 2 is given a new CQ_BASE and resumed, and queue 3
                  ends its sequence with two more repetitions. In the second,
                  queue 0 holds an abandoned sequence on buffer 6. A decode whose
                  record response is held and later gets SLVERR, and a decode
                  whose write-back response is held, run first. The queue is
                  paused, given a COMB_FIRST descriptor and a repetition for
                  buffer 6, and aborted. The held record fails once both are read
                  for their tags. After a new CQ_BASE and the resume, a sequence
                  without COMB_FIRST follows on buffer 6.
================= ==================================================================

A test passes when its log ends with its PASS line, the scoreboard and the
test report no error, and, under Verilator, no assertion fails. The checks of
each test are given below.

================= ==================================================================
Test              Pass criterion
================= ==================================================================
abort_tag_slverr  Queues 1 and 3 settle within 3,000 cycles. Queue 0 sets
                  CPL_STOPPED, logs a CPL_WRITE entry, completes no record of the
                  job whose record write failed, and stops with CQ_PROD at its
                  first owed record and SQ_CONS at its first tag job without a
                  completed record. After the resume at least one tag record is written
                  twice, and each such record follows a second read of its
                  descriptor and carries the generation of the new commit. Queue 2
                  shows ABORTING and CPL_STOPPED together before its resume.
abort_comb_tag    Every job of the sequence read by the abort is read after the
                  abort's APB write and ends once with ABORTED and COMB_VALID 0.
                  The first decode of each new sequence equals the model's decode
                  of its own LLRs with no combining (status, metric and payload),
                  with COMB_VALID 1.
abort_recall      In each of the 17 runs the job ends once with ABORTED and
                  COMB_VALID 1, its LLRs are read once and no payload is written.
                  The last repetition combines with the sums of the first, as the
                  model gives.
abort_cpl_comb    The record of the second repetition completes once after the
                  resume, not as ABORTED, with the status, COMB_VALID, metric,
                  generation and cycle count of its failed write. The last
                  repetition combines with the sums that the kept status leaves,
                  as the model gives.
abort_comb_reread In the first case queue 2 stops with SQ_CONS at its COMB_FIRST
                  job, whose failed record is ABORTED with COMB_VALID 0. After the
                  resume the COMB_FIRST descriptor is read again, both records
                  are ABORTED, and queue 3's next repetition combines with its own
                  sums (payload, metric and write-back against the model) with
                  COMB_VALID 1. In the second case no record of the COMB_FIRST
                  job is written before the stop and SQ_CONS stands at that job.
                  After the resume the decode whose record failed is not
                  ABORTED, the other three jobs are, the COMB_FIRST descriptor is
                  read again with COMB_VALID 0 in its record, and the first
                  decode on buffer 6 equals the model's decode from zeros.
================= ==================================================================

The recall of a job on an offline engine is not seen at the ports, because
it happens when the job's input buffer is complete. No cover point of the
testbench therefore counts the runs of ``abort_recall`` in which the abort's
APB write and the recall fall in one cycle. The decode start of the same job
on an online engine stands for the recall, and the 17 runs sweep the window
around it. On both builds under the simulator, seed 1
(``make build/tb/<build>/sim/abort_recall.res``), the cover points of section
5 saw the abort meet the job in rate recovery in 8 runs and in its input
buffer in 2, and saw the recall itself in 9, so the sweep reaches from
before the input buffer is complete to after the recall.

4.7 Commits at the capture boundary
-----------------------------------

``commit_isolation`` and ``list_commit_fetch`` place commits around the
capture of jobs that run in random traffic. A commit access starts two cycles
before it completes, so the testbench cannot wait until it sees the last R
beat. The memory model therefore plans that beat. With a descriptor lead set,
a descriptor read that takes the R channel keeps it idle for the lead and then
sends its two beats back to back, and the memory model publishes the cycle t
of the last beat when it takes the channel. The test takes the APB at once
and starts a CMD commit at the edge that completes it in cycle t, t + 1 or
t + 2, which is one cycle before the capture boundary, on it or one cycle
after it. A commit still misses its cycle when RREADY is low at a beat or
another access takes the APB first, so the offset counted is measured from
the last beat seen at the port, and a plan whose start edge has passed before
the APB is free gets no commit. The lead is 4 cycles in
``list_commit_fetch`` and 6 in ``commit_isolation``, whose committer also
writes a commit every 20 cycles. Both runs of ``commit_isolation`` use the
lead, so the replayed traffic sees the same memory timing.

Each test has floors of its own, which are never lowered. ``list_commit_fetch``
needs 20 commits on the boundary and 8 on each side of it, and
``commit_isolation`` one at each of the three offsets. Seeds 1 to 5 of both
tests were run at this revision, outside CI, on both builds and both
simulators with ``make
list-sweep LIST_SWEEP_SEEDS="1 2 3 4 5" LIST_SWEEP_TESTS="list_commit_fetch
commit_isolation"``. Neither test reads LIST_JOBS, so every run has the
test's own job count. The table below gives, for each run, the commits
placed, those that landed one cycle before the boundary (-1), on it (0) and
one cycle after it (+1), the records whose captured generation the
scoreboard compared with the model, and the errors. ``list_commit_fetch``
compares every one of its 160 records. ``commit_isolation`` counts the 14
jobs of the committed queue in its run with commits.

===== ========= ================= ============ ====== == == == =========== ======
Build Simulator Test              Seed         Placed -1 0  +1 Generations Errors
===== ========= ================= ============ ====== == == == =========== ======
large simulator list_commit_fetch 1            116    34 33 43 160         0
large simulator list_commit_fetch 2            109    28 30 45 160         0
large simulator list_commit_fetch 3            106    35 39 30 160         0
large simulator list_commit_fetch 4            114    37 30 42 160         0
large simulator list_commit_fetch 5            113    32 37 40 160         0
large simulator commit_isolation  1 to 5, each 14     7  4  3  14          0
large Verilator list_commit_fetch 1            113    27 43 39 160         0
large Verilator list_commit_fetch 2            120    31 49 35 160         0
large Verilator list_commit_fetch 3            118    41 35 36 160         0
large Verilator list_commit_fetch 4            112    30 43 33 160         0
large Verilator list_commit_fetch 5            119    34 39 41 160         0
large Verilator commit_isolation  1 to 5, each 14     7  4  3  14          0
small simulator list_commit_fetch 1            115    42 31 35 160         0
small simulator list_commit_fetch 2            114    43 32 36 160         0
small simulator list_commit_fetch 3            115    41 27 40 160         0
small simulator list_commit_fetch 4            114    40 25 45 160         0
small simulator list_commit_fetch 5            120    38 37 43 160         0
small simulator commit_isolation  1 to 5, each 14     7  4  3  14          0
small Verilator list_commit_fetch 1            118    43 33 39 160         0
small Verilator list_commit_fetch 2            127    20 52 52 160         0
small Verilator list_commit_fetch 3            120    31 42 39 160         0
small Verilator list_commit_fetch 4            124    42 37 41 160         0
small Verilator list_commit_fetch 5            111    28 38 37 160         0
small Verilator commit_isolation  1 to 5, each 14     7  4  3  14          0
===== ========= ================= ============ ====== == == == =========== ======

Every run meets its floors. The fewest commits on the boundary in a run of
``list_commit_fetch`` were 25 and the fewest on one side 20, against floors
of 20 and 8. Every commit of ``commit_isolation`` landed at the offset it was
aimed at.

4.8 Hardening tests
-------------------

The tests below cover the context scrubber (interface specification, section
7.4) and the triplicated state (section 19). A monitor of the scrubber tests
checks every read of ECC_INJECT, ECC_COUNT, SCRUB_PERIOD, SCRUB_COUNT,
UPSET_STATUS, STAT_UPSET, GEN and ACTIVE_CTX against the model, which replays
the context store and the scrubber's walk from the register writes and the
captures. The top-level testbench builds of both simulators take a copy
module of their own in place of ``mrn_tmr_copy``, which behaves as the
shipped one until a test arms it to flip one bit of the value it loads at the
next clock edge, so every upset runs through the shipped vote and rewrite.
The bound checker ``mrn_tmr_reg_chk`` (section 6) checks the vote and the
repair of every upset.

===================== ==========================================================
Test                  Stimulus and check
===================== ==========================================================
scrub_regs            Reset values and writes of the new registers, writes to
                      read-only ones, the 16-bit SCRUB_PERIOD, clean traffic at
                      a period of 4 and an access in the first cycle after reset
scrub_single          Eight single-bit errors on data and check bits injected by
                      commits, with the walk stopped and running; SCRUB_COUNT
                      read just before and after each write-back, and a later
                      job sees ECC_COUNT at 0 and the right context
scrub_double_once     Period 16 over 12 walks: each of three double errors gives
                      exactly one SCRUB entry and one error interrupt, timed to
                      the cycle, and a clean commit stops the reports
scrub_commit_offsets  A commit that takes effect one cycle before the scrubber's
                      read, in it, in its check cycle and one cycle after, on
                      two queues; the committed context flips the operation
                      class, so a job that ran on a stale word would get
                      BAD_DESC
scrub_period_zero     Period 0 stops the walk, a new period restarts it at queue
                      0, also from mid-walk and in the cycle of a read
scrub_capture_double  A double error that reaches a capture before and after
                      the scrubber has reported it: BAD_DESC, an ECC_DOUBLE
                      entry and a paused queue
scrub_doorbell_meet   A refused doorbell offered in the cycle before, of and
                      after a SCRUB report
upset_random          Random traffic of all five operations with commits, pause
                      and resume, abort and resume, and engines taken offline
                      and back, with 300 upsets of one random bit of one random
                      copy of a random register of the scheduler or the
                      register block, at most one a cycle; every job is checked
                      by the scoreboard, STAT_UPSET must equal the number of
                      upsets and UPSET_STATUS[0] must be set and clear by W1C.
                      On the small build, which has no copies, both must stay 0
upset_directed        Every register of each scheduler sub-unit and of the
                      register block upset once under traffic, the shadow
                      contexts between their write and the commit and around
                      the commit, the tag buffer during three aborts of a full
                      ring, and the counter's and the status bit's offsets,
                      W1C and STAT_CLEAR[3] at every phase around an upset
                      (large build)
===================== ==========================================================

``upset_random`` also runs on the large build with seeds of its own as
``upset_random_2`` and ``upset_random_3``.

4.9 Bus limit and legal-input tests
-----------------------------------

The memory model counts the transactions outstanding at the AXI port in every
top-level test. A read is outstanding from its AR handshake to its last R
beat and a write from its AW handshake to its B handshake. An AR handshake
with 16 reads outstanding, or an AW handshake with 8 writes outstanding,
fails the test and reports the count of each ID. A last R beat or a B
handshake in the same cycle as the new address handshake does not free its
place. The tests below add stimulus for the read limit and for input that the
interface specification allows (sections 5.2, 5.3, 7.3, 15.1 and 17.2). Every
record in them is checked by the scoreboard.

=============== ===============================================================
Test            Stimulus and check
=============== ===============================================================
reads_in_flight Memory latency 100 cycles, ARREADY always high and R beats
                offered in 60 % of cycles. Queues 1 to 3 get 64-entry rings of
                DEC_UCI at A = 20 and E = 60, accepted while every engine is
                offline. ENG_CTRL is then cleared, queue 0 gets four DEC_UCI
                jobs at A = 40 and E = 8,192, and queues 1 to 3 are aborted by
                consecutive writes 150 to 350 cycles after its doorbell in
                steps of 25, one run from reset each. Each abort must leave its
                queue paused with SQ_CONS equal to SQ_PROD, and its settle is
                reported without a limit. The reads outstanding must reach 16
                in at least one run
ecc_inject_wide ECC_INJECT written with 0x7, 0x3FFFFF and 0x10101 and read back
                each time, then commits of 0x100 with 0x7 and with 0x10101
                armed. ECC_INJECT must read 0 and GEN one more after each
                commit, and ECC_COUNT 0, because no job captured the word.
                The code is given only as SECDED, so ACTIVE_CTX of a word with
                three flipped bits may be its stored data bits (0x107 and
                0x001) or these with one more data bit changed outside the
                flipped ones, as a miscorrection gives. A clean commit and
                four encodes follow
tag_read_page   A 64-entry decode ring whose SQ_BASE lies 1, 3 and 31 slots
                below a 4 KB page, with 64 descriptors accepted while every
                engine is offline, is aborted, so each descriptor is read for
                its tag and a merged tag read meets the page. Every record must
                be ABORTED with its TAG and captured GEN, the queue must be left
                paused with SQ_CONS equal to SQ_PROD, and the record bursts
                are checked against rule V2. A fourth run at 1 slot below
                commits the queue every two cycles until every tag has
                arrived. The tag reads that end or start at the page are
                reported
=============== ===============================================================

5. Cover points
===============

The covergroup ``cg_job`` of the scoreboard samples every completion. Its
points are the operation, the status, the rate-matching mode, the list size,
the queue, the BAD_DESC rule and the error kind, with the crosses of operation
and rate-matching mode and of operation and status. The error kind of a job
whose record write had an error response is the record write.

The coverage file names the bins of an array by their index, not their
value, so the BAD_DESC rule point has bins 0 to 8, and bin n counts rule n
(bin 0 counts jobs that break no rule). Two of its bins cannot be reached on
the large build and are excluded. Rule 5 needs a list size above the build's
maximum, and the context's two LIST_LOG2 bits give at most L = 8, the large
build's maximum. Rule 6 needs a COMB_BUF of NB or above, and the six bits of
COMB_BUF name at most buffer 63, below the large build's 64 buffers. Rule 4
is hit by the misaligned outputs of ``bad_desc``, twice in its
Verilator run on the large build (``test-top``, seed 1).

The record burst points (``mrn_cov_burst_c``) count the bursts of each length
from 1 to 16. Records from the job table were seen only in bursts of one to
three, so the longer bursts are runs of tag records, which the block may
split between tag reads (interface specification, section 17.2).
``cov_bursts`` cuts such a run at a 4 KB page of the completion ring to reach
each length, first with eight record writes of another queue waiting for
their responses, then with the record write addresses held (AWREADY low for
write ID 0). Behind the held responses the large build puts up to 16 tag
records into one burst and the small build up to 8, because the held records
take eight of the completion writer's 16 record slots. Behind the held
addresses no burst of either build held more than 8 records. The Verilator
run of ``cov_bursts`` on the large build (``test-top``, seed 1) hits each
length from 9 to 16, and those of 13, 14 and 15 records once each.

``cov_burst_lengths`` reaches the lengths of 9 and of 11 to 15 on the small
build. It blocks the write address channel with a held codeword address
(AWREADY low for write ID 2), which takes no record slot, because the encoder
issued no second codeword write while the response of the first was held.
Three lone tag records of queues 2 and 3 take the first record bursts, and
the tag records of queue 0 then gather into one run until the page cuts it.
At seed 1 every wanted length formed at the first try, each in exactly one
burst, in the simulator runs of both builds and the Verilator run of the
small build (``make build/tb/<build>/<sim>/cov_burst_lengths.res``). The
large build's Verilator run was not made at this revision.

The covergroup ``cg_irq`` of the interrupt predictor samples each coalescing
case with its group. Its bins are listed below.

===================== ==========================================================
Bin                   Case
===================== ==========================================================
threshold_one         A record signals at a threshold of 0 or 1
threshold_many        Records reach a threshold of 2 or more
timer_expiry          The timer signals with no record in its expiry cycle
timer_with_count      The timer signals together with a record of its cycle
ack_on_signal         An acknowledge meets a signal of the same group
ack_on_completion     An acknowledge meets a record count of the same group
group_move_pending    A queue's record counts for a new group while its old
                      group holds unsignalled records
reset_mid_count       A reset while a group holds unsignalled records
two_groups_one_cycle  Two groups signal in one cycle
===================== ==========================================================

The covergroup ``cg_stat`` samples each counter class when a check compares it
with a count above zero. Its bins are the five STAT_CPL statuses (OK,
CRC_FAIL, ABORTED, BAD_DESC, AXI_ERR), the engine busy count, STAT_AXI_RD,
STAT_AXI_WR, STAT_AXI_CPL, the corrected and uncorrectable counts of
ECC_COUNT, and a STAT_CLEAR in the cycle of a record count.

The cover properties below watch the interfaces between units inside
``mrn_top``. ``mrn_cov_top`` is bound into ``mrn_top`` and follows every job
from its descriptor read, by its job-table index, through dispatch,
construction, rate recovery, the engine input buffer, the engine and its
report, to the hand-off of its record. ``mrn_cov_sel`` is bound into each
``mrn_sel``.

======================= ===================================================
Cover property          Case
======================= ===================================================
mrn_cov_abort_fetch_c   CMD abort while a descriptor read of the queue is
                        open
mrn_cov_abort_cons_c    CMD abort while a job of the queue is in
                        construction
mrn_cov_abort_rrec_c    CMD abort while a job of the queue is in rate
                        recovery
mrn_cov_abort_ibuf_c    CMD abort while a job of the queue waits in an
                        engine input buffer
mrn_cov_abort_run_c     CMD abort while an engine decodes a job of the
                        queue
mrn_cov_abort_enc_c     CMD abort while the encoder holds a job of the
                        queue
mrn_cov_abort_retire_c  CMD abort while a job of the queue has reported and
                        waits for its record hand-off
mrn_cov_recall_cons_c   Recall of a job whose engine went offline while the
                        job was in construction
mrn_cov_recall_rrec_c   Recall of a job whose engine went offline while the
                        job was in rate recovery
mrn_cov_recall_ibuf_c   Recall of a job whose engine went offline while the
                        job waited in its input buffer
mrn_cov_commit_cap_c    CMD commit of a queue in the cycle of a capture on
                        that queue
mrn_cov_burst_c         A record burst of n beats, one property for each n
                        from 1 to 16
mrn_cov_tie_pass_c      A decode reports OK after its last step left two
                        live paths with the smallest metric
mrn_cov_scrub_*_c       A scrubber read that finds no error, a single
                        error written back, a double error reported, one
                        held back by the report flag, one held back by a
                        DOORBELL entry, and a read cancelled by a commit
                        (``mrn_cov_scrub``, bound into the scrubber)
mrn_cov_upset_*_c       An upset in the arbiter, the fetch path, the job
                        table, the tag buffer, the retire point, the rest of
                        the scheduler and the register block (large build,
                        excluded on the small build, which has no copies)
======================= ===================================================

Whether a survivor passes its CRC is not seen on any interface, so
``mrn_cov_tie_pass_c`` covers tied survivors at a passing result rather than
two passing survivors with one metric.

6. Proofs and coverage
======================

The proofs below run in ``make formal`` at the formal configuration (two
queues, two engines, four job-table entries, two combining buffers), two at a
time, each under the time limit of its own file. An undecided proof or a
time-out is a failure. Their properties are written once, as clocked
expressions in checker modules that are also bound into every simulation,
except for the scrubber properties and the part of the tmr proof that names
the flipped bits, as given below. Each harness states its environment as
assumptions.

=============== ================================================ ============
Proof           Properties                                       Mode
=============== ================================================ ============
lock            Every lock answer, release and lookup of the     unbounded
                lock table against a reference table, the abort  (PDR)
                invalidate included, and release only by the
                owner
ctx             Capture of context and GEN with a commit in the  bmc, 16
                same cycle, GEN reads, the commit pulse and the  cycles
                stored state, the scrubber's write-backs,
                reports and cancels, and UPSET_STATUS, with
                ECC_INJECT never written
ctx_inject      The same properties with ECC_INJECT writes of    bmc, 7
                one or two bits                                  cycles
ctx_scrub_cover Reachability of a scrubber read, a write-back    cover, 8
                and a report, with ECC_INJECT writes             cycles
sched           Job-table ownership and pending counts, tag-     bmc, 19
                buffer share ownership, bound and index order,   cycles
                the span from each queue's tag base to its
                clear mark, records per queue in index order
                and once each, one record per accepted job, no
                job owed by an idle queue, combining lock use,
                and no dispatch, an ABORTED record and a lock
                release with no flip for a job recalled while
                its queue is aborting
sched_cover     Reachability of a retired record, a lock         cover, 20
                release, an ABORTED record, a tag record, both   cycles
                engines reserved, a recall, a record after a
                recall, a ring resize after a retire, and the
                drop of an aborting queue's job behind a
                decode, of a refused combining job and after
                the job's early record, and the record of a
                dropped job
sched_resend    Reachability of a failed tag record, a rewind    cover, 22
                of tag reads, a record written again after a     cycles
                failed write, and the lock release of a
                combining job reported by its engine without a
                rate-recovery report and of a refused
                combining job dropped by its engine
tmr             Output of ``mrn_tmr_reg`` and read data of       unbounded
                ``mrn_tmr_ram`` against plain registers under    (PDR)
                upsets, every copy equal to the others one
                cycle after an upset, ``upset_o`` high
                exactly while the copies differ, and a load
                in a reset cycle held after it
=============== ================================================ ============

The scheduler and context proofs read every scheduler and register-block
register in three copies, as the large build has them, because the formal
configuration sets TRIPLE_STATE. Synthesis for the proof merges the three
copies of a register into one flip-flop, because they load the same next
value from the same reset, and the disagreement outputs fold to zero. At the
revision that first held the job table in the primitive, the scheduler's proof
model had 4,296 flip-flop bits with three copies and 4,290 with one. These
proofs therefore treat the primitive as a register, and the tmr proof covers
its vote and rewrite.

The table below gives the run time of each proof with three copies, two
proofs at a time on the shared build machine with 8 cores. Every proof
passed. The three scheduler proofs were run by their own targets at this
revision, at a load average of 6 to 12. The other rows come from one run of
``make formal`` at an earlier revision, at a load average of 3 to 21. The
register block, its context properties, the lock table and the voted-register
primitive have changed since, and those proofs were not run again for this
table.

====================== ========= ==================
Target                 Depth     Time
====================== ========= ==================
formal-sched           19        183 s
formal-sched_cover     20        145 s
formal-sched_resend    22        142 s
formal-ctx             16        132 s
formal-ctx_inject      7         30 s
formal-ctx_scrub_cover 8         20 s
formal-lock            unbounded 10 s
formal-tmr             unbounded 1 to 2 s each task
====================== ========= ==================

The scheduler's registers in the primitive slowed the main proof with one copy
as with three. At a load average of 14 to 18, the revision that first held the
job table in the primitive ended step 17 after 231 s with three copies and
after 247 s with one, against 129 s before the hardening, and both runs ran
into the time limit in step 18. The main proof therefore runs ABC's dc2
rewriting on the model before bmc3.

At the revision before the last changes of the job table and the register
block, at a load average of 25 to 40, in which a sample taken with ps showed
each proof's engine getting about half a core, the main proof took 615 s with
dc2 and three copies. Without dc2 it ran into the time limit in step 18 with
three copies, after ending step 17 at 219 s, and took 660 s with one copy (a
copy of the tree with TRIPLE_STATE cleared in the formal configuration). The
margin under the time limit therefore depends on the load of the machine. The
context proof took 201 s there without the scrubber properties and 240 s with
them. The cover proofs reach each cover at the same step as before the
hardening.

Before the hardening, at a load average of 14 to 18, the same targets took
372 s (sched), 178 s (sched_cover), 268 s (sched_resend), 61 s (ctx) and
12 s (ctx_inject).

The registered grant of the fetch pick moved the first tag record to step
17 and a lock release to step 18. The covers therefore run to 20 cycles,
and the covers reached at step 20 or later keep their own cover task to 22
cycles.
Each step about doubles the time of the main proof. A run to 18 cycles
finished step 16 after 91 s and step 17 after 180 s, and took 216 s in all,
so the bound of 19 is the deepest at which the proof ends within 10 minutes
and its time limit of 700 s.

The margin under the limit depends on the load of the machine. An earlier
run of the main proof, before the hardening and at a load average of 21 to
28, reached step 17 after 265 s and ran into the time limit in step 18.

The scheduler harness leaves abort, pause and resume, ENG_CTRL, engine
recalls, and SQ_BASE and RING_SIZE writes free. For these inputs it assumes
only what the specification allows: APB commands at least two cycles apart,
recalls as the engine makes them, and ring writes only while the queue is
idle with every descriptor consumed, as the register block refuses them
otherwise. A recall is either that of an offline engine, of a job whose rate
recovery has reported, or a drop. Any engine, decoding or not, may drop a
buffered job of a queue that it sees aborting in that cycle or the one
before, also a combining job that rate recovery never reports. A recalled job
is owed no report until it is dispatched again.

The one-record property (``a_rec_one_per_job`` and ``a_rec_none_lost``) holds
that a retired record belongs to the oldest accepted job of its queue that is
still owed one, and that a queue the scheduler reports idle owes none. An
entry is freed only by its own retire, so a lost record shows as an entry
held, and a duplicate as a retire with no job owed.

The scheduler and context proofs are bounded. Two unbounded attempts were
run on each and neither closed:

=========== ================================== ======================================
Proof       Attempt                            Outcome
=========== ================================== ======================================
sched       PDR                                1 property proved in 6 minutes, the
                                               rest timing out in frames up to 12
sched       k-induction, yices, depth 6        Base case passed, induction failed
                                               at ``a_own_done`` from a state no
                                               reset reaches
ctx         PDR                                8 properties proved in 6 minutes, the
                                               rest timing out in frames 3 to 5
ctx         k-induction, yices, depth 3        Base case passed, induction step 1
                                               undecided after 4 minutes
=========== ================================== ======================================

The cover proofs give the length of the scheduler's sequences at the formal
configuration. The table below gives the step at which each cover is reached
from reset, in the runs of the table above.

====================== ============ ==== =========================================
Cover                  Task         Step Event
====================== ============ ==== =========================================
c_recall               sched_cover  13   A recall
c_abort_record         sched_cover  14   An ABORTED record
c_retire               sched_cover  15   A retired record
c_drop_busy            sched_cover  15   A drop while the online engine decodes a
                                         job of the other queue
c_ring_resize          sched_cover  16   A ring resize after a retire
c_tag_record           sched_cover  17   A tag record
c_recall_record        sched_cover  17   A record after a recall
c_both_engines         sched_cover  17   A record while both engines hold a
                                         reserved buffer
c_drop_refused         sched_cover  17   A drop of a combining job that rate
                                         recovery never reported
c_drop_record          sched_cover  17   The record of a dropped job
c_lock_release         sched_cover  18   A lock release
c_drop_owed            sched_cover  18   A drop after the job's early record was
                                         handed off
c_tag_rewind           sched_resend 17   A rewind of tag reads
c_tag_fail             sched_resend 18   A failed tag record
c_tag_fail_rewind      sched_resend 19   A rewind after a failed tag record
c_resend               sched_resend 20   A record written again after a failed
                                         write
c_drop_refused_release sched_resend 20   The lock release of a dropped job that
                                         rate recovery never reported
c_comb_no_rrec_release sched_resend 21   The lock release of a combining job that
                                         its engine reported without a
                                         rate-recovery report
====================== ============ ==== =========================================

The main proof's 19 cycles (steps 0 to 18) hold the write result of a
job-table record, the hand-off of a tag record and the earliest write result
of one, which comes no sooner than the cycle after its hand-off, so the
pending counts, the share checks and the one-record property all meet records
of both kinds. The resend lies two steps past the bound, so the record order
after a failed write is proved only up to the failure and rests on simulation
from there, as do a full round of the four-descriptor ring and all four
job-table entries used and freed again. The drop of a job and its record lie
inside the bound, but no lock release of a dropped job comes before step 20,
so ``a_drop_no_flip`` rests on ``test-unit-sched``, which fails a flip in any
release of a dropped job.

The context harness puts no handshake on the APB inputs, so an access can complete in
every cycle in which the register block is ready. Sixteen cycles then hold
several rounds of shadow write, commit and capture of both queues, and the
seven cycles of the injection proof hold an ECC_INJECT write, a commit and
captures of the stored word. The injection proof stops there because the
SECDED decoder makes each later cycle several times slower. Later injections
run in the simulations, where the same properties are bound.

The register block's checker states its scrubber and UPSET_STATUS
properties with implications, which the proof's front end does not read.
``dv/formal/ctx/mrn_ctx_scrub_chk.sv`` restates each of them under the same
name as a single clocked expression, with the same reference schedule and
reference decoder, and the context proofs bind it into the register block.
The two statements must be changed together. The active context words reset
to a clean word, so the scrubber meets an error only after an ECC_INJECT
write. The cover proof reaches a scrubber read at step 4 and a write-back
and a report at step 6, so both fall inside the seven cycles of the
injection proof, while the 16 cycles of the main context proof hold reads,
cancels by commits and UPSET_STATUS writes without an error to correct.

The ``tmr`` proof runs the shipped ``mrn_tmr_reg`` and ``mrn_tmr_ram`` with
TRIPLE set and replaces only ``mrn_tmr_copy`` by a proof copy of its own. The
proof copy inverts the value it stores at a clock edge in the bits that a
free input sets. In any cycle the free inputs may set any number of bits of
one copy, but never bits of two copies, and none while reset is asserted. A
different copy may be upset in the next cycle. For the array the rule spans
every copy of every word and of the read data register. The properties of
this proof stand in its harness, because they name the flipped bits, which
only the proof copy has. The checker described below carries the vote and
the repair into every simulation.

The output is compared with a plain register that takes the same en_i and
d_i, and the array's read data with a plain array that takes the same writes,
masks and reads. A register without a functional reset, and every array bit,
is compared from its first load on, in reset or after it. A reset cycle
without a load leaves it undefined until the next load, because the large
build's copies then take the reset value while the small build's register
holds. In the cycle after a reset cycle with a load, the register must hold
the loaded value without a functional reset and the reset value with one.
Each copy must equal the voted value, inverted in exactly the bits that were
flipped at the edge before, and ``upset_o`` must be high in exactly the cycles
after an upset. A held register must keep its output. The table below gives
the tasks of ``dv/formal/tmr/tmr.sby``.

=================== ============================================= ============
Task                Design under proof                            Mode
=================== ============================================= ============
reg1                ``mrn_tmr_reg``, 1 bit, reset value 1         unbounded
reg1_noreset        ``mrn_tmr_reg``, 1 bit, no functional reset   unbounded
reg4                ``mrn_tmr_reg``, 4 bits, reset value 0x5      unbounded
reg4_noreset        ``mrn_tmr_reg``, 4 bits, no functional reset  unbounded
ram                 ``mrn_tmr_ram``, three words of 2 bits, with  unbounded
                    a read of the unused fourth address
reg_cover           Upsets of the 4-bit register while it holds,  cover, 8
                    while it loads, in reset, in two copies on    cycles
                    consecutive cycles and in all bits of a copy,
                    and a load in the last reset cycle
reg_cover_noreset   The same covers without a functional reset    cover, 8
                                                                  cycles
ram_cover           Upsets of a word that is read, of a word that cover, 8
                    is written and of the read data register,     cycles
                    and a read of a word written in the last
                    reset cycle
=================== ============================================= ============

``make formal-tmr`` runs the tasks one after another. Each task ended within
2 s, and every cover was reached by step 3.

``mrn_tmr_reg_chk`` is bound to every instance of ``mrn_tmr_reg`` and so to
every word and read register of ``mrn_tmr_ram``. Its file list
``rtl/common/tmr_chk.f`` is part of the checker list of the top-level
testbench and of the unit tests of the scheduler, the register block and the
primitive, so it runs in every simulator and Verilator run of those
testbenches. It reads the copies upward through the primitive's own names, so
it checks the shipped copy and the testbench's upsettable one alike. An
instance with one copy has nothing to check. The array needs no checker of
its own, because every word and the read register are instances of the
register. The table below gives its properties.

=========== ====================================================================
Property    Check
=========== ====================================================================
a_vote      When the copies differ, ``q_o`` equals any two of them that are
            equal.
a_repair    When the copies differ in a cycle out of reset, all three are equal
            in the next cycle.
a_upset     ``upset_o`` equals the checker's own compare of the copies.
=========== ====================================================================

``a_repair`` holds only while no register is upset at two edges in a row,
which the tests never do, because the upset injector arms one upset at a time
and waits at least two edges between them. The vote and the repair are
checked only in cycles in which the checker's compare flags a difference,
because the large build holds about 1,500 instances. The checks use case
equality, so a register whose copies agree on an unknown value in a
four-state run passes them.

The table below gives the cost of the checker on the large build's top-level
testbench in Verilator. The builds ran with
``make build/tb/large/vlt/Vtb_top TB_VLT_JOBS=1`` and the runs with
``make build/tb/large/vlt/random_mix.res``, without the checker from a checker
list that leaves out ``rtl/common/tmr_chk.f``. The two runs of a pair were
started together on the shared build machine. The first form of the checker
held the vote, the pair compare and the copies as signals of its own and
checked the vote in every cycle.

================================== ================= ================= ========
Measure                            Without checker   With checker      Change
================================== ================= ================= ========
Generated C++, first form          232.1 MB          263.0 MB          +13.3 %
Generated C++, final form          232.1 MB          247.7 MB          +6.7 %
Build CPU (wall), final, pair 1    705 s (12.1 min)  549 s (9.5 min)   -22 %
Build CPU (wall), final, pair 2    790 s (13.2 min)  606 s (10.1 min)  -23 %
random_mix run, first form         18.7 s            20.7 s            +10.8 %
random_mix run, final, mean of 3   19.9 s            20.5 s            +3.3 %
================================== ================= ================= ========

The first form added about 11 % to the run, so the final form replaced it. In
both pairs the build with the checker took less time than the build without
it, so these build times do not resolve the checker's share, and the size of
the generated C++ is the steadier figure of its build cost.

Every Verilator run of a top-level test is built with line coverage and the
covergroups and writes its own coverage file. ``make coverage-report`` merges
the files of each build and compares the line and branch figures of the RTL
with 90 % and checks that every cover bin and cover property is hit.
``make coverage`` runs the Verilator tests of both builds first, and
``make ci`` reports on the runs of its test step. Simulation models of the
macros and the checkers are excluded, and so are cover bins that no job of a
build can reach, each with its build and its reason in
``dv/coverage/exclusions.txt``. A missed figure is a failure unless
``dv/coverage/known_misses.txt`` lists it with its reason, and a listed figure
that is met is a failure too.

7. Mutants
==========

The mutants are one-line faults in the RTL, listed in ``dv/mutants/mutants.tsv``
with their file, line, old text, new text and the run that must catch them.
They are deliberate test bugs, applied by ``scripts/mutants.py`` to a copy of
the tree and never to the product.

7.1 Drawing and running
-----------------------

``scripts/mutants.py draw`` picks lines with shuf and gives each the first
operator of its fixed list that matches. A draw can be limited to one file and
to the lines changed after a revision, and it then takes one line that the
script classes as control and one as data. A line that already has a row is
not drawn again. The table is committed before any run, and later draws only
add rows.

``make mutants`` runs every row, two at a time by default (MRN_MUTANT_JOBS).
Each unit run is first made on an unpatched copy, and when it fails there its
rows are not run and fail, because every fault would otherwise count as
killed. A row is killed only when its run fails, the testbench's cycle
watchdog included. A build failure or a wall-clock time-out (900 s for a
test, 600 s for a proof) is not a kill, and a time-out also ends the tools
that the run started. A row listed in ``dv/mutants/equivalent.txt`` is run as
its equivalence proof instead of its test, and a listed row of
``dv/mutants/survivors.txt`` that survives is a known survivor. Every other
outcome is unexpected and fails the run, whose last line gives the counts of
killed, proved, known surviving and unexpected rows.

A row leaves the table only when it does not build or its line is gone. After
a change of the RTL, ``make mutants-check`` follows each row to its line,
through the file's diff since the table was last committed or else by its text
where that occurs once, and ``scripts/mutants.py check --update`` writes the
new line numbers. A row whose line changed its text is moved by hand to the
same fault on the line that now does the same job.

7.2 Rows of the table
---------------------

The rows were added in the draws below.

============ ==================================================================
Rows         Lines drawn in
============ ==================================================================
1 to 30      The first draw, across the ten units
31 to 36     The new completion writer and the AXI master
37 to 56     Lines changed since the first draw: recall and abort in the
             scheduler, the retire point, the engine's abort drop,
             coalescing, statistics, record bursts, the 2L-to-L selection,
             the least-reliable search and the AXI read buffers
57 to 60     The retire point and the completion writer of release 1.0
61 to 71     The register block and the job table's counters
72 to 80     The tag buffer, the retire stages and the burst joining
90 to 99     The encoder, selection unit, lock table, construction and search
120, 121     The register block's registered clears and statistics read
140 to 152   Rate recovery, the read realigner, the encoder output and
             construction
153 to 170   The register block's setup-phase read select, the encoder's
             input CRC, and the scheduler's fetch pick, fetch request, grant
             register and tag buffer
171 to 181   Rows brought back with their original faults (section 7.3)
182 to 185   The triplicated register (184 and 185 planned, see below)
186, 187     The context scrubber
============ ==================================================================

Row 80 was planted rather than drawn. It turns the joining condition of the
completion writer into a constant 0, which keeps every record in a burst of
its own, for ``abort_burst``. Twice two branches drew the same ids, and the
merge renumbered one side: the encoder, selection, lock-table, construction
and search rows became 90 to 99, and the tag buffer's drop and the chain
register's reset became rows 72 and 75. A renumbering changed no fault. Rows
whose line changed its text were moved to the same operator on the new line,
among them row 76 (the paused status, now on two lines), row 99 (the search's
new register rule), row 121 (the statistics-read flag) and rows 157, 158 and
160 (the input CRC's new step and end compares). No row was redrawn and no
fault was rewritten.

The triplicated register's rows run against its proof (``mut-tmr``, the
register tasks of ``dv/formal/tmr/tmr.sby``), where only a counterexample is a
kill and a task without a verdict is not. The draw in the primitive gave row
182 (the upset compare's OR turned into an AND) and row 183 (no copies
generated). Row 183 runs against the scheduler's unit test instead, because
the proof's harness reaches each copy by name and cannot elaborate without
them. No operator of the script turns the vote into copy 0 alone or makes a
held copy reload its own value, the two faults that the design review's
finding X6 names, so rows 184 and 185 were added by hand on the vote and on
the copies' input, as the table's notes say. The scrubber's rows 186 (no
write-back select generated) and 187 (a reset on the word under check) run
against the register block's unit test. The script classed both as data,
because no scrubber line names a control word that it knows.

When the scheduler and the register block moved their flip-flops into the
primitive, the rows on those lines followed them. A row on a reset value
now carries the same fault on the RESET_VALUE of the instance (rows 57, 61,
75, 120, 164, 165 and 170), row 69 inverts the reset input of its
instance, and row 174 follows the encode pending count into the voted
register's input.

7.3 Rows that left the table
----------------------------

The table's history shows eleven rows that left as if their lines were gone,
although a line doing the same job was still in the RTL. They were killed when
they left. Rows 171 to 181 bring them back, each with its original operator on
the line that now does its job, as listed below.

=========== ========= =============================== ============================
Row         Earlier   File                            Fault
=========== ========= =============================== ============================
171         2         ``mrn_csr_cap.sv``              single-error count AND to OR
172         4         ``mrn_cpl.sv``                  burst request valid compare
173         5         ``mrn_cpl.sv``                  pointer reset inverted
174         9         ``mrn_sched_table_dispatch.sv`` encode pending count AND to OR
175         11        ``mrn_dma_wr.sv``               W channel reset inverted
176         12        ``mrn_dma_rd.sv``               outstanding count reset inverted
177         21        ``mrn_rrec_lock.sv``            lock table reset inverted
178         23        ``mrn_sc_dp.sv``                stage compare of the read align
179         43        ``mrn_sched_retire_order.sv``   done queue compare
180         58        ``mrn_sched_retire.sv``         candidate mask AND to OR
181         63        ``mrn_csr_queue.sv``            SQ_PROD word compare
=========== ========= =============================== ============================

The other rows that left are gone for the reasons below. Rows 35 and 52 were
not killed when they left.

=========== ===================================================================
Row         Reason
=========== ===================================================================
7, 8        The retire point's round-robin pointer was replaced by the pick
            stages.
35          A survivor when it left. The read buffer's ready is now the flag
            FIFO's alone and feeds no logic, because buffer space is reserved
            at issue, so the AND of the two readies that it inverted is gone.
37, 38      They no longer build.
44          The refill's queue compare is now the shared ``alloc_hit`` of the
            retire point, so the same fault would change every use of it.
52          Not killed when it left: its checker failed, but the unit test then
            ran into the wall-clock limit. Its fault (the first AND of
            ``close_old`` turned into an OR) is row 79, on the line that now
            computes ``close_old``, which is killed by ``abort_burst``.
64, 65      The job table's late allocation register is gone.
=========== ===================================================================

7.4 Rows not killed by their run
--------------------------------

The rows below are proved equivalent or waived.

===== ============================================ ==============================
Row   Outcome                                      Reason
===== ============================================ ==============================
14    Proved by k-induction, depth 2, yices        ``ilv_done_q`` of the
      (``dv/mutants/equiv/14``)                    construction unit is read only
                                                   in the wait for the
                                                   interleaver pattern, which
                                                   every job reaches through the
                                                   start phase that clears it
61    Waived, listed in                            See below
      ``dv/mutants/survivors.txt``
75    Proved by k-induction, depth 2, bitwuzla     ``chain_q`` of the retire point
      (``dv/mutants/equiv/75``)                    is overwritten in the first
                                                   cycle after reset, where it
                                                   selects nothing
143   Proved by k-induction, depth 2, yices        ``fits_q`` of the read
      (``dv/mutants/equiv/143``)                   realigner is read only while
                                                   ``busy_q`` is set, and every
                                                   step that sets it writes
                                                   ``fits_q``
165   Proved by k-induction, depth 2, yices        The grant register's promoted
      (``dv/mutants/equiv/165``)                   flag is read only with the
                                                   grant valid register, clear in
                                                   the first cycle after reset
170   Waived, listed in                            See below
      ``dv/mutants/survivors.txt``
187   Proved by k-induction, depth 2, yices, on    The large build's primitive
      both builds (``dv/mutants/equiv/187``)       resets every copy whatever
                                                   HAS_RESET says, and on the
                                                   small build the word under
                                                   check is read only in the
                                                   cycle after a scrub read
                                                   loads it
===== ============================================ ==============================

The miters of the proved rows compare every output of the unit and its mutated
copy from a reset in the first cycle, and assert that the registers of both
copies agree, except the mutated one where it cannot be read. The miter of row
14 leaves out the construction unit's four sub-units, which the fault does not
touch. Both copies read the same free values in their place, and the miter
asserts that both copies give the sub-units the same inputs in every cycle.
Because the sub-units are unchanged and start from equal registers, equal
inputs keep their outputs equal, and the unit has no combinational loop
through a sub-unit, so the proof holds for the whole unit. It takes about 15
s. The earlier PDR runs on the whole unit did not prepare their model within
the limit. The miter of row 75 compares the whole retire point, with the
mutated offers module (``mrn_sched_retire_offer``) in one copy only. The miter
of row 187 compares the scrubber's write-back word only
in the cycles in which a fix_o bit is set, because the register block loads
the word only into the active word of such a queue. Its resets are free after
the first cycle, so the word register without a reset can keep a value across
one.

Row 170 gives the tag buffer's ``hand_read_q`` a reset value of 1, so the first
cycle after reset writes the clear mark of the queue that the unwritten
hand-off entry names, with the raised flag of ``hand_raised_q``, which has no
reset. In the scheduler no tag read of a queue is picked before its first
abort, which clears the mark, so the row is taken to be equivalent. The miter
in ``dv/mutants/equiv/170`` compares every output of two copies of
``mrn_sched`` at two queues and two engines, with one reset in the first cycle
and the registers without reset starting at zero, and adds assertions on the
marks and on every tag read in flight. PDR after signal correspondence proves
75 of its 79 assertions and leaves the raised flags of both queues and the
clear request to the lock table (``inv_valid`` and ``inv_buf``) open at the
600 s limit. A later reset, after which the raised flag may hold a 1, is not
covered. No test can kill the row if the argument holds, so it is waived.

Row 61 gives the register block's ``cap_check_q`` a reset value of 1, so the
first cycle after reset counts the capture stage's error flags in ECC_COUNT.
It was killed by ``mut-csr`` until the register block's flip-flops became
voted registers. On the large build every copy of those flags is now reset,
so they are clear in that cycle and the row changes nothing there. On the
small build the flags are loaded from the reset active words during the
reset, so only a reset of one or two cycles right after the capture of a
word with an error would be counted. ``mut-csr`` runs the large build, and
no test makes such a reset, so the row is waived as the second of the two
that the requirements allow.

7.5 Rows killed by added checks
-------------------------------

The rows below survived their first runs and are now killed by the checks
named.

===== =========================================================================
Row   Killed by
===== =========================================================================
39    The top-level ``priority_age`` test (``mut-top-priority_age``), because
      the scheduler unit test checks the fetch order only with AGE_LIMIT 0
57    ``a_table_done`` of the scheduler checker, which requires every write
      result passed to the job table to follow one of the completion writer's
60    ``mut-csr``, which compares every done flag with the outcome of its burst
      and answers a failed burst of two records and a good burst of another
      queue in consecutive cycles (a bounded search on the miter in
      ``dv/mutants/equiv/60`` found the difference in the ninth cycle)
72    ``a_fill_owned`` of the tag buffer's checker, which requires every
      descriptor captured for the tag buffer to go to a live share
99    ``a_search_source`` and ``a_search_latency`` of ``mrn_sc_node_chk`` in
      ``mut-engine-small``, the engine unit run of seed 3 on the small build,
      where the fault moves the search result a cycle (on the large build the
      faulty rule keeps the latency, and no proof was run for that build)
152   ``a_ready_room`` of ``mrn_rrec_chdeint_chk``, which requires the ready
      whenever the 32-value window has room for a further beat
153   The STATUS check of the register block's unit test, which reads
      FETCH_STOPPED with the queue only aborting or only stopped
167   The scheduler unit test's phase of overlapping aborts
===== =========================================================================

7.6 Results
-----------

``make mutants`` ran over all 119 rows in the two-core CI run of the
revision whose commit message begins "Testbench: one environment function
tells whether a job's output buffer still holds its fill", whose RTL and
tests are those of this revision. Rows 22, 45 and 46 (decode controller), 99
(node search), 41 (the scheduler's lock table) and 177 (that of rate
recovery) name the lines where their faults now sit, and row 178 the line of
the LLR datapath that chooses between the bank word and the moved word.

=========================================== ================================
Outcome                                     Rows
=========================================== ================================
Killed                                      112
Proved equivalent                           5 (14, 75, 143, 165 and 187)
Known survivors                             2 (61 and 170)
Unexpected                                  0
=========================================== ================================

8. List decoding under load
===========================

The tests below run in ``make test-top`` on both builds and compare every
payload, status and metric with the model. The specification gives no cycle
formula, so a record's cycle count is checked against the time from the
job's capture to its record. Each random job draws its Es/N0 from 0.3 dB below
to 0.7 dB above the point where the model reaches a block error rate of 3e-2 at
L = 8. That point comes from a fit of the gap to the QPSK Shannon limit, made
by ``dv/py/list_snr.py`` over 51 (A, E) points with a worst residual of
0.63 dB. ``make
list-sweep`` repeats the random tests on further seeds with more jobs, outside
CI.

================= =================================================================
Test              Stimulus and check
================= =================================================================
list_rand_short   DEC_UCI and DEC_DCI at N = 32 to 128 on four queues, every list
                  size of the build, repetition, puncturing and shortening, wrong
                  RNTIs on a fifth of the DCI jobs, one queue at an LLR shift of 1,
                  list sizes recommitted under traffic. Block errors and decodes
                  whose outcome differs from L = 1 are counted per list size
list_rand_mid     As list_rand_short at N = 256 and 512
list_rand_long    As list_rand_short at N = 1,024
list_tie          Blocks of shortened codes from ``dv/tests/cases/list_ties.txt``
                  (generated by ``dv/py/list_ties.py``) at L = 2, 4 and 8, where
                  several survivors pass CRC with the smallest metric, where
                  penalties after the last fork change the order of the passing
                  survivors (A = 15, E = 40 among them), or both
list_alt_nl       DEC_UCI alternating N = 32 and N = 1,024 on one queue and DEC_DCI
                  alternating N = 64 and N = 512 on another, back to back, with a
                  commit of another list size after every descriptor read
list_rep_sat      E = 8,192 at the smallest N the construction allows (256 for UCI,
                  512 for DCI) and the largest E at N = 32 and 64, with LLRs that
                  saturate the shifted input and the 6-bit sum, at LLR shifts 0 and
                  7, with and without combining sequences
list_commit_fetch Random decode and encode traffic on four queues, where a commit
                  is aimed at the planned last R beat of a descriptor read
                  (section 4.7) one cycle before, on or one cycle after that
                  job's capture boundary. The offsets reached are measured from
                  the last R beat at the port, and at least 20 of the 160 jobs
                  must get a commit on the boundary and 8 on each side of it.
                  Some commits change the operation class, which makes a
                  capture visible as BAD_DESC
================= =================================================================

E = 8,192 cannot run at N = 32 or 64, because section 10.1 of the interface
specification gives n2 = ceil(log2(8K)) and K is at least 18, so N is at least
256 for that E.

9. Error rate
=============

``make ber`` runs outside CI. It encodes random payloads with the model
(DCI with a random RNTI), sends them as Gray-mapped QPSK with unit symbol
energy over AWGN and computes exact LLRs, positive for a 0. The model gets
the LLRs scaled by 4 and rounded to signed 8 bits, at an LLR shift of 0, and
saturates them to 6 bits in its own rate recovery. The reference decoder gets
the same LLRs unquantized, after a floating-point rate recovery: UCI channel
de-interleaving, repetition sums, 0 at punctured positions, a large positive
value at shortened positions and subblock de-interleaving. A block is in
error when its status is not OK or its payload differs. The Es/N0 at a block
error rate of 1e-2 is interpolated log-linearly between the two points of a
0.25 dB grid that bracket it, with 10,000 blocks at every grid point, and the
model must come within the specification's 0.25 dB of the reference.

The three (A, E) points are listed below.

========= ===== ===== ====== ===== ===========
Operation A     E     N      K     Rate match
========= ===== ===== ====== ===== ===========
DEC_UCI   20    108   128    31    puncturing
DEC_DCI   40    216   256    64    puncturing
DEC_UCI   117   1,024 1,024  128   none
========= ===== ===== ====== ===== ===========

The reference at each list size is given below. py3gpp 0.6.0 has no list
decoder, because its ``nrPolarDecode`` ignores the list size, so the list
sizes above 1 are compared with the floating-point CA-SCL of
``dv/ber/fl_cascl.cpp``. That decoder uses the min-sum rule in double
precision and the final choice of the interface specification, section 11.5.

========== =========== ==================================================
Target     List sizes  Reference
========== =========== ==================================================
ber-list   8 and 4     ``fl_cascl.cpp`` at the same list size
ber-py3gpp 1           py3gpp's successive-cancellation decoder
========== =========== ==================================================

``nrPolarDecode`` accepts only nmax 9 and 10 and builds its frozen set from
the reliability sequence alone, without the positions pre-frozen for
puncturing. It is called as it stands at the DEC_UCI point with E = 1,024
(nmax 10, no input interleaver). At the other two points its own decoder
function, ``Polar_SC_decoder``, is called at N = 128 and N = 256 in the same
way. At the DEC_UCI point its frozen set is py3gpp's own, which equals the
construction's. At the DEC_DCI point the construction's frozen set is
passed, because puncturing pre-freezes positions that py3gpp's set leaves
open. The DCI decisions are de-interleaved with py3gpp's
``polar_precode_interleave``, and every CRC is checked with py3gpp's
``nrCRCEncode``, for DCI over 24 ones and the payload with the RNTI as mask.
At L = 1 the search for the grid uses 2,000 blocks a step through the C++
decoder at L = 1, and every counted block goes through py3gpp.

``make ber-check`` runs first and fails the run on any mismatch:

* 300 blocks at L = 8, 4 and 1 through ``fl_cascl.cpp`` and ``fl_cascl.py``,
  with every path and metric equal, and the two rate recoveries equal.
* At each point, 10 noiseless blocks and 10 at an Es/N0 of 5 dB that
  py3gpp's decoder must decode with the right payload and CRC, and 10 blocks
  near the operating point where its decisions must equal those of
  ``fl_cascl.cpp`` at L = 1.
* Where E is at least N, the floating-point rate recovery equals
  ``nrRateRecoverPolar`` with repetitions summed.

The figures below were measured by ``make ber`` (target ``ber-py3gpp``) on
the model as it stands in this revision. ``dv/ber/results.txt`` holds the
block counts at every grid point.

========= ===== ===== === ============ ============= ======== ========
Operation A     E     L   Model Es/N0  py3gpp Es/N0  Gap      Limit
========= ===== ===== === ============ ============= ======== ========
DEC_UCI   20    108   1   0.98 dB      0.94 dB       0.04 dB  0.25 dB
DEC_DCI   40    216   1   0.73 dB      0.75 dB       -0.02 dB 0.25 dB
DEC_UCI   117   1,024 1   -3.73 dB     -3.74 dB      0.01 dB  0.25 dB
========= ===== ===== === ============ ============= ======== ========

The run took 2,413 s on three workers of a shared machine, most of it in
py3gpp's decoder at N = 1,024 (about 0.1 s of processor time a block).
The list comparison (``ber-list``) was not run on this revision.
