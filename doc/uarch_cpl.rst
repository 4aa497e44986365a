=====================================
mrn_cpl microarchitecture
=====================================

1. Design
=========

``mrn_cpl`` writes completion records to the completion rings, keeps the
completion producer indexes, coalesces interrupts per group, counts the
statistics and holds the error log. Records from the retire point are held in
a ring of 16 slots on both builds (the larger of the job-table size and the
longest burst). Records of the job table and of the scheduler's tag buffer
arrive through the same port, and ``cpl.ready`` falls while every slot is
taken, so the retire point waits for a slot. Consecutive records of one
queue are gathered into bursts of up to 16 beats, and each burst is one
request to the write client. A slot keeps the record's job id, whose top
bit marks a tag record with its queue in the lower bits, and returns it with
the done pulse.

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
stat          mrn_stat_if.dst    Job reports and cycle counts of every engine
irq_o         output [NG]        Completion interrupt per group
irq_err_o     output             Error interrupt
============= ================== =============================================

3. Record slots and bursts
==========================

``cpl.ready`` is high while a slot is free and ``rst_ni`` is high. At
acceptance the record is written into its slot, and its ring slot
(ring_idx mod S) is formed from the queue's current RING_SIZE. The queue,
interrupt group, CQ_BASE, ring slot and status of the record are registered,
together with a flag that the record's address starts a 4 KB page, which an
8-bit add of the slot to CQ_BASE bits [11:4] gives. The run decision is made
in the next cycle from these registers, and the full address CQ_BASE + 16 *
slot is formed there for a record that starts a run. Word 3 and bit 31 of
word 0 are written as 0 whatever the retire point supplies.

An open run collects the records that continue it. A record continues the
run when it has the run's queue, interrupt group and CQ_BASE, its slot
follows the run's last slot, and its address does not start a 4 KB page. The
slot after the last one of the ring is one past the ring mask and never
matches, so the ring end also splits a run. The run is closed and placed in
the burst queue in the cases below.

* A record does not continue it.
* It reaches 16 records.
* A cycle has no record in the decision register and none accepted, no
  earlier burst waits for its request, and the run's last record was not
  accepted with ``cpl.joined``.

``cpl.joined`` marks a tag record that is not the last of its read, so the
records of one read stay in one burst also when the slots are full and the
next record waits for a slot. The run then closes only at 16 records, a
4 KB page, the ring end or a change of interrupt group. A run that waits for
a joined record never holds every slot, because a run closes at 16 records
and the slots of closed bursts drain, so it cannot deadlock.

Records that arrive on consecutive cycles, or with gaps of one cycle, form
one burst whatever the write channel does. A run keeps growing with longer
gaps for as long as an earlier burst waits for its request. A lone record
waits two cycles behind an idle write channel. A burst entry holds the
address, the length and the number of records of each status.

Five pointers move over the slots and bursts in order: acceptance, write
request (per burst), write data (per beat), write response (per burst) and
done (per record). The data beats of a burst are offered only after its
request has been accepted, with ``wr.dat_last`` on the last one.

4. Responses and done pulses
============================

The write client answers requests in order, so ``wr.rsp_valid`` belongs to
the oldest burst without a response, one cycle after its B handshake. The
length and status counts of that burst and the queue, group and index of its
first record are read into registers a cycle ahead, from the burst and slot
that the response pointers will name. A response comes at least three
cycles after its burst was queued, so these copies are always current. The
burst is complete when the response has no error and its first record's
index equals the queue's CQ_PROD. In that cycle CQ_PROD advances by the
burst's length, the burst's group counts the records, and the statistics of
its queue add its status counts. A burst that fails, and every later burst
of the same queue that was already issued, leaves CQ_PROD where it is,
because its first index no longer matches. Those records are written to
memory but are not complete, and the retire point rewrites them from the
first one after a resume.

The done pointer then walks the answered records at one a cycle and pulses
``cpl.done`` with the record's job id and ``done_err`` set when its burst
did not complete. The slot is freed by its done pulse. The first done pulse
of a burst comes two cycles after ``wr.rsp_valid``.

The retire point may hand over any number of records of a queue without
waiting for their done pulses. After a ``done_err`` it must send no record of
that queue until every record it sent before has its done pulse, and it then
resumes from the first failed record. ``cq.ring_clear`` sets the queue's
CQ_PROD to 0.

5. Interrupts
=============

Each group has an instance of ``mrn_cpl_coal``. It holds the count of records
not yet signalled (8 bits) and a 16-bit down-counter with a running flag. A
complete burst of n records of the group signals when the count plus n
reaches COAL_COUNT (1 when COAL_COUNT is 0). Otherwise the count grows by n,
and when it was 0 and COAL_TIMER is not 0 the timer is loaded with
COAL_TIMER. A running timer decrements every cycle and signals when it holds
1. A signal clears the count and stops the timer. Because the count is
always below the threshold between signals, 8 bits hold it.

A signal sets the group's pending bit. An acknowledge (``cq.irq_clear``)
clears it in the cycle of the APB write, and a signal in the same cycle
wins. ``irq_o`` is the registered AND of the pending bits and IRQ_ENABLE,
forced low while ``rst_ni`` is low. The error bit is set by every push into
the log, also one that is dropped for lack of room, and ``irq_err_o`` is
registered in the same way.

6. Statistics
=============

``mrn_cpl_stat`` holds the counters of section 5.4 of the interface
specification in flip-flops. The completion counters form one register bank
of NQ rows of five 32-bit counters. A complete burst writes one row, so five
saturating adders serve every queue, and the 2,560 bits of the large build
stay below the size that needs a RAM macro. The three AXI error counters
count the DMA's log pushes by code.

The upset counter (STAT_UPSET, word 0x13 of the 0xC00 block) is a 32-bit
saturating counter that adds one at the end of every cycle in which
``cq.upset`` is high. The scheduler and the register block register the
upset flag before it reaches ``cq.upset``, so the counter adds no stage of
its own and counts an upset of cycle t at the end of cycle t + 2. Its clear
is ``cq.stat_clear[3]`` and behaves like the clear of the AXI counters. The
registers of ``mrn_cpl`` are plain registers on both builds, because the
completion writer is outside the upset protection.

The busy counters are 48 bits, one per engine, and add the cycle count of
every job report of the engine (``stat.eng_report[e]`` with
``stat.eng_cycles[e]``), whatever the job's status and whether or not it
wrote a payload, so a counter equals the sum of word 2 of the records of the
jobs that engine reported. The report is registered, and each counter is
kept as two 24-bit parts that add in consecutive cycles, with the lower
part's carry and the upper bits of the count registered between them. A read
takes the upper part together with the lower part of the cycle before, which
is one consistent count. A report therefore shows in a read from the third
cycle after it. Reports are internal and their records are written far
later, so the lag cannot be seen at the ports. A counter that passes
2^48 - 1 reads all ones until it is cleared.

A clear (``cq.stat_clear``) of the completion and AXI counters acts in the
cycle of the APB write and loads 0 into the adder's base, so the increment
of that cycle is kept. The busy clear loads 0 into the lower part in that
cycle, dropping the registered report of the cycle before, and into the
upper part in the next cycle, so a read from the second cycle after the
write shows the cleared count, and a report in the cycle of the write is
kept. A read (``cq.stat_rd``) registers the selected counter at the end of
its first cycle, and a read of an engine's low word stores the high 16 bits
of the same value for the high-word read. The read data register has no
reset, because every statistics read loads it before the register block
takes it, which keeps the reset input out of the read multiplexer.

7. Error log
============

The log is an eight-entry circular buffer with three push ports
(``mrn_cpl_log``). Pushes of one cycle take consecutive free entries in the
order csr, sched, dma. Those that find no room are dropped and set the
overflow flag, which only a LOG_STATUS write clears. A pop in the same cycle
frees its entry for the pushes of that cycle. The reserved bits [15:8] of an
entry are stored as 0. The head entry, the count and the overflow flag are
shown to ``mrn_csr`` through ``cq``.

8. Assertions
=============

``mrn_cpl_chk``, ``mrn_cpl_coal_chk`` and ``mrn_cpl_stat_chk`` are bound into
every instance. Their properties are listed below.

===================== =====================================================
Property              Check
===================== =====================================================
a_quiet_in_reset      no ready, request, data or interrupt in reset
a_cpl_held            a waiting record keeps its payload
a_req_held            a waiting request keeps its address and length
a_dat_held            a waiting data beat keeps its data, strobes and last
a_burst_shape         1 to 16 beats at a 16-byte address inside one 4 KB page
a_slots_bound         at most DEPTH records are held
a_no_overflow         no acceptance into a full slot ring
a_ptr_order           done, response, data and acceptance pointers in order
a_burst_order         burst response, data, request and queue pointers in order
a_run_covers          every accepted record is in a queued burst, the open run
                      or the decision register
a_rsp_has_data        a response only for a burst whose beats were all sent
a_done_only_after_rsp no done pulse for a record without a response
a_log_bound           the log holds at most eight entries
a_prod_step           CQ_PROD moves only by a complete burst of its queue
a_signal_sets         a group signal sets the pending bit
a_pending_kept        a pending bit falls only by an acknowledge without a signal
a_pending_source      a pending bit rises only by a signal
a_err_kept, a_err_set the error bit follows the same rules for log pushes
a_irq_registered      ``irq_o`` and ``irq_err_o`` are the registered AND with the enables
a_signal_has_record   a group signals only with at least one record counted
a_timer_has_record    a running timer has a record behind it
a_timer_step          a running timer counts down by one until it signals
a_count_kept          records are held in the count until a signal
a_cpl_count           a completion counter takes exactly its burst's count,
                      from 0 after a clear, and saturates
a_busy_count          a busy counter reads a reference count of its engine's
                      registered reports, from 0 after a clear, that
                      saturates, one cycle late
a_axi_count           an AXI error counter takes exactly its log pushes
a_upset_count         the upset counter takes exactly the cycles with
                      ``cq.upset``, from 0 after a clear, and saturates
===================== =====================================================

9. Verification status
======================

The unit runs in the directed testbench of ``mrn_csr`` (``dv/unit/csr``). A
cycle model in the testbench, written from the interface specification,
follows the responses the memory stand-in gives, the APB writes and the
events it drives, and is compared with the pending bits and ``irq_o`` after
every clock edge and with every statistics read. The testbench checks every
record address and data beat and that every burst holds consecutive records
of one queue inside a 4 KB page. It runs a 64-entry ring across a 4 KB page
with records back to back, random statuses, a group change, one failed burst
and random acknowledges, then an 8-entry ring across its end. Six records
two cycles apart behind a held write channel must leave as one burst after
the first, and six records one cycle apart must leave as one burst with the
write channel free. Further cases
are a timer expiry, records held without a timer until the threshold, busy
and AXI error events against random STAT_CLEAR writes, failed and retried
records, interrupt clear and reset in mid-traffic. The random job reports
carry 32-bit cycle counts, so the busy counters pass 2^32 and the high-word
snapshot is read with a non-zero value. No formal proof has been run on this
unit.

The register block holds ``cq.upset`` low at this revision, so the
testbench reads STAT_UPSET only as 0 and no upset has been counted in it.
``a_upset_count`` is bound in every run.

The unit testbench drives ``cpl.joined`` low, so the joined runs are tested
only at the top level, where ``abort_burst`` checks every burst of tag
records against the rule of the interface specification. With the settle
tests of the tag buffer, seed 1 gave record bursts of 1 to 8 records on both
builds (``abort_lengths``), and none of 9 to 16: that test keeps eight slots
busy with held writes of another queue, so a run of tag records holds at
most the other eight.
