=====================================
mrn_csr microarchitecture
=====================================

1. Design
=========

``mrn_csr`` is the APB4 slave of the block. It decodes the register map,
holds the ring registers owned by the host, the shadow and active contexts
with their generations, the global settings, and it turns command writes into
pulses for the scheduler, the rate-recovery unit and ``mrn_cpl``. Every access
except a statistics read completes in its first access cycle, and a
statistics read takes two wait states. Read data is a multiplexer over the
registers whose select is the word address registered in the setup phase, so
no path runs from an APB input to ``prdata_o``.

Every signal by which the unit acts on another unit leaves it from a
register: ring and base registers, doorbells, the ring clear, commits,
commands, ENG_CTRL, invalidates, the captured context, the IRQ_STATUS
acknowledge, STAT_CLEAR and the statistics read strobe and address. No APB
input reaches another unit's state through logic.

The active contexts are held in a flip-flop array of 22-bit SECDED words. The
capture reads it through two register stages, the read and the check. The
generation counters are plain 16-bit registers outside that array. A
scrubber in ``mrn_csr_scrub`` reads the array in the background through a
read port of its own (section 6).

On the large build every other flip-flop of the unit is held in three voted
copies (section 7). The small build runs the same RTL with one copy of each
register.

The unit is built from the sub-units listed below, one module to a file. They
exchange plain ports, and each drives its own fields of ``qctl``, ``cq``,
``comb`` and ``err`` through the unit's modports. The register map and field
positions are constants of ``mrn_csr_pkg``. Every register keeps its instance
name, so its path only gains the sub-unit's instance (for example
``u_csr.u_queue.g_queue[1].u_sq_prod``).

================ =================== ==========================================================
Module           Instance            Contents
================ =================== ==========================================================
mrn_csr          (top)               Read multiplexer, scrubber instance, upset flags and
                                     UPSET_STATUS, SCRUB_PERIOD and SCRUB_COUNT write decode
mrn_csr_apb      ``u_apb``           Setup registers ``read_addr_q`` and ``read_stat_q``,
                                     statistics wait states, ``pready_o``, global write decode
mrn_csr_queue    ``u_queue``         Queue window decode, SQ_BASE, CQ_BASE, RING_SIZE, SQ_PROD
                                     and CQ_CONS with their rules, DB_REFUSED, FETCH_STOPPED,
                                     ring clear, pause, resume and abort pulses, ``pslverr_o``
mrn_csr_ctx      ``u_ctx``           Shadow contexts, commit encoder and registers, commit
                                     pulse, active words, GEN, ``q_prio``, ``q_is_decode``,
                                     ECC_INJECT
mrn_csr_cap      ``u_cap``           Capture read and check stages, ECC_COUNT
mrn_csr_global   ``u_global``        ENG_CTRL, AGE_LIMIT, COMB_BASE, COMB_INV, IRQ_ENABLE,
                                     COAL_COUNT, COAL_TIMER, error log entries, IRQ_STATUS
                                     acknowledge, LOG_POP, LOG_STATUS[8] and STAT_CLEAR pulses
mrn_csr_scrub    ``g_scrub.u_scrub`` Context scrubber (section 6)
================ =================== ==========================================================

2. Ports
========

The ports are listed below. Their names are fixed by ``mrn_top``.

============= ================== =============================================
Port          Type               Use
============= ================== =============================================
clk_i         input              Clock
rst_ni        input              Synchronous reset, active low
psel_i ...    APB4 slave         Flat APB4 signals of section 3 of the interface specification
qctl          mrn_qctl_if.csr    Rings, contexts, capture port, commands, queue status
cq            mrn_cq_if.csr      Completion rings, interrupts, error log, statistics
comb          mrn_comb_if.csr    Combining base and invalidate
err           mrn_err_if.src     DOORBELL and SCRUB log entries
============= ================== =============================================

3. APB access
=============

An access completes when ``psel_i``, ``penable_i`` and ``pready_o`` are high.
``pready_o`` is ``rst_ni`` gated, so it is low throughout reset.

In every setup phase ``paddr_i[11:2]`` is loaded into ``read_addr_q`` and a
flag for a statistics read (a read in 0x800 to 0xFFF) into ``read_stat_q``.
The read multiplexer decodes ``read_addr_q`` and reads the registers as they
are held in the access cycle, and ``pready_o`` is formed from ``read_stat_q``,
``psel_i``, ``penable_i`` and the wait-state registers. Neither register has
a functional reset, because no access phase can start without a setup phase
that loaded them, and a setup phase in the last reset cycle loads them as
any other. The APB side resets with the block, so no access is held through
a reset. ``cq.stat_addr`` is ``read_addr_q``.

Writes decode ``paddr_i`` in the access cycle, because their targets are
registers. Writes to 0x800 to 0xFFF complete without a wait state. A write
to 0xC80 (STAT_CLEAR) drives its bits [3:0] on ``cq.stat_clear`` in the
cycle after it completes, and other writes there are ignored. A statistics
read runs as shown below.

=============== ============ ====================================================
Access cycle    ``pready_o`` Action
=============== ============ ====================================================
1               low          The strobe ``stat_rd_q`` is registered
2               low          ``cq.stat_rd`` is high, ``mrn_cpl`` registers the counter
3               high         ``prdata_o`` is ``cq.stat_rdata``, the access completes
=============== ============ ====================================================

The strobe is taken only when neither ``stat_rd_q`` nor ``stat_wait_q`` is
set, so a held access sends exactly one.

``pslverr_o`` is asserted in the completing cycle of three refused writes
only: SQ_BASE or RING_SIZE while the queue is busy, and CQ_CONS outside its
rule. A queue is busy when ``qctl.q_idle`` is low or any two of its four
indexes differ, which covers a job in flight and an unconsumed record.

ID and VERSION are constants of the read multiplexer. VERSION gives the
release as major and minor numbers, 1 and 2 for this release, and a write
to it is ignored without ``pslverr_o``. ID[30] is SCRUB_CONTEXT and ID[31]
is TRIPLE_STATE of the build.

4. Rings
========

S is 2^RING_SIZE for RING_SIZE 1 to 6 and 0 for a disabled queue. A RING_SIZE
write of 7 stores 0. An accepted RING_SIZE write registers the queue's clear
and the new size. In the next cycle ``qctl.ring_clear`` and ``cq.ring_clear``
are asserted from that register, and at the end of that cycle the new size
is stored and SQ_PROD and CQ_CONS are cleared, at the same clock edge at
which the scheduler clears SQ_CONS and ``mrn_cpl`` clears CQ_PROD. The four
indexes therefore change together, and the next APB access, which completes
two cycles after the write at the earliest, sees them cleared.

A doorbell of value p and a CQ_CONS write of value c are checked with 7-bit
modular differences as follows.

============ ===========================================================================
Write        Accepted when
============ ===========================================================================
SQ_PROD = p  (p - CQ_CONS) <= S and (p - SQ_PROD) <= (p - CQ_CONS)
CQ_CONS = c  (c - CQ_CONS) <= (CQ_PROD - CQ_CONS) <= S
============ ===========================================================================

These forms equal the rule of the interface specification for S up to 32.
At S = 64 the specification's form also accepts a step of exactly 64, which
moves SQ_PROD from CQ_CONS + 64 back onto CQ_CONS (or CQ_CONS from CQ_PROD to
CQ_PROD + 64), because the indexes wrap at 2S. Such a write is refused here.
Both checks are formed for every queue from the write data and selected by
the address, and each queue's index register is enabled by its own check.

A doorbell is also refused, whatever its value, while ``qctl.q_aborting`` is
high for its queue. A refused doorbell keeps SQ_PROD, sets DB_REFUSED and,
one cycle later, pushes a DOORBELL entry (queue, information p, address 0)
through ``err``, without ``pslverr_o``.

5. Contexts and generations
===========================

A commit is registered at the end of the cycle in which its CMD write
completes. The queue's shadow context is encoded and XORed with ECC_INJECT
into the commit register, which also holds the priority and class fields,
and ECC_INJECT is cleared. The commit takes effect in the next cycle: the
registered pulse ``qctl.cmd_commit`` is high, a capture of the queue takes
the registered word and GEN + 1, and at the end of the cycle the word is
written to the active array, GEN is incremented and the arbitration copies
``q_prio`` and ``q_is_decode`` are loaded. The next APB access completes one
cycle later at the earliest and reads the new values. No APB input reaches
the array, GEN or the capture stages through logic.

The capture runs in the stages below, with c the cycle in which
``qctl.cap_valid`` is high.

======= ========================================================================
Cycle   Step
======= ========================================================================
c       The word and GEN of ``qctl.cap_queue`` are loaded into the read stage,
        from the commit register when a commit of that queue takes effect in
        cycle c. A commit that took effect earlier is already in the array.
c + 1   The read stage is decoded and corrected, and the result, its error
        flags and GEN are loaded into the check stage.
c + 2   ``cap_ctx``, ``cap_gen`` and ``cap_ecc_dbl`` show the check stage, and
        the scheduler writes the job into its table at the end of the cycle.
======= ========================================================================

The read stage loads with ``qctl.cap_valid`` and the check stage with the
valid bit that follows the capture, which also qualifies the error counts.
The commit register loads only with a commit. Loaded in every cycle, these
data registers would copy the unknown values of an idle port into all three
copies, which simulation reports as an upset. A single error is counted in
ECC_COUNT[15:0] and a double error in ECC_COUNT[31:16], at the end of cycle
c + 2. The counters saturate, and a count in the cycle of a clearing write
leaves a count of 1. ACTIVE_CTX reads go through a second decoder and show
the corrected data.

The code is an extended Hamming code. Data bit j sits at the j-th
non-power-of-two position from 3 to 21, check bit i (0 to 4) is the parity of
the data bits whose position has bit i set, and check bit 5 is the parity of
all 21 other bits. A non-zero syndrome with even overall parity, or a
syndrome that names no bit, is an uncorrectable error.

6. Context scrubber
===================

``mrn_csr_scrub`` walks the active words in queue order as section 7.4 of the
interface specification gives it. It is present when SCRUB_CONTEXT is set,
which holds for both builds. A SCRUB_PERIOD write that completes in cycle w
loads the period P, loads a timer with P - 1 and sets the next queue to 0.
The timer counts down in every cycle, and a read is taken in the cycle in
which it is 0 and P is not 0, so the k-th read falls in cycle
w + (k + 1) * P. A read reloads the timer with P - 1 and moves to the next
queue. In cycle w itself the old period still applies, so a read that the
old period places in cycle w is taken and completes normally.

The scrubber has its own read multiplexer on the active array and its own
decoder and encoder instances. It never stalls the capture, a commit or an
APB access. With r the cycle of a read, the steps are as listed below.

======= ========================================================================
Cycle   Step
======= ========================================================================
r       The word and queue are loaded into the read stage, together with a
        flag that a commit of that queue takes effect in cycle r.
r + 1   The word is decoded. Unless the flag is set or a commit of the queue
        takes effect in cycle r + 1, a single error writes the corrected data
        with fresh check bits back to the array and a double error is
        reported, both at the end of the cycle.
r + 2   A reported double error is offered on ``err`` as a SCRUB entry
        (queue, information and address 0).
======= ========================================================================

The write-back uses the commit's write port of the active word. The two
never write one word in the same cycle, because a commit that takes effect
in cycle r + 1 cancels the write-back. ECC_INJECT is applied on the commit path only. A double
error is reported when the queue's report flag is clear and no doorbell is
refused in cycle r + 1, because the refused doorbell's DOORBELL entry takes
the ``err`` port in cycle r + 2. A report sets the flag, and a commit of the
queue clears it in the cycle in which it takes effect. SCRUB_COUNT counts
write-backs in bits [15:0] and reports in bits [31:16]. Both halves saturate,
and a count in the cycle of a clearing write leaves a count of 1.

The scrubber names its per-cycle outcomes as signals, which the cover module
``mrn_cov_scrub`` samples. They are listed below.

======================== ======================================================
Signal                   Asserted in cycle r + 1 when
======================== ======================================================
scrub_cancel             a commit of the queue takes effect in cycle r or r + 1
scrub_clean              the word has no error and the read is not cancelled
scrub_single             a single error is written back
scrub_double             a double error is found and the read is not cancelled
scrub_report             the double error is reported
scrub_held_by_flag       the double error is held back by the report flag
scrub_held_by_doorbell   the double error is held back by a refused doorbell
======================== ======================================================

The write-back path runs from the read stage through the decoder, the
encoder and the write multiplexer of the active word in one cycle. The
report waits for the doorbell check of the APB write in cycle r + 1, so it
only sets a pending bit, which the report counter adds at the end of cycle
r + 2. SCRUB_COUNT is read as the report counter with the pending bit added,
so a read in cycle r + 2 already counts the report.

7. Upset protection
===================

Every register of the unit is an instance of ``mrn_tmr_reg``, named
``u_`` and the register's name, whose voted output keeps the register's
``_q`` name. The next value of a register with several sources is formed in
an ``always_comb`` block as ``_d``. On the large build (TRIPLE_STATE set) each
instance holds three copies, on the small build one. The active words are
instances with TRIPLE cleared on both builds, because SECDED and the
scrubber protect them. Registers that only carry data (the capture and
commit stages, the setup registers and the scrubber's word) have no functional
reset. On the large build their copies take the reset value in a reset cycle
without a load, so that the copies compare equal from reset, and a load in a
reset cycle is kept, as the lone register of the small build keeps it. An
access whose setup phase falls in the last reset cycle therefore reads its own
register on both builds.

The disagreement flags of all instances are ORed into ``own_upset``. An
upset in cycle t reaches UPSET_STATUS and ``cq.upset`` as listed below, and
an upset in ``mrn_sched`` in cycle t follows the same cycles through
``qctl.upset``.

======= ========================================================================
Cycle   Step
======= ========================================================================
t       ``own_upset`` is high, and ``mrn_sched`` registers its own upsets.
t + 1   ``own_upset_q`` or ``qctl.upset`` is high.
t + 2   ``upset_q`` and ``cq.upset`` are high, and ``mrn_cpl`` counts
        STAT_UPSET. UPSET_STATUS[0] is set at the end of the cycle.
======= ========================================================================

The upset flags of ``u_upset``, ``u_upset_ack`` and ``u_upset_status`` are
part of ``own_upset``, and the flag of ``u_own_upset`` is ORed into its own
input, so an upset of any of them keeps the same delay. An UPSET_STATUS
write of 1 that completes in cycle w is registered and clears the bit at the
end of cycle w + 1, unless ``upset_q`` sets it in that cycle.

The register counts and worst setup slack of the unit at 80 MHz are listed
below, as measured by ``make synth-unit`` of ``mrn_csr`` on both builds with
one copy of each register, before the split into sub-units and at this
revision. Every register of the large build other than the 352 bits of
active words appears in three copies (2,300 each), and no copy was merged.
The split left the register counts unchanged, and the scrubber's pending
report bit added one register to each copy after it.

======= ================ ========== ================ ================ ===============
Build   Registers (one   Registers  Slack (one copy) Slack before the Slack at this
        copy)                                        split            revision
======= ================ ========== ================ ================ ===============
large   2,523            7,252      +1.267 ns        +0.398 ns        +0.651 ns
small   836              937        +2.399 ns        +1.064 ns        +3.567 ns
======= ================ ========== ================ ================ ===============

The capture selects a GEN incremented per queue, so no adder follows the
capture's queue select, which the scheduler drives late in the cycle. On the
large build the worst path of the unit alone runs from ``paddr_i`` through
the SCRUB_PERIOD write decode into the scrubber's timer, as it did before the
split. On the small build it runs from ``pwdata_i`` through the CQ_CONS check
to ``pslverr_o``. The doorbell check reaches the scrubber only at its report
flags and pending bit.

8. Commands and status
======================

Every pulse below is registered, so it reaches its unit in the cycle after
the access completes. A read that follows on the APB bus completes at least
two cycles after the write and already sees the result. For the IRQ_STATUS
acknowledge and STAT_CLEAR this places the cycle in which a signal or a count
is kept at w + 1, as the specification states. The commands and their pulses
are listed below.

================= ========================================= ==========================
Write             Pulse                                     Receiver
================= ========================================= ==========================
CMD[0] commit     ``qctl.cmd_commit[q]``                    scheduler checkers
CMD[1] pause      ``qctl.cmd_pause[q]``                     scheduler
CMD[2] resume     ``qctl.cmd_resume[q]``                    scheduler
CMD[3] abort      ``qctl.cmd_abort[q]``                     scheduler
RING_SIZE         ``qctl.ring_clear[q]``, ``cq.ring_clear`` scheduler, mrn_cpl
COMB_INV          ``comb.inv_valid``                        rate recovery, buffers below NB only
IRQ_STATUS        ``cq.irq_clear``, ``cq.err_irq_clear``    mrn_cpl
LOG_POP           ``cq.log_pop``                            mrn_cpl
LOG_STATUS[8]     ``cq.log_clear_overflow``                 mrn_cpl
STAT_CLEAR        ``cq.stat_clear``                         mrn_cpl
================= ========================================= ==========================

Bits written together all act. STATUS[1] FETCH_STOPPED is set by a pause or
abort command and cleared by resume, and it also reads 1 while the scheduler
reports the queue paused, aborting or stopped by a failed record write.
STATUS[15:8] is (SQ_CONS - CQ_PROD) mod 128.

No signal tells whether an engine is decoding, so ENG_STATUS[e] reads as the
inverse of ``qctl.eng_idle[e]``, which is also high while a job waits in the
engine's input buffer. ENG_STATUS[8+e] is ENG_CTRL[e] and ``qctl.eng_idle[e]``.

9. Assertions
=============

``mrn_csr_apb_chk`` is bound into every instance of ``mrn_csr_apb`` and
checks the access phases. Its properties are listed below.

==================== ======================================================
Property             Check
==================== ======================================================
a_ready_in_reset     ``pready_o`` low while ``rst_ni`` is low
a_read_setup         in an access phase ``read_addr_q`` and ``read_stat_q`` match the held access
a_no_wait            every access but a statistics read completes in its first access cycle
a_stat_two_waits     a statistics read waits two cycles and sends ``cq.stat_rd`` in the second
a_stat_addr          ``cq.stat_addr`` matches the held address while ``cq.stat_rd`` is high
a_stat_rd_pulse      ``cq.stat_rd`` lasts one cycle
==================== ======================================================

``mrn_csr_chk`` is bound into every instance of ``mrn_csr`` and reads the
nets between the sub-units. Its properties are listed below.

==================== ======================================================
Property             Check
==================== ======================================================
a_slverr_on_write    ``pslverr_o`` only in a completing write
a_apb_held           a waiting access keeps its address, direction and data
a_irq_clear          ``cq.irq_clear`` equals the data of an IRQ_STATUS write of the cycle before, else 0
a_err_irq_clear      ``cq.err_irq_clear`` likewise for IRQ_STATUS[16]
a_stat_clear         ``cq.stat_clear`` equals the data of a STAT_CLEAR write of the cycle before, else 0
a_err_pulse          a DOORBELL entry lasts one cycle
a_inv_pulse          an invalidate lasts one cycle
a_cap_gen            two cycles after a capture, ``cap_gen`` equals GEN of the capture cycle
a_gen_step           GEN moves by one in the cycle of its queue's commit pulse and never otherwise
a_db_aborting        SQ_PROD keeps its value while the queue is aborting
a_ring_order         CQ_CONS, CQ_PROD, SQ_CONS and SQ_PROD are in ring order within S
a_cmd_pulse          pause, resume and abort pulses last one cycle
a_scrub_fix_read     a write-back falls in cycle r + 1 of a read of its queue, uncancelled
a_scrub_fix_single   a write-back happens exactly when that read finds a single error
a_scrub_cancel       a commit of the queue in cycle r or r + 1 stops the write-back and report
a_scrub_fix_clean    the written word decodes without error to the read's corrected data
a_scrub_report_read  a report follows an uncancelled read with a double error of its queue
a_scrub_report_once  no second report of a queue before its next commit
a_scrub_report_held  a double error not reported meets the flag or a DOORBELL entry in r + 2
a_scrub_entry        a report is followed by a SCRUB entry of its queue with information 0
a_scrub_stopped      no write-back and no report while SCRUB_PERIOD is 0
a_upset_status       UPSET_STATUS follows ``cq.upset`` and the acknowledge rule
a_upset_sched        ``qctl.upset`` reaches ``cq.upset`` one cycle later
a_upset_one_copy     with one copy, ``cq.upset`` is ``qctl.upset`` one cycle later
==================== ======================================================

The scrubber properties take the read schedule from the SCRUB_PERIOD writes
and a cycle count of their own, and check the read with their own decoder,
so they do not depend on the scrubber's timer.

10. Verification status
=======================

The directed testbench in ``dv/unit/csr`` drives ``mrn_csr`` and ``mrn_cpl``
together with a scheduler and memory stand-in. It runs on both builds, from
reset and from a random start state, in the simulator and in Verilator with
line coverage. It checks the register reset values, VERSION before and after
a write to it, the ring rules (including the S = 64 case), refused writes, a
doorbell refused while the queue is aborting, a capture in the access cycle
of a commit (old values) and in the cycle after it (new values), every
single-bit and adjacent double-bit injection, the error log and a reset in
mid-traffic. Every read outside the statistics must complete without a wait
state. A read of SQ_CONS whose value moves between the setup and the access
cycle must return the value of the access cycle, and a read whose setup phase
is the first cycle after reset must return the reset value. Reads of
AGE_LIMIT, written before the reset, and VERSION whose setup phase falls in
the last reset cycle must complete without a wait state in the first cycle
after reset and return the reset values of the testbench's register model. A
read of STAT_AXI set up in the same cycle must take its two wait states after
reset and return 0. A
write to STAT_BUSY_LO while the busy counters run must leave STAT_BUSY_HI as
the last low-word read captured it. A random phase then drives doorbells,
CQ_CONS writes, fetches and completions on one queue at three ring sizes
(the first 64 entries) and checks every acceptance against the rule of
section 4, written apart in the testbench.

A last case starts from a reset and writes ECC_INJECT masks of three, 22
and again three bits (0x7, 0x3FFFFF and 0x10101), each read back. Each mask
is then committed with a context, and ACTIVE_CTX, a capture and ECC_COUNT
are checked against the code of section 5, which the testbench implements
apart from the RTL. A commit of 0x100 with 0x7 reads back 0x107. The flips
of 0x10101 name data bit 10, so the scrubber writes back a miscorrected word,
which is then read and captured as clean.

The context properties of ``mrn_csr_ctx_prop`` compare every capture, GEN
read, commit pulse and stored word with reference registers. They are bound
into every simulation and proved by bounded model checking at two queues:
16 cycles without ECC_INJECT writes (``ctx``) and 7 cycles with writes of one
or two bits (``ctx_inject``). A GEN read takes its queue from the address of
its setup phase, which the property registers itself. Seven cycles hold an injection, a commit and
the check-stage result of a capture of the injected word.

The properties accept an ECC_INJECT mask of any weight. A capture of a word
with no or one flipped bit must give the committed context without a double
error, and a word with exactly two must give a double error. A word with
three or more flipped bits has no expected capture outcome, because the
code can miscorrect it. When the scrubber writes back such a word, the
reference takes the data of an instance of ``mrn_csr_secded_dec`` in the
checker, so the stored-word property still holds after a miscorrection. The limit of two
bits is an assumption on the ECC_INJECT writes in the harness of the proofs
(``mrn_ctx_fv``), so the ``ctx_inject`` proof covers injections of one and
two bits only.

The scrubber and upset cases of the unit test start from a reset. Their
expected cycles come from section 7.4 and section 19 of the interface
specification, counted by the testbench from the completion cycle of each
APB write. The cases are listed below.

============================== =================================================================
Case                           Expected
============================== =================================================================
Period 0                       no read in three passes, a capture corrects and counts the error
Single error                   written back in r + 1, SCRUB_COUNT[15:0] is 1, a later capture
                               counts nothing, an armed ECC_INJECT is kept
Double error                   one SCRUB entry in r + 2, IRQ_STATUS[16] from r + 3, no entry in
                               two more passes, one more entry after a commit
Doorbell in the report cycle   DOORBELL entry in r + 2, the SCRUB entry one pass later
Commit at r - 1 to r + 2       for both error kinds, count and entry only at r + 2, the commit's
                               context and GEN in ACTIVE_CTX, GEN and a capture
Upset status                   ``qctl.upset`` in cycle u gives ``cq.upset`` in u + 1 and a set
                               UPSET_STATUS[0] from u + 2, a write of 0 keeps it, a write of 1
                               clears it, an upset in w + 1 of the acknowledge keeps it set
Copy upsets (large build)      one copy of SQ_PROD, AGE_LIMIT or the upset flag differs in cycle
                               t, ``cq.upset`` is high in t + 2 alone, UPSET_STATUS[0] reads 0 in
                               t + 1 and 1 in t + 3, and the register keeps its value
============================== =================================================================

The copy upsets run in a fifth simulator run of ``make test-unit-csr``, whose
file list replaces ``mrn_tmr_copy`` with a version in ``dv/unit/csr`` that the
testbench can flip. The shipped vote and rewrite run unchanged.

The runs after the split into sub-units are listed below. The mutant rows of
the unit were moved to the lines that now hold their text, which is
unchanged. After the context properties were widened to masks of any
weight, ``make lint``, ``make elab``, ``make test-unit-csr``,
``make mutants-check`` and the three proofs were run again, and their rows
give those results. The other rows were not run again.

================================================= ===============================================
Command                                           Result
================================================= ===============================================
``make lint``                                     Verilator and slang clean on both builds
``make elab``                                     no latch, loop, undriven or multiply driven net
``make test-unit-csr``                            five simulator runs and the Verilator run passed
``make formal-ctx``                               16-cycle bounded proof passed in 109 s
``make formal-ctx_inject``                        7-cycle bounded proof passed in 19 s
``make formal-ctx_scrub_cover``                   every cover point reached in 20 s
``make mutants-check``                            119 rows, every one in place
``make synth-unit`` (both builds)                 figures of section 7
``make netsim-csr`` (both builds)                 the unit test passed on both netlists
``scripts/mutants.py run`` (the unit's rows)      15 killed, row 187 proved equivalent, row 61
                                                  survived as its listed reason expects
top-level tests in the simulator (both builds)    reg_version, gen_capture, ecc_inject,
                                                  commit_isolation, doorbell_s64, ring_wrap, irq,
                                                  stat_counters, scrub_regs, scrub_single,
                                                  scrub_double_once, scrub_commit_offsets,
                                                  scrub_period_zero, scrub_capture_double,
                                                  scrub_doorbell_meet, pause_commit, reset_mid,
                                                  rand_init and random_mix passed
top-level tests in the simulator (large build)    upset_directed and upset_random passed
================================================= ===============================================

Seven cycles are too few for an injection, a commit and a scrubber read, so
the write-back of the context properties runs in simulation only. Random
upsets under traffic are left to the top level. The six cover points of
``mrn_cov_scrub`` are counted at the top level, where no test programs
SCRUB_PERIOD yet, so they are expected to be missed there.
