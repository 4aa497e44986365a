=====================================
mrn_csr microarchitecture
=====================================

1. Design
=========

``mrn_csr`` is the APB4 slave of the block. It decodes the register map,
holds the ring registers owned by the host, the shadow and active contexts
with their generations, the global settings, and it turns command writes into
pulses for the scheduler, the rate-recovery unit and ``mrn_cpl``. Read data is
a combinational multiplexer over the registers, so every access except a
statistics read completes in its first access cycle.

The active contexts are held in a flip-flop array of 22-bit SECDED words with
an independent combinational read port for the scheduler's capture. The
generation counters are plain 16-bit registers outside that array.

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
err           mrn_err_if.src     Refused-doorbell log entries
============= ================== =============================================

3. APB access
=============

An access completes when ``psel_i``, ``penable_i`` and ``pready_o`` are high.
``pready_o`` is ``rst_ni`` gated, so it is low throughout reset. Every read in
0x800 to 0xFFF is a statistics read. In its first access cycle ``cq.stat_rd``
is asserted with ``cq.stat_addr`` = ``paddr_i[11:2]`` and ``pready_o`` is low.
In the next cycle ``pready_o`` is high and ``prdata_o`` is ``cq.stat_rdata``.
Writes to that range complete without a wait state. A write to 0xC80
(STAT_CLEAR) drives its bits [2:0] on ``cq.stat_clear`` in the completing
cycle, and other writes there are ignored.

``pslverr_o`` is asserted in the completing cycle of three refused writes
only: SQ_BASE or RING_SIZE while the queue is busy, and CQ_CONS outside its
rule. A queue is busy when ``qctl.q_idle`` is low or any two of its four
indexes differ, which covers a job in flight and an unconsumed record.

ID and VERSION are constants of the read multiplexer. VERSION gives the
release as major and minor numbers, 1 and 0 for this release, and a write
to it is ignored without ``pslverr_o``.

4. Rings
========

S is 2^RING_SIZE for RING_SIZE 1 to 6 and 0 for a disabled queue. A RING_SIZE
write of 7 stores 0. An accepted RING_SIZE write clears SQ_PROD and CQ_CONS
and asserts ``qctl.ring_clear`` and ``cq.ring_clear`` for the queue in the same
cycle, so that the scheduler clears SQ_CONS and ``mrn_cpl`` clears CQ_PROD at
the same clock edge.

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
A refused doorbell keeps SQ_PROD, sets DB_REFUSED and, one cycle later, pushes
a DOORBELL entry (queue, information p, address 0) through ``err``.

5. Contexts and generations
===========================

A commit takes effect in the cycle its CMD write completes. In that cycle the
queue's shadow context is encoded, XORed with ECC_INJECT and written to the
active array, GEN is incremented, ECC_INJECT is cleared and the arbitration
copies ``q_prio`` and ``q_is_decode`` are loaded from the shadow context.

The capture port is combinational. When a commit of the captured queue
completes in the capture cycle, the encoded commit word and GEN + 1 are
forwarded to the port, so the capture sees the new context and generation
and the commit never stalls a capture. The captured word is decoded on the
way out. A single error is corrected and counted in ECC_COUNT[15:0], and a
double error raises ``cap_ecc_dbl`` and is counted in ECC_COUNT[31:16].
Errors are counted only on captures with ``cap_valid`` high. The error
flags are registered before the counters to keep the decoder off the
counter path, so a count lands one cycle after its capture. The counters
saturate, and a count in the cycle of a clearing write leaves a count of 1.
ACTIVE_CTX reads go through a second decoder and show the corrected data.

The code is an extended Hamming code. Data bit j sits at the j-th
non-power-of-two position from 3 to 21, check bit i (0 to 4) is the parity of
the data bits whose position has bit i set, and check bit 5 is the parity of
all 21 other bits. A non-zero syndrome with even overall parity, or a
syndrome that names no bit, is an uncorrectable error.

6. Commands and status
======================

The CMD bits, COMB_INV, LOG_POP and the log overflow clear are registered, so
each pulse reaches its unit in the cycle after the access completes. A read
that follows on the APB bus starts at least one cycle later and already sees
the result. The IRQ_STATUS acknowledge and STAT_CLEAR are not registered.
They reach ``mrn_cpl`` in the completing cycle, because the specification
fixes their outcome against a signal or a count of that same cycle. The
commands and their pulses are listed below.

================= ======================================= ==========================
Write             Pulse                                   Receiver
================= ======================================= ==========================
CMD[1] pause      ``qctl.cmd_pause[q]``                   scheduler
CMD[2] resume     ``qctl.cmd_resume[q]``                  scheduler
CMD[3] abort      ``qctl.cmd_abort[q]``                   scheduler
COMB_INV          ``comb.inv_valid``                      rate recovery, buffers below NB only
IRQ_STATUS        ``cq.irq_clear``, ``cq.err_irq_clear``  mrn_cpl, same cycle
LOG_POP           ``cq.log_pop``                          mrn_cpl
LOG_STATUS[8]     ``cq.log_clear_overflow``               mrn_cpl
STAT_CLEAR        ``cq.stat_clear``                       mrn_cpl, same cycle
================= ======================================= ==========================

Bits written together all act. STATUS[1] FETCH_STOPPED is set by a pause or
abort command and cleared by resume, and it also reads 1 while the scheduler
reports the queue paused, aborting or stopped by a failed record write.
STATUS[15:8] is (SQ_CONS - CQ_PROD) mod 128.

No signal tells whether an engine is decoding, so ENG_STATUS[e] reads as the
inverse of ``qctl.eng_idle[e]``, which is also high while a job waits in the
engine's input buffer. ENG_STATUS[8+e] is ENG_CTRL[e] and ``qctl.eng_idle[e]``.

7. Assertions
=============

``mrn_csr_chk`` is bound into every instance. Its properties are listed
below.

==================== ======================================================
Property             Check
==================== ======================================================
a_ready_in_reset     ``pready_o`` low while ``rst_ni`` is low
a_slverr_on_write    ``pslverr_o`` only in a completing write
a_stat_one_wait      a statistics read completes in the next cycle
a_apb_held           a waiting access keeps its address, direction and data
a_err_pulse          a log push lasts one cycle
a_inv_pulse          an invalidate lasts one cycle
a_cap_gen            a captured GEN equals GEN after the capture cycle
a_gen_step           GEN moves by one on a commit of its queue and never otherwise
a_ring_order         CQ_CONS, CQ_PROD, SQ_CONS and SQ_PROD are in ring order within S
a_cmd_pulse          pause, resume and abort pulses last one cycle
==================== ======================================================

8. Verification status
======================

The directed testbench in ``dv/unit/csr`` drives ``mrn_csr`` and ``mrn_cpl``
together with a scheduler and memory stand-in. It runs on both builds, from
reset and from a random start state, in the simulator and in Verilator with
line coverage, and it reaches every line of ``mrn_csr`` and ``mrn_cpl``. It
checks the register reset values, VERSION before and after a write to it,
the ring rules (including the S = 64 case), refused writes, a commit with a capture in the same cycle, every single-bit
and adjacent double-bit injection, the error log and a reset in mid-traffic.
A random phase then drives doorbells, CQ_CONS writes, fetches and
completions on one queue at three ring sizes (the first 64 entries) and
checks every acceptance against the rule of section 4, written apart in the
testbench.
No formal proof has been run on this unit.
