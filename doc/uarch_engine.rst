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
pointer table is built for the build's maximum list size (8 on the large
build, 4 on the small one). A job runs in lockstep on the first L slots, where
L is its context's list size, and starts with one path in slot 0. The list
grows at every fork step until L slots hold a path. At L = 1 no fork step is
taken and every decision is the successive-cancellation decision.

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
in one cycle. The DCI syndrome columns and interleaver entries (168 of each) are
held in segments of 128, 32 and 8 entries, so that each segment's address
covers exactly its depth and no read can pass the end of an array.

2.2 Start, skip and release
---------------------------

The controller looks at the older complete buffer when it is idle. A job with
``code.bad`` or ``llr.err``, or of a queue whose ``ctl.abort_q`` bit is set, is
not decoded. The controller issues DOP_SKIP, and ``mrn_sel`` reports BAD_DESC,
AXI_ERR or ABORTED (in that order of precedence) with metric 0 and writes no
payload. Any other job starts with DOP_START and ends with DOP_END. The buffer
is released, with a one-cycle ``eng.rel_valid``, in the cycle after DOP_END or
DOP_SKIP is taken, so the next job's rate recovery can overlap the payload
write. The next DOP_START or DOP_SKIP is held by ``mrn_sel`` until the
previous report has been taken. At least one cycle separates two releases.

While ``eng.offline`` is high, a complete buffer that would otherwise start is
recalled instead. The controller releases it with ``eng.rel_valid`` and
``eng.rel_recall`` both high and reports nothing for it, and the scheduler
puts the job back on its waiting list. Failed and aborted jobs are reported as
above also while the engine is offline, and a decode that has started runs to
its end.

``eng.busy`` is high from the cycle after a job is taken for decoding to the
cycle before its ``eng.rel_valid``. A skipped or recalled job, and a job that
only waits in a buffer, do not raise it.

2.3 Abort
---------

When the ``ctl.abort_q`` bit of the running job's queue is set, the
controller stops issuing operations of the job as soon as no operation is
held (DOP_END excepted), waits until all three units are idle and issues
DOP_SKIP, which releases the buffer. ``mrn_sel`` then reports ABORTED without
a payload write. When the bit is set after DOP_END, ``mrn_sel`` still drops
the job during the final choice or the traceback. A payload request that has
been presented is completed, because it may not be withdrawn, and the job is
then reported with its decoded status, which the retire point replaces with
ABORTED. A job taken in the cycles after the previous job's DOP_END is a
running decode whose DOP_START waits for that job's report (section 2.2).
When its queue is aborted in that wait, the DOP_START is kept until it is
taken, and the job then stops as above and is reported ABORTED with the
cycles counted from its start.

A job of an aborted queue that waits in the other input buffer is dropped
without waiting for the running decode to end. While the controller walks the
tree of a job (from its table read up to the cycle in which the walk ends),
the other buffer is released as soon as it is complete and the ``ctl.abort_q``
bit of its queue is set. The release is an ``eng.rel_valid`` with
``eng.rel_recall`` set, in the cycle after the decision, and the scheduler
ends the job as ABORTED. Nothing of the job is decoded, no operation is issued
for it and ``mrn_sel`` does not report it. A buffer that is still being
written when the bit rises is dropped as soon as it completes. The running
decode goes on unless its own queue is aborted. Once the walk has ended, a
job of an aborted queue in the other buffer is skipped instead, when the
controller is idle again and ``mrn_sel`` has taken the report of the job
before it. A drop waits while a release is in the cycle before, and DOP_END or
the DOP_SKIP of an aborted decode waits one cycle after a drop, so two
releases are always separated by an idle cycle.

3. Operation stream
===================

3.1 Operations
--------------

The operations are listed below. A chunk covers C = min(P, m) output values of
a node of 2m values, or min(P, 2^s) values of a node at stage s.

=========== ============================================================= ==============
Operation   Action                                                        Units that act
=========== ============================================================= ==============
DOP_START   clear metrics, pointers, CRC and parity registers             list, sel
DOP_F       f of stage s into stage s-1, one chunk                        sc, list
DOP_G       g of stage s into stage s-1 with the stored left partial sums sc, list, sel
DOP_NODE    Rate-0 node, repetition node or leaf, one chunk               sc, list, sel
DOP_COMBINE parent partial sums from the stored left child and the right  sel, list
DOP_UBIT    one u bit of a Rate-1 or single-parity-check node             sel
DOP_END     final choice, traceback, payload write, report                sel
DOP_SKIP    report without decoding, or end of an aborted decode          sel
=========== ============================================================= ==============

The first chunk of an operation is issued only when every unit is idle, which
orders each operation after the results of the one before it. Later chunks of
the same operation follow one a cycle. The ``store`` flag of a DOP_NODE or
DOP_COMBINE marks a result that is a left child, and ``mrn_sel`` keeps it for
the G operation of its parent, so no separate store operation exists.

3.2 Tree walk
-------------

The root's entry of the node map is read before DOP_START, together with the
start column of the CRC table. A marked root is visited as any other node
in the cycle after DOP_START, and any other root is descended with F
directly. Construction marks a root only on the large build at N = 32 and
L > 1 (Rate-1 at K = 32, single parity check at K = 31). At each node below the
root the node map and leaf flags are read. A leaf becomes a DOP_NODE
of kind ZERO (frozen), REP (information) or PC. A node marked Rate-0 becomes a
ZERO node of any size, and a node marked repetition of at most P leaves a REP
node. For L > 1 a node marked Rate-1 or single-parity-check of at most P
leaves becomes a DOP_NODE of kind RATE1 or SPC, followed by one DOP_UBIT per
leaf. Every other node is descended with F, then G after its left child.
After a node, a left child continues with G at its parent and a right child
issues DOP_COMBINE until the chain reaches a left child. The walk ends when
the root completes, as a node of its own or with node 3, its right child.

For L > 1 an information leaf, a REP node, a RATE1 node and an SPC node carry
the ``fork_step`` flag. A DOP_UBIT takes two cycles, because the syndrome
column and interleaver entry of its information bit are read from the input
buffer tables in the cycle before it is issued.

4. Datapath
===========

4.1 LLR memory
--------------

Every path owns two half-banks of 512 eight-bit LLRs (4,096 bits each) in
flip-flops, organised as words of P lanes. Stage s (2^s values, s < 10) keeps
value i < 2^(s-1) at index 2^(s-1)+i of bank A and value 2^(s-1)+i at the same
index of bank B. Stage 0 is bank A index 0. An F or G chunk therefore reads
one word from each bank and writes into one bank, or into both at lanes
2^(s-2) to 2^(s-1)-1 when the child stage is smaller than a word. Every bank
is read at one address by all paths, and each path selects the bank named by
its pointer for the stage. The pointer is read in the cycle in which the
operation is taken, a cycle ahead of the bank read. It names the same bank
in both cycles, because the chunks of an F or G operation only set the
pointer of the child stage, and the update of a fork step ends before the
next operation is taken (section 5.2).

The half-banks, the channel LLR banks and the tables of the input buffers
are built by ``mrn_sc_bank``, which registers the read address instead of
the read data. The data arrives in the same cycle as from a registered
read, but a write into the word being read would show in it. No such write
occurs: the chunks of an F or G operation read stage s while they write
stage s - 1, which lies at other indices, the first chunk of an operation
waits until the writes of the one before have ended, and the input buffer
of the running job is never written. The module refuses an array above
4,096 bits, which belongs to the macros of the RAM wrapper.

4.2 Pipeline
------------

The pipeline of one chunk is given below, counted from the cycle t in which
the operation is taken.

====== ====================================================================
Cycle  Work
====== ====================================================================
t      read address of the half-banks or the channel buffer, bank and
       lane selects of t+1, register
t+1    bank read, bank selection by pointer, lane alignment, write placement
       and PE selects of t+2, register
t+2    f or g in P PEs and write into the child stage, or node reduction
       entry and its first level
t+3    node reduction, one tree level a cycle
====== ====================================================================

An F, G or NODE chunk at the root stage reads the channel buffer instead of
the half-banks. A NODE chunk takes the channel group of its own chunk number
as it is stored, which is the node's lane order.

The selects of t+1 and t+2 are decoded a cycle ahead from the operation and
registered in copies, so that no register steers every lane of every path.
The bank, lane, shifter and PE selects have one copy per path and group of
eight lanes, and the write placement and the lanes that a node takes from
bank B one copy per path. Synthesis keeps the copies apart. The lanes of a
leaf or node outside its size carry unused values, which the node unit
masks.

f is sign times minimum and g is the sat8 sum or difference with the partial
sum bit that ``mrn_sel`` drives at t+2. Both g results are formed, and the
partial sum selects between them. A node of 2^s lanes below P enters the
reduction at level log2(P) - s. Level 0 is the operand register itself, so
a leaf reports at t+3 and a node of P lanes or more at t+2+log2(P). The
reduction forms the penalty sums for decision 0 and 1 and the repetition
fold, whose level k+1 pairs lanes i and i + P/2^(k+1),
the order of the g operations the node replaces. Level k holds P/2^k lanes,
and its penalty sums are 7 + k bits wide. Decision and penalty are
combinational on the last level, and ``mrn_list`` and ``mrn_sel`` take them in
that cycle. The penalties of both candidates (``pen_zero``, ``pen_one``) are
given as well for fork steps.

A RATE1 or SPC node also enters a side pipeline in every path that finds
the MAX_L least reliable lanes. Each lane gets a key of (outside the node,
magnitude, lane), so that keys never tie and their order is the (``|a|``,
index) order of section 11.3 of the interface specification, with the lanes
outside the node last. Each lane is then a sorted list of one entry. Each of
the following log2(P) rounds merges pairs of sorted lists and keeps at most
MAX_L of the lowest entries of each pair, so the last round holds the
positions and magnitudes of ranks 0 to MAX_L - 1 and raises ``spec_valid``.
The first round runs alone in the cycle in which the node enters, behind
the magnitudes and keys of the node's lanes, and is registered. The later
rounds are registered in pairs, and the last round always ends at a
register. The large build (five rounds) registers rounds 1, 3 and 5, and the
small build (four rounds) rounds 1, 3 and 4, so ``spec_valid`` rises three
cycles after the node enters on both builds. Two rounds behind the keys did
not fit the clock in the synthesis of the whole small build, and the extra
register costs every RATE1 or SPC node one cycle there. ``mrn_list`` waits
for ``spec_valid`` and the controller for the idle flags, so the latency
sets no other unit's timing.
The hard decisions and their parity are registered once when the node
enters and are held, because no operation enters the datapath before the
search has ended.

A merge compares every entry of one list with every entry of the other, once.
The first list holds lower lanes than the second, so a tie of magnitudes
goes to the first list and the comparison leaves out the lane bits of the
keys.
Because both lists are sorted, each entry's comparison results form a run of
ones followed by a run of zeros, and the point where the run changes gives
the entry's place in the merged list. The place therefore needs no adder, and
each round is one comparison level and one selection. The table below gives
the size of the search in each build.

======= ===== ===== ================ ===================== =====================
Build   P     MAX_L Latency, cycles  Comparisons a path    Comparisons of the
                                                           former rank matrix
======= ===== ===== ================ ===================== =====================
large   32    8     3                304                   992
small   16    4     3                72                    240
======= ===== ===== ================ ===================== =====================

5. Path metrics, selection and pointers
=======================================

5.1 Metrics and pointers
------------------------

``mrn_list`` adds the penalty of each NODE chunk to the metric of each live
path, saturating at 65,535. It holds one pointer table for the LLR stages and
one for the partial-sum stages, each with one slot number per path and stage.
A write always goes to the path's own bank, so every F, G or store sets the
written stage's pointer to the path itself. The tables are reset at DOP_START.
Writes into the banks of slots that hold no path are harmless, because no
pointer names such a bank before the slot has written it.

5.2 Fork step
-------------

A fork step forms 2 * MAX_L candidates. Candidate c is bit c mod 2 of slot
c/2, so the candidate index orders ties by (parent slot, bit value). A
candidate of a slot that holds no path sorts behind every live one. The
pipeline of one step is given below, counted from the cycle in which the
penalties are valid.

====== ====================================================================
Cycle  Work
====== ====================================================================
p      candidate metrics, saturating sum of metric and penalty, register
p+1    pairwise order of all candidates, register
p+2    rank of each candidate (number ahead of it), survivor of rank r into
       slot r, register
p+3    ``fork_valid``: metrics, live set, pointer rows, CRC and parity
       registers and the fork log are updated from the survivors' parents
====== ====================================================================

A survivor copies the pointer rows of its parent. When the node is a left
child, the stage it stores then points at the survivor itself, because
``mrn_sel`` writes the decision into the survivor's own partial-sum bank.
With c live slots the live set after the step is the first min(2c, L)
slots. ``idle_list`` is low from the NODE operation to the last update, so
the next operation sees the permuted tables.

5.3 Rate-1 and single-parity-check nodes
----------------------------------------

For a RATE1 or SPC node every slot of ``mrn_list`` copies its path's least
reliable positions and magnitudes from the side pipeline, and its node
decisions (``spec_beta``) start as the hard decisions. A single-parity-check
node first adds the least reliable magnitude to every path whose hard
decisions have odd parity, and flips that position in its decisions. The node
then takes its fork steps one after another through the pipeline of section
5.2, with the penalties listed below. A survivor copies its parent's
positions, magnitudes and decisions, and a survivor of bit value 1 flips the
step's position (for SPC also the least reliable position) in its decisions.

============ ============= ======================= ===============================
Node         Steps         Positions               Penalty of bit value 1
============ ============= ======================= ===============================
RATE1        min(L-1, S)   ranks 0 upwards         magnitude of the position
SPC          min(L, S) - 1 ranks 1 upwards         magnitude of the position,
                                                   minus the least reliable
                                                   magnitude when that position
                                                   is already flipped, plus it
                                                   otherwise
============ ============= ======================= ===============================

L is the context's list size and S the node size. Each slot also keeps
whether its least reliable position is flipped, which gives the sign in the
SPC penalty. The decisions are updated with the metrics at each step, so the
first DOP_UBIT can follow the last step directly.

6. Selection unit
=================

6.1 Per-path state
------------------

``mrn_sel`` keeps, for every path, the registers listed below. The bit bank is
held once per engine.

=============== ========== =====================================================
Register        Bits       Use
=============== ========== =====================================================
xmem            1,024      left-child partial sums, stage s at bits 2^s upwards
xcur            512        partial sums of the node just finished
pc              5          parity register of TS 38.212 clause 5.3.1.2
crc             24         CRC6 or CRC11 shift register, or DCI syndrome
bit bank        1,024      decided information bits, one bank for slot 0 and the
                           traceback (RAM wrapper)
=============== ========== =====================================================

At every decision the parity register rotates by 2^s mod 5 for a node of 2^s
leaves, and a REP node or information leaf then XORs its bit into y0. A
parity-check leaf takes y1, which is y0 after its own rotation. The CRC6 and
CRC11 registers shift in every information bit in decoding order and pass at
zero. A DCI path starts from the initial syndrome, XORs the column of every
bit decided as 1 and passes at {8'h00, RNTI}.

At a fork step every survivor takes the parity and CRC registers of its
parent before its own bit is applied. For a RATE1 or SPC node the registers
are only permuted at the fork steps. The first DOP_UBIT stores the node's
decisions as partial sums, and every DOP_UBIT then forms u = x G of the
decisions, rotates the parity register by one and, for an information leaf,
applies u bit j to the parity and CRC registers.

6.2 Path bits
-------------

At L = 1 the information bit k is written at bit k of the bank, or for DCI at
the source index the interleaver table gives for k, so the first A bits of
the bank are the payload in original order. The bank is 1,024 bits, below the
4,096-bit limit of the RAM rule, so the wrapper builds it from flip-flops.

For L > 1 no bank is written while decoding. Each fork step and each
information DOP_UBIT writes one entry of the fork log (2N entries of
UIDX_W + MAX_L * (SLOT_W + 1) + 1 bits, through the RAM wrapper), listed
below.

=============== ========================== ====================================
Field           Bits                       Content
=============== ========================== ====================================
address         UIDX_W                     bit address of the information bit
parent          MAX_L * SLOT_W             parent slot of every survivor, or
                                           the slot itself for a DOP_UBIT
bit             MAX_L                      bit value of every slot
has bit         1                          clear for the fork steps of RATE1 and
                                           SPC nodes, which decide no bit alone
=============== ========================== ====================================

After the final choice the log is read backwards from the last entry, one
entry a cycle. The winner's slot selects its bit, which is written into the
bank at the entry's address when the entry has a bit, and its parent becomes
the slot for the next entry. The payload is then read from the bank as at
L = 1.

6.3 Final choice and report
---------------------------

DOP_END starts a scan of one slot a cycle over the live slots. The winner is
the passing slot with the smallest metric, the lowest slot on a tie, or the
slot with the smallest metric when none passes. For L > 1 the traceback
follows. The payload is written as ceil(A/128) beats from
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
mrn_dec_op_if   fork_step      mrn_sc       the NODE operation is a fork step
mrn_dec_op_if   ps_ptr, metric mrn_list     partial-sum pointers and path metrics
mrn_dec_op_if   live           mrn_list     slots that hold a path
mrn_dec_op_if   fork_valid,    mrn_list     one fork step done, parent slot and
                fork_parent,                bit value of every survivor
                fork_bit
mrn_dec_op_if   spec_beta      mrn_list     RATE1 or SPC node decisions per slot
mrn_dec_op_if   abort_q        mrn_sc       abort broadcast of the scheduler, for
                                            ``mrn_sel`` after DOP_END
mrn_dec_llr_if  pen_valid, pen mrn_sc       penalty of each NODE chunk per path
mrn_dec_llr_if  pen_zero,      mrn_sc       penalties of the two candidates of a
                pen_one                     fork step
mrn_dec_llr_if  spec_valid,    mrn_sc       hard decisions, parity, least reliable
                spec_hd, ...                positions and magnitudes per path
mrn_dec_llr_if  llr_ptr        mrn_list     LLR bank pointer per path and stage
mrn_dec_bit_if  dec_valid,     mrn_sc       decision of each node per path
                dec_bit
mrn_dec_bit_if  psum, pc_bit   mrn_sel      G partial sums at t+2, next parity-check
                                            bit
=============== ============== ============ =========================================

8. Assertions
=============

The bound checkers cover a held operation staying stable, exactly one
decision per NODE operation and no operation while one is awaited, no input
write into the running buffer, exactly one release per job taken, a take
only after the previous release, a recall only with a release, a recall of
an idle engine only while offline, a release of the other buffer while busy
only as the recall of a complete buffer whose queue is aborting, no recall of
a running decode, ``busy`` only with a job taken, one report per job, stable
write requests, data and reports while held, data beats only inside a request
with the last flag on the last beat, contiguous strobes, the report after the
write response, pointers inside the list, slot 0 pointing at its own banks
with one path, and path metrics that never decrease on a penalty. For list
decoding they also cover a live set that is a prefix of the list size, fork
steps only while one is awaited, and survivors in ascending metric order.

9. Occupancy
============

The unit testbench measures the cycle count of DEC_UCI with A = 117 and
E = 1,024 (N = 1,024, K = 128) with the model's construction at L = 1 and at
the build's largest list size. The count includes the traceback and the
payload write under the testbench's random backpressure, so it moves by a
few cycles from seed to seed and with the channel noise. The ranges below
cover the five runs of ``make test-unit-engine`` (seeds 1, 2 and 4 and the
Verilator run with seed 5 on the large build, seed 3 on the small one),
against the specification's limit of 2,400 cycles at L = 8. The top-level
test ``occupancy`` of ``make test-top`` (seed 1, simulator) measured at most
1,642 cycles at L = 8 on the large build and 1,714 at L = 4 on the small one.

======= ===== ============= =============
Build   P     L = 1         L = MAX_L
======= ===== ============= =============
large   32    1,843-1,847   1,635-1,641
small   16    2,017         1,710
======= ===== ============= =============

The small build's list job takes 18 cycles more in the unit run than before
the search gained its third register (section 4.2), because every Rate-1 and
single-parity-check node waits one cycle longer for its positions. The
figures of the large build and of L = 1 did not change.

A list job takes fewer cycles than L = 1 because its node map also holds
Rate-1 and single-parity-check nodes, which replace whole subtrees of F, G
and leaf operations.

10. Points the specification leaves open
========================================

The interface specification does not settle the points below, and the
engine resolves them as stated.

* A candidate's metric saturates at 65,535 before the candidates are
  ordered, so saturated candidates tie and fall back on (parent slot, bit
  value), as in the model.
* A node map that marks a Rate-1 or single-parity-check node of more than P
  leaves, or marks one for an L = 1 job, is not produced by construction. The
  engine descends such a node with F and G operations and leaves, which
  decodes correctly but does not give the fast-node metrics.
* The cycle count of a list job includes the final choice, the traceback and
  the payload write, because the engine is not free for the next job before
  they end.
* A complete buffer of an aborting queue that an idle engine takes is
  reported ABORTED, not recalled, also while the engine is offline, because
  every unit reports the jobs of an aborted queue that it holds.
* A job that is dropped by an abort reports metric 0 and the cycles counted
  up to the drop.

11. Timing and area
===================

11.1 Timing
-----------

Each engine unit was synthesized alone with ``make synth-unit
SYNTH_UNITS="mrn_sc mrn_list mrn_sel" SYNTH_BUILDS="large small"
SYNTH_THREADS=2`` at the slow corner, with the port delays of the top level
on its own ports and slack timed on the netlist. The units take every size
from the configuration package, so each is built as ``mrn_top`` builds it.
Every unit meets 12.5 ns on both builds, as listed below.

=========== ====== ======== ====================================================
Unit        Build  WNS, ns  Worst path
=========== ====== ======== ====================================================
mrn_sc      large  0.608    ``bits.psum`` into a half-bank of slot 3
mrn_sc      small  1.897    ``s2_a_q`` into a half-bank of slot 2
mrn_list    large  2.339    ``step_q`` to ``cand_key_q``
mrn_list    small  3.454    ``step_q`` to ``cand_key_q``
mrn_sel     large  1.574    ``op.stage`` to the left-child partial sums
mrn_sel     small  1.725    ``op.stage`` to the left-child partial sums
=========== ====== ======== ====================================================

The runs before and after the changes of this revision are compared in the
synthesis notes (maroon-scl synthesis, section 7). The rows of ``mrn_sel``
come from later runs, after the registration of the search rounds given
above and the two changes below. Both rows of ``mrn_sc`` are runs of
``make synth-unit SYNTH_UNITS=mrn_sc`` after the first search round was
registered alone, with four synthesis threads.
The cycle count of
``mrn_sel`` is cleared through the whole idle state, because its clear on
the start operation put the stream handshake ahead of its adder and missed
the clock on both builds. Its upper 16 bits step on a registered flag that
the lower 16 bits are all ones, so no carry runs through all 32 bits in one
cycle. The traceback writes the bit bank one cycle after the fork log read,
which keeps the bank's write decode off the macro's read data. The last
write lands in the cycle in which the traceback ends, ahead of the first
bank read of the payload write. A fork log read that returns after an abort
is not written, so the bank is never written after the job's report.

11.2 Area
---------

The channel LLRs of one input buffer (1,024 values of 6 bits, 6,144 bits)
are kept in two flip-flop banks of 3,072 bits, because the root of the tree
reads one group from each in the same cycle and the macros of the kit give
one read a cycle. The two forms were measured by the synthesis script of
``make synth`` on a top level that held only the array, through the RAM
wrapper and with the large build's width, as listed below.

================================== ========== ========================== ==============
Form                               Reads a    Cells                      Area, um^2
                                   cycle
================================== ========== ========================== ==============
two banks of 16 x 192, flip-flops  2          30,076 (6,528 flip-flops)  565,915
one array of 32 x 192, macros      1          six 2P 256x32 macros       577,672
================================== ========== ========================== ==============

The macro form is larger even with one read a cycle, and it would need a
second copy for the two reads of the root, so the banks stay in flip-flops.

One ``mrn_sc`` holds 117,003 flip-flops on the large build and 72,013 on the small
one. Of these, 65,536 and 32,768 are the LLR half-banks, and 35,328 are the
two input buffers with their tables on both builds. The synthesis notes
(maroon-scl synthesis, section 7) give the flip-flops by function.
The path bit memory is one bank of 1,024 bits per engine (section 6.2), below
the limit, so it needs no macro.

11.3 Limitations
----------------

The fork log takes 2N entries of 43 bits on the large build, which is sized
for the worst case of one fork step per information bit plus up to L - 1
steps per special node. The partial-sum registers are flip-flops outside the
RAM wrapper because a store writes up to 512 bits at once. The u bit of a
DOP_UBIT passes the x G transform and the CRC update in one cycle, which
meets timing on both builds with ``mrn_sel`` synthesized alone.
