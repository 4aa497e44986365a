========================================
mrn_rrec rate recovery microarchitecture
========================================

1. Design
=========

``mrn_rrec`` turns the received LLR bytes of a decode job into N mother-code
LLRs and writes them into the input buffer of the engine chosen at dispatch.
It also combines the job with its stored combining slot, writes the sum back,
and holds the combining lock table. Jobs arrive from ``mrn_cons`` with their
derived code parameters and are served one at a time in arrival order.

The unit is split into a front and a back stage so that consecutive jobs
overlap. The front reads the LLR bytes, shapes them, runs the UCI channel
de-interleaver and accumulates the values in subblock order. The back reads
the accumulator in mother-code order, clamps and fills, adds the stored slot,
writes the engine and the write-back, reports and pulses ``done``. The front
of the next job starts its reads, and for UCI its staging writes, while the
back of the current job runs. It waits only where both need the accumulator.

2. Ports
========

The ports are fixed by ``mrn_top``. Their protocols are given by the
interface files and the interface specification.

=========== ====================== =============================================
Port        Interface              Use
=========== ====================== =============================================
clk_i       clock                  80 MHz
rst_ni      reset                  synchronous, active low
job         mrn_code_if.dst        decode jobs with job_t and code_t
llr_rd      mrn_rd_if.client       LLR bytes and stored combining slots, ID 1
comb_wr     mrn_wr_if.client       combining write-back, ID 1
llr         mrn_llr_if.src [NE]    mother-code words into engine input buffers
rpt         mrn_rpt_if.src         reports to the retire point
lock        mrn_lock_if.rrec       acquire and release from the scheduler
comb        mrn_comb_if.rrec       combining base address and invalidate
ctl         mrn_ctl_if.dst         abort broadcast
=========== ====================== =============================================

3. Front stage
==============

3.1 Job FIFO and reads
----------------------

A two-entry FIFO holds the jobs that wait for the front. When the front takes
a job it issues one read of E bytes at ``IN_ADDR`` and, for a combining job
that reads its stored slot, a second read of N bytes at the current slot.
Both use the one read channel, so a small tag FIFO records for each request
whether its data belongs to the front or to the back.

The LLR read is issued first, and the slot read follows while the front is
already streaming. The read channel takes the next request of a client only
after every burst of the previous one has been issued, so the front must not
wait for the slot request to be taken before it consumes LLR data, or both
would wait for good. The front takes no new job while a slot request is
still waiting, which keeps the tag order. If the LLR stream ends, or ends in
error, before the slot request is taken, the back stage waits for the slot
data (or drains it after an error) as usual.

Every byte x becomes sat6(x >>> LLR_SHIFT), clamped to [-32, 31].

3.2 Channel de-interleaver
--------------------------

UCI jobs pass through a staging buffer that undoes the triangular interleaver
of 3GPP TS 38.212, clause 5.4.1.3. The side T is the smallest integer with
T(T+1)/2 >= E. It is found by an 8-step binary search on T(T+1) against 2E
while the memory latency runs. Each step takes two cycles, the product of
the candidate in the first and the compare in the second, because the two
together missed the clock. The search ends at T - 1, and T(T+1) is then
formed from (T-1)T by an add. The nulls = T(T+1)/2 - E unused cells close
the triangle from its last cell backwards, which gives h whole rows at the
bottom (the largest h with h(h+1)/2 <= nulls, a 4-step search) and rem more
cells at the end of row T-1-h. Column j then holds
min(T-j, T-h-[j >= h+1-rem]) values and row i holds T-i values, h+1-rem in
row T-1-h and none below it. The compare of the next column with h+1-rem is
kept in a register that steps with the column, because the column count
reaches the length logic only through a long buffer chain.

The buffer has 16 banks of six-bit entries, of which 576 are used. Each
bank is padded to 1,024 entries so that it maps to a RAM macro, which takes
less area than 3,456 bits of flip-flops. The triangle is cut into
16 x 16 tiles, numbered row by row over the tiles that can hold cells
(36 for T <= 128). Cell (i, j) lies in bank (i + j) mod 16 at address
16 * tile + (i mod 16). A column segment of up to 16 cells within one tile
then touches each bank once, and so does a row segment, so both the write in
column order and the read in row order move up to 16 values a cycle. A
segment ends at a tile edge or at the end of its column or row, so a column
of 40 values takes 3 write cycles.

An input window of 32 values feeds the column segments. Its ready compares
the room both with and without the segment being written and picks one by
the write decision, because the ready runs on into the DMA's buffer
pointers in the same cycle. The read side
rotates the bank outputs back into row order and hands segments of up to 16
values to the packer. The read side starts only when the back stage no
longer needs the accumulator.

3.3 Packer and accumulator
--------------------------

The packer collects value segments into aligned 16-value words in subblock
order. Its input segment and the flush are registered after the select
between the plain stream and the channel de-interleaver, because that select
fans out to every lane, and the drain waits for the register to empty. For puncturing it starts with (N - E) mod 16 zero lanes at word
(N - E) / 16, so transmission position k lands on subblock position
k + N - E. At the end of the stream it flushes a partial word with zero
lanes.

The accumulator is an N-entry RAM of 16 lanes of 14 bits, which holds the
full sum of 256 repetitions of -32. Word w of the stream goes to subblock
word w mod (N/16). The first N/16 words overwrite, later ones are added to
the stored word. The read, the base register, the add and the write take one
cycle each. The read word is registered before the add, because the macro's
access time left too little of the cycle for the adders. The three writes
still in flight when a read was issued are forwarded into the base register,
the youngest straight from the adders, so that no 224-bit select sits
between the base register and the adders. The macro wrapper returns
undefined data for a read of the word being written, and the forwarding also
covers that case.

4. Back stage
=============

4.1 Subblock de-interleaver
---------------------------

Mother-code position J(j) = P(j / B) * B + j mod B, with B = N/32 and P the
pattern of clause 5.4.1.1, receives subblock position j. The readout runs in
mother-code order and finds its source with the inverse pattern
(``SUB_INV`` of ``mrn_tables_pkg``). For B >= 16 one step reads one
accumulator word and produces one mother word. For B < 16 one step reads the
source of one mother subblock and rotates its B values into their lanes, so
a mother word is gathered over 16/B steps. The readout always takes N/16
steps for N >= 512 and 32 steps below.

Each value is clamped once to [-32, 31]. Punctured positions below N - E are
forced to 0 and shortened positions from E up to 31 at this point, so the
accumulator is never written there.

4.2 Combining
-------------

The mother words wait in an 8-word FIFO. A word leaves when the matching
word of the stored slot has arrived (for a job that reads its slot) and the
write-back can take it. The sum is clamped to [-32, 31] and goes both to the
engine and, unless COMB_LAST is set, to the other slot through ``comb_wr``
as sign-extended bytes. The readout pauses whenever the FIFO could not take
every word already in its pipeline.

The job reads its current slot only when COMB_FIRST is clear and the buffer
is valid. The slot and the valid bit are taken from the lock table when the
front takes the job. This is safe because the job owns the buffer from
dispatch to retirement.

4.3 End of a job
----------------

The table below gives the order of events at the end of a job.

============================== ===============================================
Job                            End
============================== ===============================================
plain decode                   last engine write, then ``done``
combining, writes back         last write, write response, report, ``done``
combining, COMB_LAST           last engine write, report OK, ``done``
error or abort                 report, then ``done`` with ``err``
============================== ===============================================

A report always precedes the job's ``done``, so it reaches the retire point
before the engine's report. The report of a combining job carries OK, or
AXI_ERR when the slot read or the write-back had an error response.

5. Errors and abort
===================

The rules below decide what a failing job does here.

=========================== ========================= ==========================
Case                        Reads                     Result
=========================== ========================= ==========================
code.bad set                none                      report BAD_DESC, done err
queue aborting at take-up   none                      report ABORTED, done err
LLR read error              all data drained          report AXI_ERR, done err
queue aborting at hand-over all data drained          report ABORTED, done err
stored slot read error      all data drained          report AXI_ERR, done err
write-back error            none extra                report AXI_ERR, done
=========================== ========================= ==========================

A job that ends in error writes nothing into the engine buffer and writes no
combining slot. A slot read error is found while the words are being
written, so the engine buffer may then hold part of the job, and ``err``
tells the engine not to decode it.

6. Lock table
=============

The table has one entry per combining buffer with the owner job id, the
owned flag, the current slot, the contents-valid bit, a pending abort
invalidate and the stored (OP, A, E). The rules are those of the interface
specification, sections 16 and 17.2. The decisions below cover what it
leaves open.

* An acquire is answered in the next cycle. A buffer with an owner is
  refused without ``acq_bad``, and the scheduler retries later.
* An acquire of a free buffer with COMB_FIRST set, or of an invalid buffer,
  stores the job's parameters and is granted. Otherwise a parameter mismatch
  gives ``acq_bad`` and the buffer stays free, so the scheduler must not
  release it.
* A buffer index at or above the build's count (possible on the small build)
  gives ``acq_bad`` and changes no entry. An abort invalidate or a COMB_INV
  with such an index is ignored.
* ``rel_valid_after`` is combinational in the cycle of the release.
* Acquire and release of one buffer in one cycle: the acquire sees the
  buffer owned and is refused.
* A COMB_INV meets the state at the start of the cycle. It is ignored for a
  buffer released in that cycle and for one granted in that cycle.
* An abort invalidate of an owned buffer, or of one granted in that cycle,
  is kept until the owner's release, which then leaves the buffer invalid.
  One that meets the owner's release in the same cycle is applied by that
  release, whose ``rel_valid_after`` is 0, and the next owner's release is
  not affected.

The release and the abort invalidate are written into the table one cycle
after the scheduler sends them, so that the table's update logic is not
behind the retire point. Every acquire, invalidate, lookup and
``rel_valid_after`` of the next cycle reads the table through a view in which
both are already applied, so the delay is not visible at the interface. The
view decides between a pending and an immediate abort invalidate from the
owners registered at the end of the request cycle, which include a grant of
that cycle.

A COMB_INV that meets an acquire of the same buffer decides the grant again
from that buffer's own entry, by the same rule as the acquire. The acquire's
buffer number therefore reaches the table update through an index compare
only, and not through the acquire's selects.

7. Storage
==========

The arrays of the unit are listed below. The RAM wrapper maps arrays above
4,096 bits to macros and smaller ones to flip-flops.

===================== ==================== ================ ==================
Array                 Organization         Bits             Mapping
===================== ==================== ================ ==================
accumulator           64 x 224             14,336           macros
staging banks         16 x (1,024 x 6)     16 x 6,144       macros
lock table            NB x 36              2,304 at NB = 64 flip-flops
job FIFO              2 entries            about 330        flip-flops
output FIFO           8 x 102              816              flip-flops
===================== ==================== ================ ==================

8. Performance
==============

The figures below were measured by ``make test-unit-rrec`` with a fixed read
latency of 100 cycles, no backpressure and LLR_SHIFT 1. A single job is
counted from the cycle it is offered to its ``done``, back-to-back jobs as
the average over the run.

=============================== ============ ==========================
Case                            Single job   Back-to-back, per job
=============================== ============ ==========================
DEC_UCI, A = 117, E = 1,024     353          287
DEC_DCI, A = 40, E = 1,024                   175
DEC_UCI, A = 117, E = 8,192     1,325        1,266
=============================== ============ ==========================

Synthesis of the unit alone by ``make synth-unit SYNTH_UNITS=mrn_rrec``, at
the slow corner with the 80 MHz clock and 2.5 ns of input and output delay,
met the clock on both builds before placement. In the run after the
accumulator read was registered, the worst slack was 1.243 ns on the large
build (the lock table's acquire port into its valid flags) and 1.049 ns on
the small build (the front stage's task register into the de-interleaver's
input window). Synthesis buffers high-fanout registers with chains of small
inverters, so these paths moved by up to 0.9 ns between runs of slightly
different RTL. Placement and resizing were not run.

The UCI figures are dominated by the staging buffer, whose write and read
of one job do not overlap. A combining DEC_UCI job at E = 1,024 that reads its
slot and writes back took 433 to 469 cycles over the runs, with a write
response delay drawn from 5 to 120 cycles, because the back stage holds until
the write response.

9. Verification
===============

The unit testbench (``dv/unit/rrec``) drives jobs through the job
interface, serves reads from a byte-stream memory model with a latency of 100
to 120 cycles and random gaps, serves the write-back with random backpressure
and response delay, and checks every engine word against
``mrn_model_rate_recover`` of the transaction model. Combined values and
written slots are checked against the sum of the model's output and the
stored slot. One phase of combining sequences runs behind a read port that
takes a request only after every earlier one has streamed, which is stricter
than the read splitter and would deadlock a front that waits for its slot
request before consuming LLR data. The lock table is checked every cycle
against a reference of sections 16 and 17.2 under random acquire, release,
COMB_INV and abort invalidate traffic, in which about one abort invalidate
in five meets the owner's release of its buffer. A directed case sends such
an invalidate with the release of a repetition and checks that the next
owner's release reports the buffer valid, and on the small build requests
for buffer 20 must leave buffer 4 valid. The same rules, written as
properties against a reference table in ``mrn_rrec_lock_prop``, are bound in
every simulation and proved without a depth bound at two buffers by ``make
formal``. The bound
checker ``mrn_rrec_chk`` asserts the handshakes, the FIFO bounds, one
``done`` per job, one owner per buffer and the ownership of the buffer by the
combining job that rate recovery takes up, and ``mrn_rrec_chdeint_chk``
asserts that the channel de-interleaver's input ready follows the room of
its 32-value window. The test ran under the simulator
on both builds and from a random initial state, and under Verilator on the
large build. Line coverage, measured once under Verilator on the large build,
reached every line of the unit except the default arms of its state
machines, which cannot be reached.

10. Limitations
===============

* An engine going offline has no recall input here, so a recalled job still
  completes its rate recovery and its ``done``.
* The staging write and read of one UCI job do not overlap.
* The back stage waits for the write response of a combining job before the
  next job's readout.
* The 16 staging banks use 576 of their 1,024 entries.
