=====================================
Decode engine microarchitecture
=====================================

1. Design
=========

One decode engine is one instance each of ``mrn_sc``, ``mrn_list`` and
``mrn_sel``. The controller in ``mrn_sc`` walks the code tree of the running
job in successive-cancellation order and issues one operation stream on
``mrn_dec_op_if``. All three units take every operation in the same cycle, and
any of them can hold the stream with its ready signal. The arithmetic follows
the interface specification, section 11, bit for bit.

Every path lane, LLR half-bank, partial-sum register, path bit bank and
pointer table is built for the build's maximum list size. The controller
activates slot 0 alone, so every job decodes at L = 1, whatever list size its
context asks for.

The engine files are listed in ``rtl/sc/engine.f`` and the bound checkers in
``rtl/sc/engine_chk.f``.

2. Job flow
===========

2.1 Input double buffer
-----------------------

Each engine has two input buffers. A buffer holds the channel LLRs written on
``llr``, the frozen and parity-check flags, the node map, the DCI syndrome
columns and interleaver pattern written on ``tbl``, and the job header from the
TBL_HDR write. A buffer is complete when its header and ``llr.done`` have
arrived, or when the header has ``code.bad`` set. The buffer that received the
first write while both were empty, or the one left when the other is released,
is the older one, and only the older buffer may start.

The channel LLRs are stored as groups of P = PE_PER_PATH values in two banks.
Group g sits in bank (parity of g) at address g/2, so the two halves of the
root, which are N/(2P) groups apart, are always in opposite banks and are read
in one cycle.

2.2 Start, skip and release
---------------------------

The controller takes the older complete buffer when it is idle and
``eng.offline`` is low. A job with ``code.bad`` or ``llr.err`` is not decoded:
the controller issues DOP_SKIP and ``mrn_sel`` reports BAD_DESC or AXI_ERR
(BAD_DESC first) with metric 0. Any other job starts with DOP_START and ends
with DOP_END. The buffer is released, with a one-cycle ``eng.rel_valid``, in
the cycle after DOP_END or DOP_SKIP is taken, so the next job's rate recovery
can overlap the payload write. The next DOP_START is held by ``mrn_sel`` until
the previous report has been taken. ``eng.busy`` is high from the selection of
a buffer to the report.

3. Operation stream
===================

3.1 Operations
--------------

The operations are listed below. A chunk covers C = min(P, m) output values of
a node of 2m values, or min(P, 2^s) values of a node at stage s.

=========== ============================================================ ==================
Operation   Action                                                       Units that act
=========== ============================================================ ==================
DOP_START   clear metrics, pointers, CRC and parity registers            list, sel
DOP_F       f of stage s into stage s-1, one chunk                       sc, list
DOP_G       g of stage s into stage s-1 with the stored left partial sums sc, list, sel
DOP_NODE    Rate-0 node, repetition node or leaf, one chunk               sc, list, sel
DOP_COMBINE parent partial sums from the stored left child and the right sel, list
DOP_END     final choice, payload write, report                          sel
DOP_SKIP    report without decoding                                      sel
=========== ============================================================ ==================

The first chunk of an operation is issued only when every unit is idle, which
orders each operation after the results of the one before it. Later chunks of
the same operation follow one a cycle. The ``store`` flag of a DOP_NODE or
DOP_COMBINE marks a result that is a left child, and ``mrn_sel`` keeps it for
the G operation of its parent, so no separate store operation exists.

3.2 Tree walk
-------------

The walk starts with F at the root, which is always descended. At each node
below the root the node map and leaf flags are read. A leaf becomes a DOP_NODE
of kind ZERO (frozen), REP (information) or PC. A node marked Rate-0 becomes a
ZERO node of any size, and a node marked repetition of at most P leaves a REP
node. Every other node, including Rate-1 and single-parity-check nodes of a
map built for L > 1, is descended with F, then G after its left child. After a
node, a left child continues with G at its parent and a right child issues
DOP_COMBINE until the chain reaches a left child. The walk ends when node 3,
the right child of the root, completes.

4. Datapath
===========

4.1 LLR memory
--------------

Every path owns two half-banks of 512 eight-bit LLRs (4,096 bits each) in
flip-flops behind ``mrn_ram_1r1w``, organised as words of P lanes. Stage s
(2^s values, s < 10) keeps value i < 2^(s-1) at index 2^(s-1)+i of bank A and
value 2^(s-1)+i at the same index of bank B. Stage 0 is bank A index 0. An F
or G chunk therefore reads one word from each bank and writes into one bank,
or into both at lanes 2^(s-2) to 2^(s-1)-1 when the child stage is smaller
than a word. Every bank is read at one address by all paths, and each path
selects the bank named by its pointer for the stage.

4.2 Pipeline
------------

The pipeline of one chunk is given below, counted from the cycle t in which
the operation is taken.

====== ====================================================================
Cycle  Work
====== ====================================================================
t      RAM read address of the half-banks or the channel buffer
t+1    bank selection by pointer, lane alignment, register
t+2    f or g in P PEs and write into the child stage, or node reduction entry
t+3    node reduction, one tree level a cycle
====== ====================================================================

f is sign times minimum and g is the sat8 sum or difference with the partial
sum bit that ``mrn_sel`` drives at t+2. A node of 2^s lanes below P enters the
reduction at level log2(P) - s, so a leaf reports at t+3 and a node of P lanes
or more at t+3+log2(P). The reduction forms the penalty sums for decision 0
and 1 and the repetition fold, whose level k+1 pairs lanes i and i + P/2^(k+1),
the order of the g operations the node replaces. Decision and penalty are
combinational on the last level, and ``mrn_list`` and ``mrn_sel`` take them in
that cycle.

5. Path metrics and pointers
============================

``mrn_list`` adds the penalty of each NODE chunk to the metric of each active
path, saturating at 65,535. It holds one pointer table for the LLR stages and
one for the partial-sum stages, each with one slot number per path and stage.
A write always goes to the path's own bank, so every F, G or store sets the
written stage's pointer to the path itself. The tables are reset at DOP_START.

6. Selection unit
=================

6.1 Per-path state
------------------

``mrn_sel`` keeps, for every path, the registers listed below.

=============== ========== =====================================================
Register        Bits       Use
=============== ========== =====================================================
xmem            1,024      left-child partial sums, stage s at bits 2^s upwards
xcur            512        partial sums of the node just finished
pc              5          parity register of TS 38.212 clause 5.3.1.2
crc             24         CRC6 or CRC11 shift register, or DCI syndrome
bit bank        1,024      decided information bits, write once (RAM wrapper)
=============== ========== =====================================================

At every decision the parity register rotates by 2^s mod 5 for a node of 2^s
leaves, and a REP node or information leaf then XORs its bit into y0. A
parity-check leaf takes y1, which is y0 after its own rotation. The CRC6 and
CRC11 registers shift in every information bit in decoding order and pass at
zero. A DCI path starts from the initial syndrome, XORs the column of every
bit decided as 1 and passes at {8'h00, RNTI}.

The information bit k is written at bit k of the path's bank, or for DCI at
the source index the interleaver table gives for k, so the first A bits of the
bank are the payload in original order.

6.2 Final choice and report
---------------------------

DOP_END starts a scan of one slot a cycle. The winner is the passing slot with
the smallest metric, the lowest slot on a tie, or the slot with the smallest
metric when none passes. The payload is written as ceil(A/128) beats from
``job.out_addr``, with strobes on the first ceil(A/8) bytes and padding bits
set to 0. After the write response the report carries OK, CRC_FAIL, or AXI_ERR
on a write error, the winner's metric and the cycle count, which runs from the
DOP_START to the report being presented.

7. Engine-internal interfaces
=============================

The signals of the three engine interfaces are listed below.

=============== ============== ============ =========================================
Interface       Signal         Driver       Meaning
=============== ============== ============ =========================================
mrn_dec_op_if   valid, kind,   mrn_sc       operation, chunk, node kind, store flag,
                stage, chunk,               syndrome column and bit address of the
                last, ...                   node's information bit, job fields
mrn_dec_op_if   ready_list,    mrn_list,    stream hold and drain state
                idle_list, ... mrn_sel
mrn_dec_op_if   ps_ptr, metric mrn_list     partial-sum pointers and path metrics
mrn_dec_llr_if  pen_valid, pen mrn_sc       penalty of each NODE chunk per path
mrn_dec_llr_if  llr_ptr        mrn_list     LLR bank pointer per path and stage
mrn_dec_bit_if  dec_valid,     mrn_sc       decision of each node per path
                dec_bit
mrn_dec_bit_if  psum, pc_bit,  mrn_sel      G partial sums at t+2, next parity-check
                job_active                  bit, job in progress
=============== ============== ============ =========================================

8. Assertions
=============

The bound checkers cover a held operation staying stable, exactly one
decision per NODE operation and no operation while one is awaited, no input
write into the running buffer, one release and one report per job, stable
write requests, data and reports while held, data beats only inside a request
with the last flag on the last beat, contiguous strobes, the report after the
write response, pointers inside the list, slot 0 pointing at its own banks
with one path, and path metrics that never decrease.

9. Occupancy
============

The unit testbench measures the cycle count of DEC_UCI with A = 117 and
E = 1,024 (N = 1,024, K = 128) at L = 1 with the model's construction. The
count includes the payload write under the testbench's random backpressure,
so it moves by a few cycles from seed to seed. The measured values are given
below.

======= ===== ===================
Build   P     Cycles, L = 1
======= ===== ===================
large   32    1,850 to 1,866
small   16    2,045
======= ===== ===================

10. Limitations
===============

List decoding is not built. Jobs whose context asks for L > 1 decode as L = 1,
and the fork steps, the 2L-to-L sorter, Rate-1 and single-parity-check nodes,
the fork log and the traceback are missing. The design has not been
synthesized, so its timing at 80 MHz is not known. The partial-sum registers
are flip-flops outside the RAM wrapper because a store writes up to 512 bits
at once.
