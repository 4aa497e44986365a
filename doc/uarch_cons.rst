=====================================
mrn_cons microarchitecture
=====================================

1. Design
=========

``mrn_cons`` builds the code of every job that the scheduler dispatches. It
serves one job at a time in arrival order. The job is registered, its code
parameters are derived in the next four cycles, and a good job is forwarded with
its ``code_t`` to ``mrn_enc`` (encode) or ``mrn_rrec`` (decode) while its
tables are being built. The tables are then written one 64-bit word a cycle
into the consumer's input buffer, and the TBL_HDR word is written last.

Four submodules do the work:

* ``mrn_cons_param`` derives n, K, nPC, nPC_wm, the rate-matching mode, the
  CRC kind and the punctured prefix, and checks the A and E limits. It uses
  shifts, adds and comparisons only.
* ``mrn_cons_rel`` streams the reliability sequence from the most reliable
  end, 16 entries a cycle, and selects the information and PC set.
* ``mrn_cons_node`` reduces the frozen and information flags one tree level
  a step and forms the node map words.
* ``mrn_cons_ilv`` compacts the 164-entry input interleaver pattern for K,
  four entries a cycle. The kept entries are registered before they are
  written, so the pattern is complete one cycle after the last read.

2. Ports
========

The ports are listed below.

========== ===================== ==================================================
Port       Type                  Use
========== ===================== ==================================================
clk_i      input                 Clock
rst_ni     input                 Synchronous reset, active low
job        mrn_job_if.dst        Jobs from the scheduler
enc_job    mrn_code_if.src       Encode jobs with their code, also bad ones
enc_tbl    mrn_tbl_if.src        Encoder tables
rrec_job   mrn_code_if.src       Good decode jobs with their code
eng_tbl    mrn_tbl_if.src [NE]   Engine tables, written to ``eng_tbl[job.engine]``
========== ===================== ==================================================

3. Job flow
===========

``job.ready`` is high only while the unit is idle. The phases of a job are
given below in order. A phase that a job does not need is skipped.

=========== ===================================================================
Phase       Work
=========== ===================================================================
PARAM       ceil(log2 E), ceil(log2 K) and 16K < 9E are registered inside
            ``mrn_cons_param``
LENGTH      n is registered inside ``mrn_cons_param``
LIMIT       ``code_t`` and K + nPC are registered, and the terms of the
            punctured prefix inside ``mrn_cons_param``
PREFIX      The punctured prefix is registered
START       Forward is raised, the reliability stream and interleaver start
LEAF        Node words N/16 to N/8 - 1 (leaves, all OTHER) are written while
            the stream runs (decode)
WAIT_REL    Wait for the stream, then load the lowest node level (decode)
FROZEN      max(N/64, 1) frozen words
PC          max(N/64, 1) PC words
NODE        Node words level by level from size 2 up, ids 1 to 15 are gathered
ROOT        Node word 0 (decode)
WAIT_ILV    Wait for the interleaver pattern (DEC_DCI, ENC_DCI, ENC_BCH)
CRC         K syndrome columns and the initial syndrome at address K (DEC_DCI)
ILV         K interleaver entries (ENC_DCI, ENC_BCH)
HDR         TBL_HDR, written once the forward has been accepted
=========== ===================================================================

A job that fails the limits check has ``code.bad`` set. A bad encode job is
forwarded on ``enc_job`` and writes nothing. A bad decode job writes only
TBL_HDR to ``eng_tbl[job.engine]`` buffer ``job.ibuf`` and is not forwarded.

Encode tables go to ``enc_tbl`` with ``buf_sel`` starting at 0 after reset
and toggling after the TBL_HDR of each good encode job. Decode tables use
``buf_sel = job.ibuf``.

4. Construction rules
=====================

4.1 Code parameters
-------------------

n follows doc/interface.rst section 10.1. ceil(log2 x) is the bit length of
x - 1, E <= (9/8) 2^(ceil(log2 E) - 1) is evaluated as 16E <= 9 * 2^ceil(log2 E),
and K/E < 9/16 as 16K < 9E. Puncturing is chosen by 16K <= 7E. The punctured
prefix is (3N - 2E + 3) >> 2 when 4E >= 3N, else (9N - 4E + 15) >> 4.

4.2 Information and PC set
--------------------------

Each stream cycle reads 16 entries of the reliability sequence (3GPP TS
38.212, Table 5.3.1.2-1), from index 1023 down. An entry u is dropped when
u >= N, when u is below the punctured prefix, or when its subblock position is
punctured (below N - E) or shortened (E or above). The subblock position is
found by inverting J: the top five bits of u pass through the inverse of the
32-entry pattern and the low n - 5 bits pass unchanged. Each lane forms this
position for all six code lengths side by side, and a one-hot register of the
job picks one. A binary shift amount that steered the shifters of every lane
was buffered as a chain of inverters in the synthesis of the whole subsystem
and missed the clock. The survivors are ranked with a running count, and ranks
below K + nPC are taken. The stream stops issuing once K + nPC survivors are
ranked, and the entries still in flight then rank past K + nPC and are
dropped.

Ranks K + nPC_wm to K + nPC - 1 are PC bits. When nPC_wm is 1, the rank below
K with the smallest popcount of u is also a PC bit. Ties go to the lower rank
(the more reliable position) because an update needs a strictly smaller
weight, both across lanes and across cycles.

The stream is a six-stage pipeline, listed below.

===== ==========================================================================
Stage Work
===== ==========================================================================
1     Table read and subblock position of each lane
2     Drop check against N, the punctured prefix and E
3     Prefix count of the surviving lanes, one population count per lane
4     Ranking, with each prefix compared against the room left above the
      running count, and the running count update
5     Bitmap writes and the lane minimum of the row weight, by comparator tree
6     Running minimum of the row weight
===== ==========================================================================

Lane l of cycle s always reads entry 1023 - 16s - l, so every bit of the
information and PC bitmaps can be set by exactly one lane in one cycle. The
bitmap write is therefore a fixed wire per bit, gated by the cycle number,
and no index is decoded.

4.3 Node map
------------

Four flags are kept per node of the current level: Rate-0 (all frozen),
Rate-1 (all information), repetition (frozen but the last) and single parity
check (frozen first, information rest). A PC leaf is neither frozen nor
information, so every node above it fails all four. Combining children a and
b gives Rate-0 = a.R0 and b.R0, Rate-1 = a.R1 and b.R1, repetition = a.R0 and
b.REP, and SPC = a.SPC and b.R1.

The node type is chosen in the order Rate-0, repetition, Rate-1, SPC. Rate-0
is marked at any size. The other kinds need a size of at most PE_PER_PATH, and
Rate-1 and SPC also need L > 1. A two-leaf node of one frozen and one
information leaf matches both repetition and SPC and is marked repetition.

4.4 DCI CRC columns
-------------------

The column of interleaved bit k is taken through pattern entry j = ilv[k].
For j < A it is CRC24C_COL[A - 1 - j], the remainder of x^(A - 1 - j + 24).
For a CRC bit j >= A it is the unit vector at bit 23 - (j - A). The initial
syndrome at address K is CRC24C_INIT[A], the remainder of the 24 leading
ones. Both tables are generated constants.

The pattern entry of the current count is held in a register, with the
entry of the next count beside it, and the pattern is read two counts ahead.
The CRC and interleaver phases both start at count 0 and step by one, so
the register pair is loaded with the first two entries whenever neither
phase steps. The column table is then read from a register rather than
through the 164-entry pattern select, which together with the table missed
the clock in the synthesis of the whole subsystem.

5. Tables
=========

The generated package ``mrn_tables_pkg`` holds the constant tables below.
It is written by ``scripts/gen_tables.py``, which takes the NR tables from
py3gpp 0.6.0 and checks the CRC tables against py3gpp's CRC encoder.

============== ======= ========================================================
Table          Entries Content
============== ======= ========================================================
REL_SEQ        1024    Reliability sequence, least reliable first
SUB_PAT        32      Subblock interleaver pattern P(i)
SUB_INV        32      Inverse of P
IN_ILV         164     Input interleaver pattern, Table 5.3.1.1-1
CRC24C_COL     164     x^(t+24) mod g(x), bit 23 the first CRC bit
CRC24C_INIT    141     Syndrome of the 24 leading ones for A = 0 to 140
============== ======= ========================================================

6. Performance
==============

The cycles from job acceptance to the accepted TBL_HDR, measured by ``make
test-unit-cons`` with no backpressure, are given below.

=============================================== ======
Job                                             Cycles
=============================================== ======
DEC_UCI, A = 117, E = 1024 (N = 1024, K = 128)  172
=============================================== ======

A decode job at N = 1024 writes 161 words (128 node, 16 frozen, 16 PC and
the header), so one 64-bit table port bounds it at 161 cycles. The 64 leaf
words of the node map are written while the reliability stream runs.

7. Verification
===============

The unit testbench (``dv/unit/cons``) drives jobs into ``job`` and checks
``code_t`` and every table word against ``mrn_model_construct`` of the
bit-true model. It also reads the directed construction vectors in
``dv/tests/cases/construction_*.txt``, which come from an implementation of
the standard written apart from the model, and checks N, K, the rate-matching
mode, nPC, nPC_wm, the frozen set and the PC positions of each. The runs are
listed below.

=========================================== ===================================
Stimulus                                    Jobs
=========================================== ===================================
Directed points, limits and invalid ops     25
Construction vectors                        140
Random, no backpressure                     300
Random, 60 % ready on every consumer        300
Reset in mid-job, job in the first cycle    3
=========================================== ===================================

A second testbench in the same folder runs the unit into ``mrn_enc`` and
compares each codeword with ``mrn_model_encode``.
