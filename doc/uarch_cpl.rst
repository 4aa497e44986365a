=====================================
mrn_cpl microarchitecture
=====================================

1. Design
=========

``mrn_cpl`` writes completion records to the completion rings, keeps the
completion producer indexes and interrupt pending bits, and holds the error
log. Records are accepted from the retire point into a ring of four slots.
Four pointers move over the slots in order: acceptance, write request, write
data and write response. A slot is freed by its response, so up to four
records are in flight and completion writes do not limit throughput. The
write client answers requests in order, so responses match slots in order.

2. Ports
========

The ports are listed below.

============= ================== =============================================
Port          Type               Use
============= ================== =============================================
clk_i         input              Clock
rst_ni        input              Synchronous reset, active low
cpl           mrn_cpl_if.dst     Records from the retire point, done pulses back
cq            mrn_cq_if.cpl      Ring settings and indexes, interrupts, log, statistics
wr            mrn_wr_if.client   Write client with AXI ID 0
err_csr       mrn_err_if.dst     Log entries from mrn_csr
err_sched     mrn_err_if.dst     Log entries from the scheduler
err_dma       mrn_err_if.dst     Log entries from the DMA
irq_o         output [NG]        Completion interrupt per group
irq_err_o     output             Error interrupt
============= ================== =============================================

3. Record writes
================

``cpl.ready`` is high while a slot is free and ``rst_ni`` is high. At
acceptance the record address CQ_BASE + 16 * (ring_idx mod S) is formed from
the queue's current CQ_BASE and RING_SIZE. The slot offset is below 1 KiB,
so a 6-bit add and an increment of the upper base bits are enough. Word 3 and
bit 31 of word 0 are written as 0 whatever the retire point supplies. Each
record is one request of one beat with all strobes set. The data beat is
offered only after its request has been accepted.

One cycle after ``wr.rsp_valid``, ``cpl.done`` pulses with the slot's job id
and ``done_err`` = ``wr.rsp_err``. Without an error the queue's CQ_PROD is
incremented and the pending bit of the record's ``irq_group`` is set in the
same edge, so both are visible together with ``cpl.done``. With an error
CQ_PROD stays, and the retire point owns the retry. ``cq.ring_clear`` sets the
queue's CQ_PROD to 0.

4. Interrupts
=============

``irq_o[g]`` is IRQ_STATUS[g] and IRQ_ENABLE[g], and ``irq_err_o`` the same
for the error bit. Both are held low while ``rst_ni`` is low. A pending bit
that is set and cleared in one cycle stays set. The error bit is set by every
push into the log, also by one that is dropped for lack of room.

5. Error log
============

The log is an eight-entry circular buffer with three push ports
(``mrn_cpl_log``). Pushes of one cycle take consecutive free entries in the
order csr, sched, dma. Those that find no room are dropped and set the
overflow flag, which only a LOG_STATUS write clears. A pop in the same cycle
frees its entry for the pushes of that cycle. The reserved bits [15:8] of an
entry are stored as 0. The head entry, the count and the overflow flag are
shown to ``mrn_csr`` through ``cq``.

6. Features not built
=====================

Interrupt coalescing and statistics are not built. COAL_COUNT and
COAL_TIMER are stored in ``mrn_csr`` and reach this unit unused, every good
record sets its group's pending bit at once, and ``cq.stat_rdata`` is 0, so
every statistics register reads 0.

7. Assertions
=============

``mrn_cpl_chk`` is bound into every instance. Its properties are listed
below.

===================== =====================================================
Property              Check
===================== =====================================================
a_quiet_in_reset      no ready, request, data or interrupt in reset
a_cpl_held            a waiting record keeps its payload
a_req_held            a waiting request keeps its address and length
a_dat_held            a waiting data beat keeps its data, strobes and last
a_one_beat            requests are one beat at a 16-byte address
a_done_after_rsp      every response gives a done pulse in the next cycle
a_done_only_after_rsp no done pulse without a response
a_slots_bound         at most four records are held
a_no_overflow         no acceptance into a full slot ring
a_rsp_has_data        no response without a record whose data was sent
a_ptr_order           request and data pointers stay between response and acceptance
a_log_bound           the log holds at most eight entries
a_one_per_queue       at most one record of a queue is in flight
a_prod_step           CQ_PROD moves only by one good response of its queue
===================== =====================================================

8. Verification status
======================

The unit runs in the directed testbench of ``mrn_csr`` (``dv/unit/csr``),
which checks every record address and data beat, CQ_PROD after good and
failed writes, a retry at a new CQ_BASE, overlapping records of two queues,
interrupt pending and clear, three log sources in one cycle with overflow,
and reset in mid-traffic, with random ready backpressure and response delays.
No formal proof has been run on this unit.
