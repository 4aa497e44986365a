======================================
mrn_sched microarchitecture
======================================

1. Design
=========

``mrn_sched`` fetches descriptors for every queue, captures each job's context
and generation, checks the descriptor, holds the job in the job table until it
is dispatched and has retired, and hands one completion record a job to
``mrn_cpl``. The descriptors that an abort reads for their tags go into a tag
buffer instead of the job table. It is built from five blocks below a thin
top level.

=================== ==========================================================
Module              Contents
=================== ==========================================================
mrn_sched_arb       Fetch arbiter: priority levels, round robin, age promotion
mrn_sched_fetch     Request register, reads in flight, capture, checks
mrn_sched_table     Job entries, snapshot store, waiting order, dispatch,
                    engine buffer reservations, recall, report merge,
                    combining locks, abort marks
mrn_sched_tag       Tag buffer of the abort's descriptor reads: shares, entries,
                    hand-off reads, contents-valid clears
mrn_sched_retire    Per-queue record order, send order, pick and record
                    registers, write results
mrn_sched           Queue state (SQ_CONS, pause, abort), eligibility, rule 8
                    log entries, wiring
=================== ==========================================================

The top level, the tag buffer and the retire point keep part of their logic
in the child modules below, one file each.

====================== ================ =============================================
Module                 Instance         Contents
====================== ================ =============================================
mrn_sched_ring         u_ring           Registered SQ_PROD compares, last-slot flag
                                        and descriptor address of each queue
mrn_sched_queue        u_queue          SQ_CONS, tag base and hold, pause, abort and
                                        stopped completion stream of each queue
mrn_sched_log          u_log            Rule 8 error log entry
mrn_sched_tag_share    u_tag.u_share    Abort order, share assignment, share
                                        pointers and room, hand-off pointer
mrn_sched_retire_order u_retire.u_order Allocation register, per-queue lists, write
                                        results
mrn_sched_retire_offer u_retire.u_offer Offers of each queue and share, candidate and
                                        chain registers
====================== ================ =============================================

``mrn_sched_tag`` itself holds the entries, the clear marks, the combining
fields and the record of a hand-off, and ``mrn_sched_retire`` the round
robin, the pick and the record register.

2. Ports
========

The ports are the interfaces that ``mrn_top`` connects.

=========== ======================= ==========================================
Port        Modport                 Use
=========== ======================= ==========================================
qctl        mrn_qctl_if.sched       Rings, arbitration view, capture, commands,
                                    queue status
desc_rd     mrn_rd_if.client        Descriptor reads, 32 bytes each
job         mrn_job_if.src          Dispatch to mrn_cons
eng[e]      mrn_eng_if.sched        Input buffer release and recall, busy,
                                    offline
rpt_enc     mrn_rpt_if.dst          Encoder report
rpt_rrec    mrn_rpt_if.dst          Rate-recovery report of combining jobs
rpt_eng[e]  mrn_rpt_if.dst          Engine report of every dispatched decode
cpl         mrn_cpl_if.src          Completion records and their write results
ctl         mrn_ctl_if.src          Abort broadcast
lock        mrn_lock_if.sched       Combining lock acquire, release and
                                    abort invalidate
err         mrn_err_if.src          Error log pushes
=========== ======================= ==========================================

Every report port and the descriptor data port are ready in every cycle out of
reset and not ready in reset.

The module has no parameters. Its sizes come from the configuration package.

3. Fetch
========

3.1 Eligibility
---------------

A queue is waiting when RING_SIZE is not 0, the queue is not paused,
SQ_PROD differs from SQ_CONS, fewer than two of its jobs are fetched and
not yet dispatched, and its oldest waiting job is not waiting for a combining
lock. A waiting queue is eligible when its class has room, a
job-table entry is free and the read tracker has room. The class room limits
are given below, counted over jobs fetched and not yet dispatched.

============ ==============================================
Class        Room while
============ ==============================================
decode       jobs < 2 x online engines
encode       jobs < 2
============ ==============================================

The arbiter's grant is registered (3.2), and every count above is updated
from that register in the cycle after the pick, the grant cycle. A pick in
the grant cycle is possible only while the grant keeps a group of tag reads
open (3.3), so only the states that a group uses count the grant for that
pick: the descriptors left (a second one is needed, ``has_two_q``), the read
tracker and the room of the tag buffer's share (5.7). A job-table grant is
never followed by a pick in its own cycle, so the waiting counts, the class
counts and the free entries take it before the next pick, and picks in
consecutive cycles never overfill a queue, a class, the table, the tracker
or a share.

The class of a fetch is the queue's ``q_is_decode`` at the pick, registered
with the grant, and it is kept for the count until the job leaves the
waiting list, even when the captured context names the other class. A
dispatched job leaves the counts when it is presented, one cycle after its
choice, a job that fails its checks one cycle after its capture, and the
lock wait of a queue reaches the fetch one cycle after it arises. These
delays keep the entry states, the dispatch choice and the descriptor checks
off the path into the arbiter. The late lock wait can let one more
descriptor of that queue in, within its two-job limit.

An aborting queue has a tag read to issue (``abort_read``) while SQ_PROD
differs from SQ_CONS, its completion stream is neither stopped nor waiting
for write results after a stop (``tag_hold_q``), its share of the tag buffer
has a free entry and the read tracker has room. A tag read takes no job-table
entry, and class room and the two-job limit do not apply.

While any queue has a tag read to issue, no other queue is eligible
(``abort_hold_q``), promoted queues included (review cases V1 and T2). The
hold is the OR of the queues' tag-read states registered once, so it starts
and ends one cycle late and the reduction stays off the pick path. A job
picked in the last cycle before the hold steps its SQ_CONS two cycles after
that pick. A queue whose share is full, because its oldest job is still in
a unit, does not hold the others. A stopped completion stream ends the hold,
so an abort of a queue whose stream is stopped holds no other queue (review
cases S3 and T1).

The decode room is formed for every possible count of online engines from
the waiting count alone, and ``eng_offline`` only selects one of them.

The compare of SQ_PROD with SQ_CONS and the test of RING_SIZE are
registered (``has_desc_q``, ``has_two_q``, ``ring_on_q``), so the register
block's outputs stay off the pick path. The compares are formed with SQ_CONS
after the grant of the same cycle, so a doorbell is seen one cycle after it
is written and a pick is never repeated on a stale compare. SQ_PROD only
moves forward outside a ring clear, and a ring clear forces the compares to
0, so a registered compare can miss a new descriptor for one cycle but never
shows one that is not there. The end of an abort still compares the live
values.

3.2 Arbitration
---------------

The highest priority level with an eligible queue wins, round robin inside
the level (one pointer a level, moved past the winner). Each queue has a
16-bit saturating age counter that counts every cycle the queue is waiting
and not served, and clears when it is served or stops waiting. A queue whose
age exceeds AGE_LIMIT (not 0) is promoted until it is served or stops
waiting, and promoted eligible queues go ahead of every level in the order
they were promoted, lower index first on the same cycle. Class room does not
stop the age counter, so a low-priority queue that keeps losing the room to
higher priorities is still promoted. The tag reads of an aborting queue go
ahead of promoted queues (3.1), which keep their promotion and count on.

The searches are trees. The oldest promoted queue is the one promoted
eligible queue with no older one, found for every queue in parallel. Every
level forms its own round robin in parallel with the others, taking the
lowest set bit of the level's queues at or above its pointer, else of all of
them, each by a prefix OR in log2(NQ) levels. The top level is found as a
one-hot vector and selects one of the four results by AND-OR.

The pick ends at the grant register, which holds the one-hot grant, its
index, its class, its level and whether it was promoted. A queue counts as
served, and the round-robin pointer of its level moves, from that register
in the next cycle (the grant cycle). Every other state that a pick moves is
updated in the grant cycle as well: SQ_CONS, the descriptor address, the
request register, the read tracker, the job-table entry and the waiting
counts, and the tag buffer's allocation. The facts that these need (index,
address, last slot of the ring) are formed per queue from registers and
selected from the registered one-hot grant by AND-OR. A tag grant is told by
the hold register of the pick cycle (``pick_abort_q``), because no other
queue is picked while the hold is up. A queue is not kept from promotion by
a grant in the same cycle (the age block clears it instead), so the
promotion order is off the grant path.

The table below lists the grant register.

=================== ========================================================
Register            Contents
=================== ========================================================
grant_valid_q       A pick was made in the cycle before
grant_oh_q          One-hot queue of the pick
grant_queue_q       Index of that queue
grant_class_q       ``q_is_decode`` of that queue at the pick
grant_level_q       Priority level of the pick
grant_promoted_q    The pick was a promoted queue
pick_abort_q        ``abort_hold_q`` at the pick, a tag read
=================== ========================================================

3.3 Reads and capture
---------------------

In the grant cycle the winner is loaded into the request register with its
descriptor address (SQ_BASE + 32 x (index mod S)), SQ_CONS advances and a
job-table entry is taken. The request is raised in the next cycle. Each
queue holds the address of its next descriptor in a register, stepped by its
grant and rebuilt from SQ_BASE and SQ_CONS in every other cycle, so the grant
only selects it. The job table chooses the free entry for the next
allocation one cycle ahead, from the entries that are free after the current
cycle. A FIFO of 16 entries keeps
queue, index, entry and address of every descriptor not yet returned. The
grant is written into it as it loads the request register, so it is in the
FIFO before any beat of that read, and the read tracker's room counts the
grant of the cycle.

The arbiter picks only when the request register will be free in the grant
cycle, whatever the read channel does meanwhile. That is the case in a cycle
whose grant leaves a group open, and in a cycle with no grant and no group to
close in which the register is empty or its request is accepted. Reads
outside a group are therefore picked at most every other cycle, far above
the rate that the class and queue limits allow.

A grant of an aborting queue opens a group instead of issuing the read.
While a grant leaves the group open only that queue is eligible, and each
further grant of it adds one descriptor, so the picks of a group follow back
to back. The group is issued as one read of 32 bytes a descriptor when the
queue is not granted in a cycle, when it holds four descriptors, or when its
last descriptor sits in the last slot of the ring. A group therefore holds
the queue's next free slots in one burst and never wraps. A tag grant
carries its share in place of a job-table entry, with a flag, through the
FIFO and the capture stages, and its capture goes to the tag buffer.

Every descriptor is two beats, also inside a group, so a beat parity marks
its second beat. The first beat is held in a register. In the cycle of the
second beat ``cap_valid`` is raised with the queue at the head of the FIFO.
The register block returns the context, generation and double-error flag
two cycles later, and the descriptor waits for them in two capture stages,
so every job reaches the job table or the tag buffer two cycles after its
last beat. A capture is never delayed further.

4. Descriptor checks
====================

The checks of rules 1 to 6 are made on the second beat and the captured
context. A read with ``dat_err`` on either beat gives AXI_ERR with TAG 0, and
the descriptor is not checked. The error flag is kept per descriptor and
cleared at each descriptor's second beat, so in a grouped tag read only the
descriptor that an errored beat carried gets TAG 0, and the others keep
their tags (review case V8). The results are given below.

============================== ============ ============= ==============
Case                           Status       Log code      Queue
============================== ============ ============= ==============
queue aborting                 ABORTED      none          unchanged
dat_err on a beat              AXI_ERR      none here     unchanged
rule 3 (context double error)  BAD_DESC     ECC_DOUBLE    paused
rules 1, 2, 4, 5 or 6          BAD_DESC     BAD_DESC      unchanged
rule 8 (lock answer, 5.5)      BAD_DESC     BAD_DESC      unchanged
============================== ============ ============= ==============

The rows are in order of precedence. A read of an aborting queue is not
checked, and its TAG is still 0 after a read error.

A log entry carries the queue, the descriptor TAG as its information and the
descriptor address, and is pushed one cycle after the capture. A combining
job is a decode job whose captured context has COMB_EN set.

A rule 8 refusal is logged as well, with the address rebuilt from SQ_BASE and
the entry's index. The entry is formed every cycle in two register stages
from the entry in the acquire pipeline, which is fixed two cycles before its
answer, and taken at the refusal. It is held in a register for the cycles in
which the fetch logs an entry. A refusal comes at most every three cycles and a fetch
entry at most every two, so the register is free again before the next
refusal.

5. Job table
============

``mrn_sched_table`` is a thin top level over the five modules below, which
hold all of the job table's registers. It connects them, forms the retire
point's view of each entry and gathers their copy disagreements. The entry
states and the status precedence are declared in ``mrn_sched_table_pkg``.

========================= ====================================================
Module                    Contents
========================= ====================================================
mrn_sched_table_entry     Entry states, free entry choice, abort drop,
                          allocation order
mrn_sched_table_field     Fields written at allocation, capture and report,
                          status, same-queue matrix
mrn_sched_table_lock      Lock acquire pipeline and parameter RAM, release
                          and invalidate at the record hand-off, lock flags
mrn_sched_table_dispatch  Dispatch choice, snapshot store, job register,
                          engine buffer reservations and entries, waiting
                          counts
mrn_sched_table_report    Report merge, recall, early record, owed engine
                          reports
========================= ====================================================

The scheduler testbench reads ``state_q``, ``queue_q``, ``ring_idx_q``,
``op_dec_q``, ``resv_q``, ``dec_pend_q``, ``enc_pend_q`` and ``early``
through the instance ``u_table``, so these stay wires of the top level. The
checker of the waiting counts is bound to ``mrn_sched_table_dispatch``.

5.1 Entries
-----------

Each of the JOB_ENTRIES entries moves through the states below.

======= ==========================================================
State   Meaning
======= ==========================================================
FREE    Unused
FETCH   Read issued, descriptor not yet captured
WAIT    Captured and checked, waiting for dispatch
RUN     Dispatched, waiting for its reports
DONE    Status final, waiting for its turn at the retire point
SENT    Record handed to mrn_cpl, waiting for the write result
OWED    Record written, engine report of an early record still owed
======= ==========================================================

The full ``job_t`` snapshot is written into a one-read one-write RAM at
capture and read once at dispatch. The fields the record needs (queue, index,
tag, generation, interrupt group, status, metric, cycles) sit in flip-flops.

5.2 Dispatch
------------

An allocation matrix records, for every entry, which entries were taken
before it, and a same-queue matrix is written at allocation. A waiting entry
is a candidate when no older waiting entry of its queue exists, it is not
aborted, a combining job holds its lock and, for a decode job, an online
engine has a free input buffer. The oldest candidate is
dispatched. Its snapshot is read from the RAM and presented on ``job`` in the
next cycle, held until ``job.ready``. The next choice is made in the
handshake cycle, so one job a cycle can be dispatched.

A decode job takes an online engine with both buffers free, else one with a
single free buffer, the lower index on a tie, and the lower free buffer. The
reservation is set at the choice and cleared by ``rel_valid`` and
``rel_buf`` of that engine. The entry that holds each buffer is kept per
engine and buffer, so that a release names its job.

The choice reads ``eng_offline`` as mrn_csr holds it. A job chosen in the
cycle an engine goes offline goes to that engine and is recalled there. No
check in the scheduler stops it, because the engine recalls every job whose
buffer completes while it is offline.

5.3 Recall
----------

An engine recalls a job in two cases. While offline it recalls a complete
buffer that it would otherwise start. While it works on the job of one buffer,
online or offline, it drops the job in the other buffer once that buffer is
complete and the job's queue is aborting (engine microarchitecture, section
2.3). Both are a ``rel_valid`` with ``rel_recall``, and the engine does not
report the job.

A recall clears both report flags of the job in that buffer and returns it to
WAIT when its status is still OK. The entry keeps its allocation age,
snapshot, generation and combining lock, so it is placed among the waiting
jobs by fetch order and is the head of its queue again. The recalled job
counts again in its queue's waiting count and in
the class count it was fetched under, so fetch eligibility sees it. Up to
one recall per engine is taken in a cycle.

A job whose status is no longer OK at the recall is not run again. That is
a combining job whose rate-recovery report was an error (a failed write-back,
review case V3), or a job of a queue aborted before the recall. It moves to
DONE with its status, is not counted as waiting, and releases its lock at
its record with no flip (``recall_end``). Every drop ends its job in this
way with ABORTED, because the abort command marks the queue's jobs in the
cycle in which ``ctl.abort_q`` rises and the engine's release follows its
decision by a cycle. An abort command in the recall cycle itself finds the
job's status still OK, so the recall returns it to WAIT, the abort mark
of the same cycle makes it ABORTED (the mark is the last write to the
status), and the abort drop moves it to DONE: the abort wins (review case
V7, assertions ``a_abort_recall_no_dispatch`` and ``a_abort_recall_status``).

Rate recovery reports a combining job before it completes the engine's input
buffer, so the report of the recalled run has always arrived when an offline
engine recalls the job (``a_recall_reports``). No report of the old run can
reach the job after it waits again, and the next run needs both reports anew,
so the status of a job that waits again is OK. A dropped job is owed nothing
after its release either, because its engine does not report it and a
combining job that construction refused has no rate-recovery report to come.
A drop of a job whose early record has left (5.6)
clears its owed engine report, so the entry is freed at its write result, or
at once when it already waits in OWED.

An acquire that started before an older job of the same queue was recalled
completes, so the younger job may hold its lock while it waits behind the
recalled one. Both hold their own buffers, so this costs no progress.

5.4 Reports
-----------

A dispatched job needs the report of its engine (decode) or of the encoder
(encode), and a combining job also needs the report of rate recovery. Rate
recovery reports a job before the job's engine input buffer is complete, so
its report always comes ahead of the engine's. A decode job that
construction rejects under rule 7 of the interface specification is not
forwarded to rate recovery and gets no report from it, and its engine
reports it BAD_DESC from the header alone, also while offline. The status
is merged with the precedence ABORTED > BAD_DESC > AXI_ERR > CRC_FAIL > OK,
and metric and cycles are taken from the engine or encoder report. An entry
leaves RUN for DONE in the cycle of its engine or encoder report, which
ends the wait for the rate-recovery report as well. It leaves RUN otherwise
only at a recall (5.3) or an early record (5.6). A combining job that construction
rejected therefore retires BAD_DESC (or ABORTED) and releases its lock with
no flip at its record, as any job that ends otherwise, and a COMB_FIRST one
leaves its buffer invalid.

5.5 Combining locks
-------------------

The oldest waiting entry that is the head of its queue, is a combining job,
holds no lock and is not aborted asks for the lock of its COMB_BUF. The acquire takes three cycles: the job's (OP, A, E) is read from a
small parameter RAM written at capture, ``acq_valid`` is raised for one
cycle, and the answer is taken in the next. The entry's COMB_BUF and
COMB_FIRST are registered in the read cycle beside the parameters, so the
whole request leaves the scheduler from registers. Only one acquire is in
that pipeline at a time. The answers are handled as below.

============= ================================================================
Answer        Action
============= ================================================================
granted       The entry holds the lock and becomes a dispatch candidate
refused       Nothing, the entry is asked for again
acq_bad       The entry leaves the waiting list with BAD_DESC, and releases
              nothing at retirement
============= ================================================================

The lock is released in the cycle the record is loaded into the record
register, as the table below gives.

=========== ===================================================================
Signal      Value
=========== ===================================================================
rel_flip    Status OK or CRC_FAIL
rel_last    COMB_LAST
rel_first   COMB_FIRST
=========== ===================================================================

``rel_valid_after`` is combinational in that cycle and goes into the record
as COMB_VALID. The entry keeps it, so that a record sent again after a failed
write carries the same value and releases nothing. A job refused with
``acq_bad`` found its buffer valid, so its record has COMB_VALID 1.

An aborted COMB_FIRST job that holds no lock raises ``inv_valid`` with its
buffer at its first record hand-off, when COMB_BUF is below the build's
buffer count. A tag read is not checked against rule 6, so its COMB_BUF may
name no buffer of the build; such a job raises nothing and its record has
COMB_VALID 0, as has every job whose COMB_BUF is outside the build (a flag
kept per entry from the capture, review case V4). The lock table clears contents-valid at
once when the buffer has no owner and is not granted in that cycle, and
otherwise marks the buffer. The owner's release then leaves contents-valid
clear and answers ``rel_valid_after`` 0. The job's own record has
COMB_VALID 0.

5.6 Abort
---------

CMD abort sets the queue's aborting state and pauses it. In the command
cycle every entry of the queue whose record has not been handed off gets
ABORTED as its status, which no later capture or report overrides. An
aborted waiting entry is not dispatched and is moved to DONE, one a cycle.
An entry with an acquire in the pipeline waits for its answer first, and a
lock it was granted is released at its record with no flip. Aborted jobs
already dispatched retire when their units report, except the early record
below.

An aborted decode job in RUN that has left the job register, whose
rate-recovery report has arrived (or that is not combining) and whose engine
input buffer is not yet released will not be decoded. Its engine drops it
while decoding the other buffer (5.3) or skips it when idle, with no payload
write either way. A job still in the job register does not qualify, because
rate recovery can hold it there for longer than a record write takes, and it
would then be handed over after its record. Such an entry moves to DONE at
once with its engine report owed (``owe_q``), so its record does not wait for
the rest of the job's input to reach the buffer or for the release. Its
record is ABORTED with a cycle count of 0, its lock is released with no flip
at the record as usual (rate recovery is done with the buffer), and after the
write result the entry waits in OWED until the engine report or a recall, and
is only then freed. Neither changes the
entry after it left RUN. The queue's ``q_idle`` and ``q_paused`` stay clear
and its abort does not end while it has an owed entry (``owed_o``), so the
engine still sees the queue aborting when it drops or skips the job. An owed
entry counts for ``eng_idle``.

A job that its engine is already decoding does not get the early record,
because the engine stops it at the next operation boundary, reports the
cycles it ran (which STAT_BUSY counts) and may still have a payload write in
the selection unit. The engine takes its buffers in hand-off order, so the
table keeps the older held buffer of each engine (``first_buf_q``, set at a
dispatch to an engine with no buffer reserved and flipped at every release).
While the engine's ``busy`` is high, the entry of that buffer is excluded.
The engine sees ``ctl.abort_q`` in the same cycle as the table sees the
status, so a job taken before the abort cycle is busy by then, and a job
taken in it or later is skipped. The job behind it still gets the early
record, and the engine drops it.

While the queue is aborting, its remaining descriptors are read for their
tags into its share of the tag buffer (5.7), and each read's capture goes
there instead of into the job table. A read that was issued into the table
before the command still captures into its entry, gets ABORTED and goes to
DONE. The aborting state ends when SQ_CONS equals SQ_PROD, no job of the
queue is in the table, no engine report is owed and every tag job has its
record written (``tag_idle``). ``ctl.abort_q`` and ``q_aborting`` show it.
A resume during the abort clears a stopped completion stream but not the
pause. The register block refuses a doorbell while the queue is aborting, so
SQ_PROD stays fixed from the command on.

The settle time is set by the oldest job of the queue, which is still in a
unit, and by the descriptor read rate. The descriptor read client of
``mrn_dma`` keeps 31 beats of buffer, so about four reads of four
descriptors are in flight at 100-cycle latency, about 14 descriptors a
round of 120 cycles. One aborting queue reads its 64 descriptors in about
five rounds while its oldest job drains, and four queues aborted together
share the rounds, about 18 of them. With the earlier buffer of 8 beats one
read of four descriptors was in flight, and four full-ring aborts settled
after about 7,200 cycles on the small build.

The settle times below were measured on seed 1 with 100-cycle memory
latency and random backpressure, each from the make target
``build/tb/<build>/sim/<test>.res``, in the simulator with the grant
register and the share order of the abort writes. ``abort`` has no other
traffic, ``abort_contend`` keeps every other queue loaded, ``abort_hold`` is
review case W1 (a decode queue whose jobs hold job-table entries for a whole
decode), ``abort_four`` aborts four queues with full rings by consecutive
writes and gives the worst of the four, each from its own write, and
``abort_all`` aborts every queue of the build at once, which has no limit.
The Verilator runs were not made again for these changes.

============ ========== ======= ============= ========== ========== =========
Build        Simulator  abort   abort_contend abort_hold abort_four abort_all
============ ========== ======= ============= ========== ========== =========
Large        simulator  733     859           899        2,648      9,875
Small        simulator  714     851           840        2,639      2,585
============ ========== ======= ============= ========== ========== =========

The ``abort_hold`` column comes from a later run, after the test was made to
pause the other decode queues until queue 1 holds six fetched decodes on the
large build and four on the small build. Every figure but the last column is
within the 3,000-cycle limit. All
sixteen queues of the large build aborted at once settle after about 9,800 to 9,900
cycles, because four shares serve sixteen queues and each queue keeps its
share until its reads are done.

5.7 Tag buffer
--------------

``mrn_sched_tag`` holds 64 entries in four shares of 16 (two shares of four
in the two-queue proof configuration). An entry keeps the descriptor's tag,
ring index, generation, queue and interrupt group in a 1r1w RAM behind
``mrn_ram_1r1w``, and its COMB_FIRST, COMB_BUF, combining flag and
end-of-read flag in flip-flops. The combining flag is set for a decode of a
queue with COMB_EN whose COMB_BUF names a buffer of the build, and the fetch
clears COMB_FIRST and COMB_EN after a read error.

An aborting queue that wants to read and holds no share takes the lowest
free share, one assignment a cycle. Among several such queues the share goes
to the one whose abort was written first. An order matrix (``before_q``)
keeps, for each queue, the queues whose abort command came before its own.
Its row is written at the command that starts an abort, and its column is
cleared in every other row then, so the aborting queues are always in a total
order and exactly one asking queue has no earlier one. A command to a queue
that already aborts keeps its place, and so does a queue that gave up its
share after a failed record and asks again. Each share has five pointers,
listed below.

========== ==================================================================
Pointer    Moves at
========== ==================================================================
alloc_q    A tag grant of the owner (read issued)
fill_q     A capture into the share
whole_q    The capture of the last descriptor of a read, to ``fill_q``
rd_q       A pick of the share at the retire point
free_q     The hand-off of that pick, one cycle later
========== ==================================================================

The share's room is 16 entries less those between ``free_q`` and
``alloc_q``, registered with the allocation and hand-off of the same cycle,
so entries are free again at hand-off. It is registered per owner queue,
as room for one more entry (``room_q``) and for two (``room_two_q``). A pick
in the cycle of a grant to the same queue takes the second, so the
back-to-back picks of a group never take more entries than the share has.
A queue's room registers are cleared when its completion stream is stopped
and when its share is dropped or given up, and the room reported to the
fetch is taken from them alone, which keeps ``drop_q``, the owners and the
retire point's pick out of the fetch pick. A share with a grant in the cycle
is not given up then, because the read of that grant is still to come. The retire point sees
``whole_q -
rd_q`` (``share_avail``), so a read's records are offered only when the
whole read has arrived, and sees whether the entry at ``rd_q`` is the last
of its read (``share_joined``). A share is given up when it is empty and its
queue has no descriptor left to read.

When the owner's completion stream stops, the share is dropped, unless one
of its records is being picked or a read's records are still leaving. Its
entries that were not handed off are discarded, its reads still in flight
are discarded as they arrive (``fill_q`` moves, nothing is written), and the
share is free once every read has returned and its last pick has been
handed off. The queue's SQ_CONS is held at ``tag_base_q``, the oldest tag
job whose record has not completed, from the stop until the resume and the
write results of every record of the queue in flight (``tag_hold_q``). The
descriptors from there are read again into a new share, each capturing the
generation of its new read (review case T1).

At hand-off the entry's address is registered from the pick, the RAM is read
and the combining fields select ``inv_valid`` and ``rel_buf``. A COMB_FIRST
entry of a combining queue raises ``inv_valid`` with its buffer, which the
lock table applies at once or at the owner's release (review case T4). The
entry names its buffer on ``rel_buf`` without ``rel_valid``, so
``rel_valid_after`` gives the contents-valid of a buffer that the record
does not clear, and every aborted COMB_FIRST record has COMB_VALID 0.

The clear of an aborted COMB_FIRST descriptor is raised once for its abort.
Tag records of a queue are handed off in index order, and a failed record
sets the reads back to the first failed tag record, so a descriptor that is
read again lies below the index after the last tag record handed off. That
index is kept per queue (``mark_q``, valid from the first tag hand-off of
the abort), with one bit per index below it that says whether the
descriptor's clear has been raised (``raised_q``, 32 bits a queue, indexed
modulo 32). Both are written from the entry read in the cycle after each
hand-off, and the mark moves only forward. At a capture into a share, an
entry below the mark whose bit is set gets no clear flag, and its own
hand-off writes the bit set again, also when the new read had an error. A
descriptor whose earlier record raised no clear (a read error, or a context
without COMB_EN then) raises it when its new read calls for it, and an entry
dropped before its hand-off lies at or above the mark and raises it at its
first hand-off. The tag hold keeps every read again until the queue's
records in flight have their write results, so every hand-off before it is
in the mark and the bits by its capture. At most 32 records are in flight
(``a_flight_bound``), so the indexes from the oldest tag record without a
write result up to the mark never alias in the bits. The tag buffer's
checker asserts this span for every aborting queue with a valid mark
(``a_mark_span``): the mark less ``tag_base_q``, modulo the 7-bit ring
index, is at most 32. The mark stays valid after the abort ends, while the
base follows SQ_CONS past it, so queues that are not aborting are not
checked.


6. Retire point
===============

Every queue keeps its jobs in a linked list in index order (head, tail and a
next pointer per entry), and a send pointer to the oldest job whose record
has not been handed off. The allocation of the fetch grant is registered at
the input of the retire point and enters the lists a cycle later, when
SQ_CONS shows the job. A new
entry stays in FETCH for several cycles, so it is in its list before it can
be DONE. The job count that the queue status reads includes an allocation
still in that register.

Every queue's offer is kept in a register. A queue offers the job at its send
pointer when that job is DONE and the queue's completion stream is not
stopped. A queue that is picked offers the job after it in the next cycle,
read through the next pointer of the send entry, so the DONE jobs of a queue
are handed off one a cycle and reach ``mrn_cpl`` back to back. The oldest job
of a queue is offered only while no record of the queue is in flight, tag
records included.

A queue with no record left in the table to hand off offers the oldest
record of its share of the tag buffer instead, once that record's read has
fully arrived and the stream is not stopped. A queue's offer comes from the
table or from its share, never both, and a register per queue says which and
names the share. A share that is picked offers again in the next cycle while
it has whole records left. A picked record that is not the last of its read
locks the pick onto its share for the next cycle (``chain_q``), also past a
stop of the queue, so the records of one read are handed off in consecutive
cycles and no record of another queue comes between them. The chain is at
most four records long, so the round robin stays fair.

The pick is a one-hot round robin over the registered offers of the queues,
which starts at the queue above the last pick. The picked entry is
registered (``pick_valid_q``, ``pick_entry_q``, the share's entry address in
the tag buffer), and the hand-off follows in the next cycle: the job table
marks the entry sent and releases its combining lock, and the record
register takes the entry's record, or the tag buffer reads its entry. The record is offered to
``mrn_cpl`` from the cycle after the hand-off and held until ``cpl.ready``.
Its COMB_VALID is read from the job-table entry from that cycle on, because
the entry keeps the release's answer until it is freed, which comes only
after ``mrn_cpl`` has taken the record.
The hand-off is made when the record register is accepted or empty, and a
new pick whenever the picked entry is handed off or there is none, so a
queue's ready records still leave one a cycle. The split keeps the round
robin and the record read of the picked entry in separate cycles.
The next offer of every queue and every share is formed from registered
state for every outcome of the pick: no grant, or a grant of each queue,
which fires the one share that queue offered. The grant then selects among
these at the end, so the round robin and the offers are evaluated in
parallel. While ``chain_q`` is set, the chained queue is the only candidate
and is granted without the search, so ``chain_q`` only selects at the end of
the round robin, which keeps the loop through it within one clock cycle.

``mrn_cpl`` holds ``cpl.ready`` low in reset, so the ready carries the reset
into the hand-off. The record register has no reset, because ``rec_valid_q``
alone says whether it holds a record, and neither the ready nor the lock
table's answer reaches its data. For the same reason the buffer named on
``rel_buf`` and ``inv_buf`` is taken from the tag buffer or from the job
table by the registered pick, not by the hand-off. The buffer matters only in
a cycle with a release, an invalidate or a tag hand-off, and in each of these
the pick selects the same source as the hand-off.

The registers of the retire point are listed below.

================== ==============================================================
Register           Contents
================== ==============================================================
alloc_q            Allocation of the fetch pick (valid, queue, entry)
head_q, tail_q     First and last job of each queue
send_q             Next job of each queue to hand off
next_q             Next job of the same queue, per entry
count_q            Jobs of each queue in the table
unsent_q           Jobs of each queue not yet handed off
flight_q           Records of each queue handed off and without a write result
cand_q             Offer of each queue
mask_q             Queues above the last pick
cand_share_q       The offer of each queue comes from its share, and which share
pick_valid_q       Picked entry waiting for its hand-off, table or tag buffer
chain_q            The next pick stays on the share of the last pick
rec_q              Record, job id and interrupt group offered to ``mrn_cpl``,
                   without reset
failed_q           A failed write of the queue since its last hand-off
done_ok_o          Write result without error, passed to the job table
done_err_o         Write result with error, passed to the job table
done_entry_o       Entry of the write result
================== ==============================================================

The record fields are given below.

=========== ===================================================================
Field       Value
=========== ===================================================================
TAG         Descriptor TAG, 0 after a failed read
STATUS      Merged status
COMB_VALID  ``rel_valid_after`` of the job's release, 1 after a rule 8 refusal,
            0 when it released nothing otherwise
Queue/index Queue and descriptor index
Generation  Captured GEN
Metric      Engine metric for a decode that ends OK or CRC_FAIL, else 0
Cycles      Cycles of the engine or encoder report, 0 for a job never dispatched
=========== ===================================================================

``cpl.irq_group`` carries the captured IRQ_GROUP. A tag record has status
ABORTED, metric and cycle count 0, and ``cpl.job_id`` with its top bit set
and the queue in place of an entry. ``cpl.joined`` is set on every tag
record but the last of its read, and mrn_cpl keeps a burst open while its
last record is joined. mrn_cpl answers a queue's records in the order it
accepted them. The retire point updates its lists in
the cycle of the answer, and the job table takes the answer a cycle later
from a register. On ``done`` without error the head moves on and the entry
is freed, so it can be allocated again two cycles after the answer.

On ``done_err`` the send pointer goes back to the head, the queue is paused
with CPL_STOPPED set, and the entry returns to DONE a cycle later. mrn_cpl
fails every later record of the queue until it accepts the failed record
again, so the records that were in flight behind it come back with
``done_err`` as well. Those rewind the send pointer again but stop nothing,
so a resume is not undone by them. After the resume the head is offered
again only once no record of the queue is in flight, the record register
included. Records picked before the failure reaches the retire point, and
the rest of a read whose records are leaving, still leave and fail in
mrn_cpl. A failed tag record stops the queue in the same way, and its
descriptors are read again (5.7). ``flight_q`` counts every record of the
queue handed off and without a write result, from the table or the tag
buffer, and a successful result of a tag record moves ``tag_base_q``.

7. Queue status
===============

The queue state outputs are given below.

============== ============================================================
Output         Value
============== ============================================================
sq_cons        Consumer index, cleared by ``ring_clear``
q_idle         No job of the queue in the table, no engine report owed and no
               tag job without its completed record
q_paused       Paused, not aborting, no job of the queue in the table or
               engine report owed, and no grant of the queue in the cycle
q_cpl_stopped  A record write failed and no resume has followed
q_aborting     Abort in progress (5.6)
eng_idle[e]    Engine not busy, neither of its buffers reserved and no engine
               report owed
eng_busy[e]    ``eng[e].busy``, the engine decodes
eng[e].offline ``qctl.eng_offline[e]``
============== ============================================================

ENG_STATUS reads ``eng_busy`` as DECODING and ``eng_offline`` and
``eng_idle`` as OFFLINE_IDLE. The reservations cover a job from its dispatch
to its buffer release or recall, and the owed report covers it until the
engine reports it after its payload write or releases it as a recall.
``eng_idle`` is therefore clear while a job dispatched to the engine is in construction, rate recovery, the
buffer or its payload write.

A pause is set by CMD pause, CMD abort, a capture with a context double error
and the first failed record write, and cleared by a resume outside an abort. A pause and a resume of one
queue in one cycle leave it paused. A pause does not stop a read that is
already in the request register, because SQ_CONS has moved for it.

8. Verification
===============

The bound checker ``mrn_sched_chk`` holds the concurrent assertions below.

=========================== =========================================================
Assertion                   Property
=========================== =========================================================
a_req_hold                  A read request holds address and length until accepted
a_req_len                   Every read asks for one to four descriptors
a_dat_ready                 Descriptor data is always accepted
a_capture_now               ``cap_valid`` equals the second beat of a descriptor
a_desc_whole                A read ends on the second beat of a descriptor
a_job_hold                  A dispatched job holds until accepted
a_cpl_hold                  A record holds until accepted
a_disp_online               A decode job goes to an engine online at its choice
a_disp_buffer_free          A decode job goes to a free input buffer
a_disp_once                 An entry is dispatched once until it retires
a_disp_window               A dispatched job lies between retired and issued indexes
a_disp_order                Jobs of one queue are dispatched in index order, a
                            recalled job excepted
a_rel_reserved              A buffer release matches a reservation
a_eng_report                An engine report names a job waiting for it
a_recall_offline            A recall comes from an offline engine, or is a drop
                            (its job's queue is aborting in that cycle or the
                            one before)
a_recall_reports            A recalled job still owes its engine report, and no
                            rate-recovery report unless the recall is a drop
a_recall_not_busy           A recall comes from an engine that is not decoding,
                            unless it is a drop
a_drop_behind               A decoding engine recalls only the buffer behind
                            its decode
a_enc_report                An encoder report names a job waiting for it
a_rrec_report               A rate-recovery report names a combining job waiting
a_rec_order                 Records of a queue come in index order, restarting at
                            a failed record
a_rec_accepted              A record belongs to an accepted job, except a record
                            of a read that a failure rewound
a_rec_once                  A record of the table is not handed off again while in
                            flight
a_rec_tag_queue             A tag record names its queue in its id and is ABORTED
a_joined_tag                Only a tag record is joined to the next
a_joined_next               The record after a joined one is the next index of
                            the same queue, from the tag buffer
a_joined_back_to_back       The record after a joined one is offered in the cycle
                            after the joined one is accepted
a_rec_resend_alone          A failed record is sent again only when no record of
                            its queue is in flight
a_rec_after_reports         A record waits for every report of its job, except an
                            ABORTED record, which may leave before the engine
                            report (early record, 5.6)
a_early_not_started         A record that leaves before the engine report
                            belongs to a job its engine never started to decode
a_done_sent                 A write result belongs to a record in flight
a_done_order                Write results come in acceptance order, with the id
                            of their record, and those of a queue in index order
a_flight_bound              At most 32 records are in flight
a_done_after_fail           Every result of a queue after a failure fails until
                            the failed record is sent again
a_commit_stall              A capture refused while another queue commits counts
                            at most 16 cycles in a row
a_abort_no_dispatch         No job of a queue that was aborting at the choice is
                            dispatched
a_abort_paused              A queue is paused when its abort ends
a_abort_recall_no_dispatch  A job recalled in the cycle of its queue's abort
                            command is not dispatched again
a_abort_recall_status       Such a job's record is ABORTED
a_acq_single                One acquire request at a time
a_rel_held                  A release names a buffer held by a grant
a_disp_locked               A combining job is dispatched only while it owns the
                            lock of its buffer
a_inv_not_rel               An abort invalidate and a release never share a cycle
a_rule8_log_free            A rule 8 entry never meets a full log register
=========================== =========================================================

The unit testbench in ``dv/unit/sched`` drives the block with a register
stand-in that commits contexts and injects double errors, a descriptor memory
with random latency, backpressure and read errors, stand-ins of the consumer,
engines, encoder, rate recovery and completion writer with random timing,
statuses and write errors, and firmware that submits within the ring rule,
pauses, resumes and takes engines offline. A reference model in the
testbench predicts every read address, capture, dispatched job and record,
and every error log entry, and checks the waiting-job limits per queue and
per class. Each run resets the block in mid-traffic and rings
a doorbell in the first cycle after reset. After the drain, each run aborts one
queue with a full 64-entry ring of combining decodes at priority 0 while
every other queue is committed to a higher priority and keeps its ring full
(review case V1). The testbench checks that no other queue's SQ_CONS moves
while the aborting queue has tag reads left, its completion stream runs, no
record of it has failed in this abort and its share has room (at most 12 tag
jobs read and not yet sent), from the third cycle of that state on, and that
the abort settles within 3,000 cycles. A failed tag record rewinds SQ_CONS:
the testbench follows the rewind, discards the reads of the queue in flight
and a group still in the request register, checks that SQ_CONS went back no
further than the oldest job without a completed record, and checks every
record of the reads again, with the generation of the new read. Records of a
rewound read that still leave after the failure are counted and not checked
for content. The round robin of record starts counts a queue as ready only
in cycles in which the retire point can pick, and the records of one read
may follow each other past a ready queue. On two seeds in three the
engines are taken offline once a job of the aborting queue waits in an input
buffer, and the abort command is driven in the cycle of that job's recall
(V7); a run without such a recall aborts after 3,000 cycles and says so. On
the third, other queues' decodes are long and the abort comes while a job of
the queue waits in an input buffer behind one with its rate recovery done,
so that its record leaves before the engine report, with a cycle count of 0
(early record, 5.6); the run prints how many records did. On seed 5, of
that third kind, the aborting queue decodes without combining and the abort
comes while one of its jobs waits in the job register, which the consumer
then leaves full for 300 to 500 cycles. That job must not be handed over
after its record (the dispatch check of the reference model, and
``a_own_dispatch``). On seed 4 the other queues' decodes are long as well,
the aborting queue runs at priority 3 so that its jobs reach the engines, and
the abort comes while an engine decodes one of them. The engine
stand-ins skip a job of an aborting queue at the take and stop a running
decode of one within 8 cycles, reporting ABORTED with the cycles it ran, and
the reference model fails a record with a cycle count of 0 ahead of the
engine report for a job that its engine started. A grouped tag
read gets an error on the beats of at most one of its descriptors, whose
record alone must have TAG 0 (V8). About one in seven descriptors of the
aborting queue is a COMB_FIRST decode whose COMB_BUF is above the build's
buffers on the small build, which must raise no invalidate and show
COMB_VALID 0 (V4). A recalled combining job whose rate-recovery report was
AXI_ERR must retire AXI_ERR without a second dispatch and release its lock
with no flip (V3). The run fails when no tag-read cycle was checked, when
no grouped read had a one-descriptor error, or, on the small build, when no
aborted COMB_FIRST record named a buffer outside the build (except on seed 5,
whose aborting queue does not combine).

The engine stand-ins take a job as complete in its input buffer after a
random delay, and a combining job not before rate recovery has reported it.
An offline engine recalls it, or in about one case in seven releases it as
failed before decoding, and ``busy`` is high only while a job decodes. The
job behind a running decode completes its buffer 3 to 120 cycles after it
arrives. Once it is complete, with its rate-recovery report in or refused by
construction, and its queue is aborting, the engine drops it as a recall
with no report, in three cases of four within 3 cycles and otherwise 20 to
80 cycles later, so that the job's early record is handed off or written
first. Releases keep an idle cycle around a drop. One
decode job in sixteen, chosen by its TAG, stands for a job that construction
rejects: rate recovery never reports it, and its engine reports it BAD_DESC
without a decode, online, offline or aborting. The reference model expects
such a combining job to retire with its record and release its lock with no
flip, checks COMB_VALID 0 for a COMB_FIRST one, and the run fails when no
COMB_FIRST combining job holding a lock was rejected. The reference model
returns a recalled job to the waiting jobs with its lock and checks that it
is dispatched again with its captured context and generation.
The completion stand-in accepts several records of a queue and fails every
later record of a queue after a failed one until that record comes again,
as mrn_cpl does, and the testbench checks the send order and that a failed
record is sent again only with none of its queue in flight. A rule 8
refusal is checked for COMB_VALID 1 and for its error log entry, and
``eng_busy`` is checked against the engines.

A lock-table stand-in answers the lock port as the lock table of rate
recovery does. An owned buffer is refused without ``acq_bad``, a parameter
mismatch on a valid buffer without COMB_FIRST gives ``acq_bad`` and leaves
the buffer free, and ``rel_valid_after`` is formed in the release cycle.
Six in ten descriptors name one of buffers 0 to 3, so that locks meet across
queues. The testbench checks that each acquire names the oldest waiting
combining job of a queue with its (OP, A, E) and COMB_FIRST, that a combining
job is dispatched only while it owns its buffer, that each release comes from
the owner when its record is due with the flip, last and first values of its
status and descriptor, that a job refused as bad gets BAD_DESC without
dispatch, that COMB_VALID in the record equals the release answer, and that
no buffer is owned after the drain. ``make test-unit-sched`` runs seeds 1
to 5 of each build in the simulator, from a random start state, and in
Verilator with line coverage.

Every fetch pick of the run is checked against a reference of the
arbitration (``sched_arb_pkg``), in traffic, in the single abort and in the
aborts of several queues. AGE_LIMIT changes every 1,500 to 5,000 cycles
among 0 and limits drawn from 1 to 4, 5 to 40, 41 to 400, 401 to 3,000 and
3,001 to 12,000. Per cycle the reference keeps each queue's eligibility as
3.1 gives it, its age counter and promotion, one round-robin pointer per
priority level (a promoted pick moves none), the tag-read state of each
aborting queue with the shares of the tag buffer given in the order of the
abort writes, the hold of every other queue that follows a tag read by a
cycle, and an open group of tag reads. Each pick is taken from the grant
register in the cycle after it and judged in its pick cycle, so a tag grant
that a rewind discards in the same cycle is judged as well. The step of
SQ_CONS that shows a grant must come PICK_LATENCY cycles after its pick,
from the granted index, and a job-table grant that SQ_CONS never shows
fails the run. The waiting counts of a cycle include every grant before it.
The latency is 2 for the registered grant, and it and the settle times
below are set in one place at the top of that package. The picks of the
last cycles before the reset and before the end of the run are judged with
the cycles not yet seen taken as unknown.

The reference follows some state a cycle or two apart from the block: the
lock wait of a queue's oldest job, the tag-read state, a pause that a
capture or a failed record sets, and the class counts near a recall or an
abort mark. Such a bit counts as unknown within its settle time of a
change (2 to 6 cycles), ages are kept as bounds and promotion as known or
unknown. A pick fails when no value of the unknown bits lets the picked
queue win, and is counted as checked with one winner when exactly one queue
can win. The run prints both counts, the promoted picks and tag reads among
the checked ones, and how often a queue at or above the winner's priority
was held by the two-job limit, class room, a lock wait or a tag read. It
fails when the two counts do not add up to every grant, or when no checked
pick was promoted, a tag read, or made against the two-job limit or class
room.

Two more aborts follow the single abort, each of a combining decode queue at
priority 3 while every other queue decodes. The first is written once a job
of the queue waits complete behind another queue's decode with its
rate-recovery report in, and the second once such a job is one that
construction rejected, which half of that queue's jobs are. Queues left
paused by the earlier abort are resumed for the load. Every dropped job must
be ABORTED in each of its records, retire once and release its lock with no
flip. The run fails when either abort found no such job, or when no refused
combining job was dropped or no dropped job released a lock.

After these aborts and a drain, five to eight queues of the large build
and three of the small build fill 64-entry rings of decodes at priority 0
while the other queues keep their load, and are aborted by APB writes two
cycles apart in descending queue order. Their records are checked as in the
single abort, the pick reference checks that each of them reads tags only
while it holds a share given in the order of the writes, and each of the
first four written must settle within 3,000 cycles unless one of its
records failed. The contents-valid clear of an aborted COMB_FIRST
descriptor is expected once: a descriptor read again after a failed tag
record must raise no second clear once its first hand-off raised one.

A failed record write and a resume of the same queue in one cycle leave the
completion stream stopped, as they leave the queue paused. The commit stall
count is checked only by its assertion.

The properties of ``mrn_sched_prop`` are written as single clocked
expressions, so the simulations and the proof read the same text. They take
a job as accepted when SQ_CONS passes it, tag reads included, and follow
every record through its id, so they cover the tag buffer as well: one
record per accepted job (``a_rec_one_per_job``, ``a_rec_none_lost``), index
order per queue with the rewind after a failure (``a_rec_order``), and no
record before the queue's earlier jobs (``a_rec_window``). Every write
result retires the oldest record of its queue in flight
(``a_rec_exactly_once``), and records of a queue in flight hold consecutive
indexes (``a_rec_flight_next``). The checkers of the job table compare each
pending count with the entries waiting (``a_dec_pend``, ``a_enc_pend``,
``a_q_pend``), and those of the tag buffer require a capture to go to a
live share (``a_fill_owned``), no share to hold more reads than its entries
(``a_share_bound``), an idle dropped share to be freed (``a_idle_freed``),
fills and hand-offs of each share in index order (``a_fill_order``,
``a_hand_order``), and the span from the tag base to the clear mark of an
aborting queue to fit the clear bits (``a_mark_span``, 5.7). A job recalled
while its queue is aborting is never dispatched again
(``a_drop_no_dispatch``), its records are ABORTED (``a_drop_record``) and its
lock is released with no flip (``a_drop_no_flip``). That checker is
bound to ``mrn_sched`` and reads ``tag_base_q`` and the tag buffer's
registers through their instances (``u_queue``, ``u_tag``,
``u_tag.u_share``). ``make formal-sched`` proves all of them at two queues
and two engines, with two shares of four tag entries, to
a bound of 19 cycles. The registered grant moved the first tag record to step 17 and its
earliest write result to step 18, so the bound reaches both. ``make
formal-sched_cover`` reaches every cover by step 18 within its bound of 20
cycles, the lock release and a drop after the job's early record last. The
resend of a failed record (``c_resend``) and the lock release of a refused
combining job that its engine dropped (``c_drop_refused_release``), both
reached at step 20, run in ``make formal-sched_resend`` with a bound of 22
cycles, together with the lock release of a combining job that its engine
reported without a rate-recovery report (``c_comb_no_rrec_release``, step
21). The proof's engines may report a combining job before rate recovery
has, which then never reports it, as for a job that construction rejected.
Any engine, decoding or not, may drop a buffered job of a queue that it
sees aborting in that cycle or the one before, also a combining job that
rate recovery never reports. No lock release of a dropped job comes before
step 20, so the main proof does not reach ``a_drop_no_flip``, which rests on
the unit test. Section 6 of the test plan gives the steps of each cover and
the run times.

Mutant rows in the tag buffer, the retire stages, the queue state and the
burst joining of ``mrn_cpl`` run with the unit test or with ``abort_burst``.
A planted fault that keeps every record in a burst of its own
(``extend`` held low in ``mrn_cpl``) is killed only by the burst check of
``abort_burst`` that follows the tag-read rule of the interface
specification.

9. Timing
=========

Synthesis of the unit alone by ``make synth-unit SYNTH_UNITS=mrn_sched``, at
the slow corner with the 80 MHz clock and 2.5 ns of input and output delay,
gave the worst slack below before placement, with three synthesis threads.
The paths that missed before the grant register ran from the job table's
decode count (``u_table/alloc_dec_q``) and from the ``eng_offline`` port
through the class room, eligibility and the arbiter into the tag buffer's
allocation pointers (``u_tag/alloc_q``), by up to 0.58 ns. The pick now ends
at the grant register. A first version with the share room selected per
share behind the owner compare, and the grant's index and class formed
before the register, missed by 0.28 ns into ``u_arb/grant_class_q``, so the
share room is registered per queue and the index and class are formed from
the registered one-hot grant. The per-queue room then took the retire
point's pick through the share drop (0.12 ns of slack), so it is cleared by
a stopped completion stream instead.

The table gives the worst slack in ns after these changes, with the share
order and the clear-once state of the tag buffer included.

=========== ============= =========== ==============================================
Build       Worst slack   Cells       Worst endpoint
=========== ============= =========== ==============================================
large       0.415         80,630      ``u_retire/cand_share_q``, offers of the retire
                                      point
small       1.382         41,890      ``desc_addr_q``, descriptor address step
=========== ============= =========== ==============================================

No path of either build misses, and no path into the grant register is among
the ten worst of the large build.

At this revision, with the record register's COMB_VALID read from the job
table and the lock buffers selected by the registered pick (6), the large
build missed by 0.227 ns from the write result's id (``cpl.done_job_id``)
through the queue decode of the result, the owner select of the share offers
and the late select into ``u_retire/cand_index_q``. A failed write is now
compared with each share's owner directly. The table gives the worst setup
slack and the worst path of the layout estimate of ``make synth-unit
SYNTH_BUILDS="large small" SYNTH_UNITS=mrn_sched SYNTH_THREADS=2`` after
that change, in ns.

=========== ============ =========== ========= =====================================
Build       Worst slack  Estimate    Cells     Worst path of the estimate
=========== ============ =========== ========= =====================================
large       0.755        0.842       84,203    ``eng[1].rel_buf`` to
                                               ``u_table/q_pend_q``
small       1.208        0.142       41,965    ``cpl.ready`` to
                                               ``u_tag/room_two_q``
=========== ============ =========== ========= =====================================

The worst setup endpoint is that path's ``u_table/q_pend_q`` on the large
build and ``desc_addr_q`` on the small build. The merged block was not
synthesized at this revision, so the path from ``rst_ni`` into
``u_retire/rec_q`` that the layout estimate of the large build's merged run
reported was not timed again.

10. Upset protection
====================

10.1 Voted registers
--------------------

On the large build every register of ``mrn_sched`` and its ring, queue and
log blocks, ``mrn_sched_arb`` and ``mrn_sched_fetch`` is an instance of
``mrn_tmr_reg`` with three copies. The
copies load the same next value, the logic reads their majority, and a held
register reloads the majority, so an upset copy is repaired at the next
edge. The small build instantiates the same primitive with one copy, which
is a plain register with the same enable and reset. Both builds therefore
keep the cycle timing of sections 3 to 7.

Each register keeps its name for the voted value (``sq_cons_q``,
``grant_oh_q``, ``cap_stage_q``), and its next value is formed in a
combinational block named after it with ``_d``. An array of registers has
one instance per element. The table below lists the instances of these
modules.

================= ============================================ ===============
Module            Instances                                    Reset
================= ============================================ ===============
mrn_sched         ``u_abort_hold``, ``u_pick_abort``           yes
mrn_sched_ring    ``u_has_desc``, ``u_has_two``,               yes
                  ``u_ring_on``, ``u_desc_addr`` per queue
mrn_sched_queue   ``u_paused``, ``u_cpl_stopped``,             yes
                  ``u_aborting``, ``u_tag_hold``,
                  ``u_sq_cons`` and ``u_tag_base`` per queue
mrn_sched_log     ``u_rule8_valid``                            yes
mrn_sched_log     ``u_rule8_queue``, ``u_rule8_tag``,          no
                  ``u_rule8_slot``, ``u_rule8_base``,
                  ``u_rule8_next``, ``u_rule8_entry``
mrn_sched_arb     ``u_grant_valid``, ``u_grant_oh``,           yes
                  ``u_class``, ``u_grant_promoted``,
                  ``u_grant_level``, ``u_promoted``,
                  ``u_age`` and ``u_older`` per queue,
                  ``u_rr_ptr`` per level
mrn_sched_fetch   ``u_req_valid``, ``u_req_addr``,             yes
                  ``u_req_count``, ``u_group``,
                  ``u_pend_wr``, ``u_pend_rd``,
                  ``u_pend_count``, ``u_beat_err``,
                  ``u_beat_odd``, ``u_cap_valid`` per stage,
                  ``u_err_valid``
mrn_sched_fetch   ``u_pend`` per pending read, ``u_low_beat``, no
                  ``u_cap_stage`` per stage, ``u_err_entry``
================= ============================================ ===============

On the large build the copies of a register without a functional reset take
the reset value in every reset cycle without a load, so their compare is
known from the first cycle after reset. A load in a reset cycle is kept, as
in the small build's lone register. A register that loads in every cycle
must therefore not take its own value as its next value, because its copies
would then keep an unknown start value in a four-state simulation. The
FIFO of pending reads (3.3) is built in ``mrn_sched_fetch`` rather than from
``mrn_fifo``, from a write pointer, a read pointer, a count and one voted
register per entry, with the behaviour and timing of the shared FIFO.

10.2 Upset flag
---------------

Every instance reports through ``upset_o`` that its copies differ in the
current cycle. Each module ORs its instances into its own ``upset_o``
(``own_upset`` at the top level, with the flags of ``u_ring``, ``u_queue``
and ``u_log``), and a parent ORs in the flags of its children. The top level
ORs its own flag with those of the five blocks into the voted register
``u_upset``, which drives ``qctl.upset`` one cycle after the upset. The
register block and the statistics counter add the further stages of section
19 of the interface specification. The small build never raises the flag.

10.3 Synthesis
--------------

``make synth-unit`` of ``mrn_sched`` was run on both builds at the revision
before the change and at this revision. The table below gives the registers
of the netlist and the worst setup slack at 12.5 ns with the top's port
budgets.

============ ============= ============= ============= =============
Build        Registers,    Registers,    Slack before, Slack after,
             before        after         ns            ns
============ ============= ============= ============= =============
large        13,132        44,106        +0.880        +0.298
small        8,019         7,993         +1.456        +1.349
============ ============= ============= ============= =============

No copy was merged or removed on the large build. Each copy is kept whole,
so bits that synthesis removed before as constant or as twins of other
registers (low address bits of a pending read, reserved record fields, the
fields that the job snapshot repeats) are now kept three times, which is why
the large build holds more than three times its registers before. The small
build's lone copies are plain registers and merge as before.

Three paths were restructured to close the large build without moving an
offset. The descriptor address rebuild adds the ring slot to the low six
bits of the base and selects an upper part incremented ahead, so the ring
size reaches the address register through a six-bit adder only. The job
table's recall counts take each engine buffer's entry looked up from
registers, so the engine's buffer select only picks between two answers.
The retire point matches each share's owner against the entries ahead of the
write result, and its late select falls back to the idle offers when there
is no pick, which is known from the candidates without the round robin's
search.

10.4 Verification
-----------------

``make test-unit-sched`` passes on both builds in the simulator and in
Verilator. The scheduler proofs run with the copies as the large build has
them, because the formal configuration sets TRIPLE_STATE. The proof flow
merges the three copies of each register, which load the same value from
the same reset, so the copies add almost nothing to the proof's model, and
depth 19 is kept (test plan, section 6). The upsets themselves are exercised
by the top-level tests ``upset_random`` and ``upset_directed`` and by the
primitive's own proof.
