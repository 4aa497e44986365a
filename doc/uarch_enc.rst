=====================================
mrn_enc microarchitecture
=====================================

1. Design
=========

``mrn_enc`` encodes ENC_DCI, ENC_BCH and ENC_UCI jobs. Jobs arrive from
``mrn_cons`` on ``job`` into a two-entry FIFO, and their tables arrive on
``tbl`` into a double buffer. Three stages run one job each, so that up to
three consecutive jobs overlap:

* The input stage (``mrn_enc_in``) reads the payload, computes the CRC,
  applies the input interleaver and builds the u vector with the PC bits.
* The transform stage (``mrn_enc_xform``) computes x = u G_N in place, one
  64-bit word a cycle.
* The output stage (``mrn_enc_out``) performs subblock interleaving, bit
  selection and the UCI channel interleaver, writes the codeword and reports
  the job.

Each stage passes its job, code, read-error flag, start cycle and 1,024-bit
vector to the next one when that stage is idle.

2. Ports
========

The ports are listed below.

======= ===================== =====================================================
Port    Type                  Use
======= ===================== =====================================================
clk_i   input                 Clock
rst_ni  input                 Synchronous reset, active low
job     mrn_code_if.dst       Encode jobs with their code from ``mrn_cons``
tbl     mrn_tbl_if.dst        Frozen, PC and interleaver tables from ``mrn_cons``
rd      mrn_rd_if.client      Payload read, AXI read ID 2
wr      mrn_wr_if.client      Codeword write, AXI write ID 2
rpt     mrn_rpt_if.src        Job report to the retire point
ctl     mrn_ctl_if.dst        Abort broadcast, connected but not used
======= ===================== =====================================================

3. Table buffer
===============

Each half of the table buffer holds 1,024 frozen bits, 1,024 PC bits and 164
interleaver entries in flip-flops. A half is complete after its TBL_HDR write
and takes no writes while complete (``tbl.ready`` is low for that half). The
input stage uses half 0 for the first good job after reset and toggles after
every good job, as ``mrn_cons`` does, and releases the half when it passes
the job on. A job with ``code.bad`` uses no half.

4. Stages
=========

4.1 Input stage
---------------

The payload read asks for ceil(A/8) bytes at ``job.in_addr``. The beats are
stored in a 1,024-bit register. The CRC register is kept left-aligned in 24
bits, so that CRC6, CRC11 and CRC24C share one register. The whole bytes of
the payload are processed eight bits a cycle and the last A mod 8 bits one a
cycle. The byte step adds the byte into the top eight bits of the register
and applies a constant XOR matrix of the job's polynomial, which is eight
shifts of the register folded into one level of XOR trees. The bit step is
one shift. The register's feedback therefore holds one matrix or one shift
and a multiplexer whose selects (the step kind and the polynomial) are
registers. The byte, the bit and the step kind are registered one cycle
ahead of the step, so the CRC takes floor(A/8) + (A mod 8) + 1 cycles. DCI
starts from the register value after 24 ones and XORs the RNTI into the
last 16 CRC bits. The payload and CRC are then assembled into c, with the CRC placed at
bit A by one shifter. For DCI and BCH, four bits a cycle of c' = c(ilv(k)) are
gathered through the table. The table read is registered ahead of the gather,
which therefore takes ceil(K/4) + 1 cycles. The u vector is built eight
positions a cycle in increasing u order: frozen positions give 0, PC positions
give y0 of the cyclic register of 3GPP TS 38.212 clause 5.3.1.2, and
information positions take the next bit of c'. The frozen and PC bits of the
eight positions are read from the table one cycle ahead of the build and
registered with the position in c' of each information bit and their count.
The build cycle therefore holds only the PC register and the shift of c', and
the build takes N/8 + 1 cycles.

4.2 Transform stage
-------------------

First every word of N bits (one word when N is 32 or 64) goes through the six
butterfly stages inside a 64-bit word. Then each remaining stage of span 64,
128, up to N/2 bits is applied as N/128 word-pair XORs, one pair a cycle.

4.3 Output stage
----------------

Sixteen codeword bits are produced a cycle. Without the channel interleaver,
bit k comes from rate-matching position k. With it, the triangle side T
(the smallest T with T(T+1)/2 >= E) is found by an 8-step binary search, and
positions are generated down each column of the triangle. The source of row
i + r is the source of row i plus r(T - i) - r(r - 1)/2. Empty cells only
occur at the end of a column, so the usable lanes of a cycle form a prefix.

The generator keeps T - i and the cells left in the column as registers, so
that a cycle holds only the lane sources and one compare. The lanes are
counted a stage later. Generation ends on the last column, whose one cell
has source T - 1, which is always below E. Without the channel interleaver it
ends when 16 more positions reach E.

A rate-matching position m maps to subblock position (m + N - E) mod N when
puncturing and m mod N otherwise, and subblock position j to x index J(j)
from the 32-entry pattern. The bits are packed into a 256-bit accumulator and
leave as 128-bit beats. The last beat carries strobes for its bytes of the
ceil(E/8) only, and its padding bits are 0.

5. Reports
==========

The job is reported only after the write response. The report fields are
given below.

========= ======================================================================
Field     Value
========= ======================================================================
status    BAD_DESC for ``code.bad``, AXI_ERR on a read or write error, else OK
metric    0
cycles    Cycles from the job leaving the FIFO to the report, also for a job
          that fails before it is encoded
========= ======================================================================

A bad job passes the stages with no memory access. A job whose payload read
had an error is not written and is reported with AXI_ERR. Jobs are reported
in arrival order.

The cycles are taken from a free-running 32-bit counter of the unit. It is
kept in two 16-bit halves, and the carry into the upper half is registered
one cycle before the lower half wraps, so no carry runs through all 32 bits
in one cycle. The output stage forms the count now - start + 1 in the same
way. Its two half sums are registered one cycle ahead, for the next value of
the counter, and the upper half is picked by the carry of the lower half in
the following cycle. The start of a job is taken into the sums in the cycle
it is registered, so the count is right from the next cycle on, also for a
failed job, whose report follows its start most closely.

6. Performance
==============

The job interval was measured by the encoder test of ``make test-unit-cons``
(seed 1) with back-to-back ENC_DCI and ENC_BCH jobs at N = 512 and E = 864, a
100-cycle read and write-response latency and no backpressure.

=================================== =========
Measurement                         Cycles
=================================== =========
Average report interval, 39 jobs    197
=================================== =========

7. Verification
===============

``dv/unit/cons/tb_enc.sv`` runs ``mrn_cons`` into ``mrn_enc`` with a memory
model of programmable latency, random backpressure and random SLVERR on
reads and write responses. Every codeword is compared byte for byte with
``mrn_model_encode`` of the bit-true model, the strobes must cover exactly
ceil(E/8) bytes, and every report is checked for order, job id and status.
A directed sweep encodes every payload length modulo 8 with each CRC (DCI
at A = 16 to 23 and 133 to 140, UCI at A = 12 to 19, 20 to 27 and 1,005 to
1,012), so that each tail length of the CRC's bit step is taken with every
polynomial. Every cycle count must be at least 1 and at most the cycles from
the job's entry into ``mrn_enc`` to its report. A BAD_DESC job and a job with
a read error each reach an idle encoder 300 cycles after the previous job
started, so a count taken from the previous job's start fails the check.
Abort is not exercised because the unit does not act on it.
