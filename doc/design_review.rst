===========================
maroon-scl design review
===========================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and the findings below changed it. A later
reading of the plan against the requirements produced the cases S1 to S5.
The changes that added engine recall, the abort drop in every unit, record
bursts, interrupt coalescing and the statistics counters were reviewed in the
same way from the requirements, the architecture and the interface
specification, which gave the cases V1 to V8. The fixes of V1 to V8, with the
early abort record and the record stages of the retire point, were reviewed
once more in the same way from the requirements and the specification alone,
which gave the cases W1 to W6. After release 1.0 two changes to the
architecture were reviewed in the same way: every signal by which the
register block acts on another unit leaves it from a register, with the
capture's SECDED check in a stage of its own, and the abort's tag reads
moved from the job table into a tag buffer. The first change held in every
case worked (a commit in the capture cycle, double errors and injection, the
pause, commit and resume sequence, ring writes and reset), and only moved
the capture and commit offsets of the specification by one cycle. The
second gave the cases T1 to T5. The tag buffer as built was then read
against the architecture, which gave the cases U1 to U3. Two changes of
the later work were reviewed in the same way, each by one reviewer with the
requirements and the whole plan: the special-node search that holds at most
one merge round in the cycle in which the node enters, and the hardening
against upsets. The search gave no finding. A layout of the whole
block with the engines as hard blocks was reviewed as well and then dropped,
because the requirements allow a layout unit by unit past 40,000 cells, so
its cases X1 to X4 are kept for the record without a test. The hardening
gave the cases X5 to X9, which release 1.2 covers. The table gives each failing
case, its severity, the fix and the test or run that covers it. A covering
test that does not exist yet is named as missing, and a fix not yet built is
named as open.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - At L = 1 a Rate-1 node with LLRs (0, -5) is decided (0, 1) by its hard decision, while successive cancellation decides (1, 1). Zero LLRs are common (punctured fill, LLR shift, cancelling g sums), and single-parity-check nodes behave alike.
     - high
     - At L = 1 the node map holds only Rate-0 and repetition nodes, and a repetition node sums in the saturating pairwise order of the g operations it replaces.
     - ``sc_ref.py`` compares the model at L = 1 with a plain fixed-point successive-cancellation decoder written apart from it, decision by decision, with planted zero LLRs, punctured codes and shifted inputs. Top-level ``dec_l1`` compares the RTL with the model bit for bit on such blocks, and ``test-unit-engine`` does so at the engine.
   * - R2
     - ENC_DCI with A = 40 and E = 216 (N = 256, 40 bits punctured): freezing only J(0) to J(39) leaves u63 as information and u122 frozen, because the ceil(3N/4 - E/2) range is missed. Encoder and decoder agree, so a loopback hides it.
     - high
     - The pre-frozen set includes the ceil(3N/4 - E/2) or ceil(9N/16 - E/4) range when puncturing.
     - Directed vectors from ``construction_ref.py``, an implementation of the standard written apart from the model, over 140 (op, A, E) points including E = 108, 216 and 432, checked against the model by ``check_construction.py`` and against ``mrn_cons`` by ``test-unit-cons``. No second openly licensed package with these clauses was found, so none is used.
   * - R3
     - Buffer 17 ends a sequence without COMB_LAST, and a new COMB_FIRST sequence of other sizes gets BAD_DESC forever, found only after an engine buffer was reserved that never frees. A failed COMB_FIRST job leaves the old data valid.
     - high
     - COMB_FIRST overwrites the stored parameters, the check runs at lock acquisition before any reservation, a COMB_FIRST job that ends without a flip clears contents-valid, COMB_INV invalidates, and the engine releases its input buffer after every job, also one that failed after dispatch.
     - ``test-unit-rrec`` checks the lock table every cycle against a reference of these rules, and ``test-unit-sched`` checks acquisition and release against a lock-table stand-in. Top-level ``comb_chain`` reuses an abandoned buffer with other sizes through COMB_FIRST and checks rule 8, ``comb_cases`` covers a failed COMB_FIRST job and COMB_INV, and ``axi_err_data`` and ``bad_desc`` run more decodes on the engine after a job failed after dispatch.
   * - R4
     - Queue 5 holds three repetitions on one buffer and two more jobs, and they fill the ready pool for about 2,000 cycles a repetition, so nothing else is fetched. Decodes waiting for engines crowd encodes below 128 a window.
     - medium
     - Each queue has an operation class, fetch needs room in that class, a queue waits while its oldest job waits for a lock or while it has two jobs waiting, and waiting jobs are an ordered list of job-table entries.
     - ``test-unit-sched`` checks the per-queue and per-class waiting limits and the hold behind a lock, and top-level ``throughput`` keeps the decode queues full while it counts encodes. A combining chain beside encode traffic with the encode rate checked is not yet a test.
   * - R5
     - DEC_UCI with A = 15, E = 40 and L = 8: a trailing Rate-0 node adds 9 to slot 0 after the last fork, and choosing the lowest passing slot returns the worse path.
     - medium
     - The winner is the passing path with the smallest metric, the lowest slot on a tie, and its metric is reported.
     - ``list_ref.py`` checks the model's final choice over 500 list decodes (12 with several passing paths, 2 of them tied). Top-level ``list_tie`` decodes 27 blocks a build, generated from the model, with tied passing survivors at every list size and with penalties after the last fork that reorder the passing survivors (A = 15 and E = 40 at L = 4 and 8 among them), and checks the winner and its metric. ``dec_list`` runs the A = 15, E = 40 case at L = 2, 4 and 8, and ``test-unit-engine`` compares every list decode with the model.
   * - R6
     - An engine goes offline while its recalled job holds a lock and the ready pool is full of jobs waiting for that lock, so the recalled job has nowhere to go and nothing completes.
     - high
     - Waiting jobs are an ordered list of job-table entries, so a recalled job keeps its entry.
     - Recall is built. Top-level ``eng_offline_lock`` recalls a repetition that holds its lock while the waiting list is full and a later repetition waits for that lock, and ``eng_offline``, ``eng_offline_all`` and ``eng_offline_toggle`` take engines offline under combining chains, checking one record for every job.
   * - R7
     - A combining job on N = 32 retires on its payload write while its write-back is still held behind encoder bursts on another ID, the slot flips, and the next repetition reads stale data. An error on that write-back would be hidden.
     - high
     - ``mrn_rrec`` reports each combining job, with the write-back status, after every write-back response, and the retire point waits for that report as well.
     - ``test-unit-rrec`` checks the report after the write responses with random response delays and write-back errors. Top-level ``comb_cases`` holds the write-back ID's responses far behind another ID's and fails one write-back with SLVERR, and ``comb_chain`` checks every slot against the model.
   * - R8
     - A double error turns queue 5's stored generation from 6 to 5; a commit writes 6 with fresh check bits, and new jobs at L = 4 report the same generation as old ones at L = 8.
     - high
     - Generations are registers outside the SECDED context store, and a commit is a plain write.
     - ``test-unit-csr`` injects single and double errors, commits again and checks GEN, the counters and the capture port. Top-level ``ecc_inject`` does the same through APB with jobs running, and checks BAD_DESC, the error log, the pause and GEN after every commit. The context properties of ``mrn_csr_ctx_prop`` compare every capture and GEN read with reference registers in every simulation, and ``make formal`` proves them at two queues to 16 cycles, without error injection.
   * - R9
     - A reset of the block in mid-traffic with the memory side not reset: an open write burst is finished by the next record's beats, and a new descriptor read returns pre-reset data.
     - high
     - The block's reset is also its AXI and APB reset, and the testbench's memory model drops its outstanding transactions on reset.
     - Top-level ``reset_mid`` asserts reset with reads and bursts outstanding, then writes a doorbell and reads a register in the first cycle after reset and checks every later job. Each unit testbench also resets in mid-traffic.
   * - R10
     - A completion record write gets SLVERR: advancing the producer shows a stale record and loses the job, and holding it lets the next record overwrite the slot.
     - high
     - CQ_PROD never passes an unwritten slot, the queue's records wait in their job-table entries, the queue pauses with an error interrupt, and resume after a new CQ_BASE retries the failed record.
     - Top-level ``cpl_err``.
   * - R11
     - Copying 8 rows of 1,024 path bits on every fork costs 15 to 31 cycles a fork, 2,605 to 4,253 cycles in all against 2,400.
     - high
     - No row copy. Each slot writes its bits once into its own bank, each fork step logs parent slots, and the winner is traced back at the end.
     - Top-level ``occupancy`` and ``test-unit-engine`` measure the occupancy at N = 1,024, K = 128 and L = 8 with the fork log and traceback. Top-level ``list_rand_long`` and ``list_alt_nl`` decode N = 1,024 at every list size back to back, every payload checked bit for bit against the model.
   * - R12
     - The LLR memory needs a read and a write a cycle, so as two-port macros it would take 128 macros an engine and about 13.5 mm2.
     - medium
     - Two half-banks of 4,096 bits a path in flip-flops, and a state budget of about 300 kbit.
     - The half-banks are built in flip-flops, and ``make synth`` reports the memory mapping and the area of each unit (``syn/README.rst``).
   * - R13
     - Comparing runs with and without commits fails by construction, because a commit that changes L, priority or combining legitimately changes its own queue's load by 135 to 1,100 cycles.
     - high
     - The target is the stall the commit mechanism causes. The comparison commits timing-neutral values with backpressure drawn per transaction, and an assertion counts the cycles a commit blocks another queue.
     - The counting assertion is in ``mrn_sched_chk`` and runs in every top-level test. Top-level ``commit_isolation`` replays the same seeded traffic with and without timing-neutral commits every 20 cycles on one queue and compares every other job's completion cycle.
   * - S1
     - Buffer 17 was left invalid by COMB_LAST of a sequence with A = 117 and E = 1,024, and a new sequence with A = 40 and E = 512 starts without COMB_FIRST. Its parameters were not stored, so its second repetition got BAD_DESC and a job with the old sizes was combined with a different code.
     - high
     - At lock acquisition the parameters are stored when COMB_FIRST is set or contents-valid is clear.
     - ``test-unit-rrec`` (lock table against a reference with this rule), the lock table properties of ``mrn_rrec_lock_prop``, proved by ``make formal`` and bound in every simulation, and top-level ``comb_cases``, whose start without COMB_FIRST combines correctly and whose following rule-8 job shows COMB_VALID 1 with a BAD_DESC log entry.
   * - S2
     - A combining job's write-back fails while the engine decodes from its input buffer, and rate recovery frees that buffer, so the next job is dispatched into it and later overwritten.
     - high
     - Only the engine releases an input buffer, once for each job. A failure before the LLR hand-over is passed to the engine with the buffer's completion, and a later write-back error only sets the job's status at the retire point.
     - ``test-unit-rrec`` checks that a write-back error gives a plain hand-over and an AXI_ERR report. ``test-unit-engine`` checks one release for each job, also for skipped and dropped jobs. Top-level ``comb_cases`` fails a write-back and runs more decodes on that engine.
   * - S3
     - Queue 5's completion stream stops on a failed record write and firmware aborts the queue. The abort's tag reads retire about 60 jobs whose records wait behind the failed one, so the job table fills and every queue stops.
     - high
     - While a queue's completion stream is stopped, its abort reads no further descriptors.
     - ``mrn_sched`` holds the abort's descriptor reads while the queue's completion stream is stopped. Top-level ``abort_cpl_stop`` fails a record write of a full 64-entry queue, aborts it, checks that other queues keep completing and that no descriptor is read, then recovers and checks one record for every job.
   * - S4
     - A COMB_FIRST job of an aborted queue may have held its lock (contents-valid cleared) or still been in the ring (old sequence valid), and both records say ABORTED, so firmware cannot tell the buffer's state.
     - medium
     - Each record carries COMB_VALID, and an abort invalidates the buffer of every COMB_FIRST descriptor it returns once the buffer has no owner.
     - Records carry COMB_VALID, checked by ``test-unit-sched``. Top-level ``abort_comb_first`` aborts a COMB_FIRST job that holds its lock and one still in the ring, each followed by a repetition of the old sizes without COMB_FIRST that must find the buffer invalid, and ``abort_comb_wb`` aborts a repetition whose write-back is half issued and checks that the next repetition combines with the earlier contents.
   * - S5
     - A one-cycle context RAM conflict delays job Y's capture by one cycle, so an older job X takes the only free engine buffer and Y waits a whole decode, far beyond 16 cycles.
     - medium
     - Active contexts are held in flip-flops with a capture port apart from the write port and a same-cycle bypass, so a commit never delays a capture.
     - Top-level ``gen_capture`` commits at t + 1, t + 2 and t + 3 around a capture and checks each generation, and the commit-stall assertion in ``mrn_sched_chk`` runs in every top-level test.
   * - V1
     - Small build: queue 0 (priority 0, decode, full 64-entry ring) is aborted while queue 1 (priority 3, ENC_DCI, full ring) keeps running. The aborting queue competes by priority for job-table entries, queue 1 holds at least 3 of the 8, so at least 56 tag reads take about 12 rounds of 250 cycles, and the abort settles after about 3,500 cycles.
     - high
     - Built. While a queue has tag reads left and its completion stream runs, no other queue is fetched, so every freed entry goes to the tag reads. A decode of the aborted queue that waits in an engine input buffer gets its ABORTED record at once, and its entry is held until the engine has dropped or skipped it. W1 and W2 gave loads that this did not cover, and the tag buffer of T1 to T5 replaced the hold on job-table entries.
     - Top-level ``abort_contend`` aborts a full ring of decodes at the lowest priority while every other queue keeps a full ring of encodes and decodes at higher priority: 2,575 and 2,399 cycles on the large build, 2,646 and 2,728 on the small build (simulator and Verilator). ``test-unit-sched`` aborts with every other queue loaded.
   * - V2
     - The retire point offers a queue's next record two cycles after the last, and the completion writer closed a run in any cycle without a new record, so every record of an abort left as a one-beat burst.
     - medium
     - Built. A queue's next record is offered from a register in the cycle after its pick, and the writer decides runs from a registered record stage and keeps a run open across a one-cycle gap.
     - ``test-unit-csr`` checks records one cycle apart as one burst on a free channel. Top-level ``abort_burst`` counts the AW bursts of a full-ring abort against a minimum drawn from the records that become ready in consecutive cycles (test plan).
   * - V3
     - A combining job dispatched to engine 1 gets SLVERR on its write-back, rate recovery reports AXI_ERR, and engine 1 goes offline and recalls the job. The scheduler discards the rate-recovery report of a recalled job, so the rerun on engine 0 posts OK, while the specification asks for AXI_ERR.
     - medium
     - Built. A recalled job whose status is no longer OK is not dispatched again, retires with that status and releases its lock with no flip.
     - Top-level ``comb_wb_recall`` (large build) and ``test-unit-sched``.
   * - V4
     - Small build (16 buffers): an aborting queue's remaining COMB_FIRST descriptor names buffer 20. Tag reads are not checked against rule 6, so the abort invalidate aliases buffer 4 and clears another sequence's contents.
     - medium
     - Built. The scheduler raises no invalidate for a COMB_BUF at or above the build's buffer count, and the lock table ignores an invalidate, COMB_INV or acquire of such a buffer.
     - Top-level ``abort_comb_range`` (small build), ``test-unit-sched`` and ``test-unit-rrec`` (buffer 20 against buffer 4). COMB_BUF cannot name a buffer at or above 64, so the large build has no such case.
   * - V5
     - The busy counter adds a job's cycle count at its report, but the specification's example says a busy counter cleared in a busy cycle reads 1.
     - low
     - Built. The specification counts the cycle count of every engine report, as the design does.
     - ``stat_counters`` checks the counters against the sum of the reported cycle counts, and the bound assertion of the statistics unit checks every report.
   * - V6
     - Engine 1 is decoding when it goes offline, and a second job's buffer completes. The recall waits for the running decode to end, and the specification does not say what happens when ENG_CTRL is cleared during that wait.
     - low
     - Built. The specification states that the recall happens when the running decode ends, with ENG_CTRL as it is then, and that an engine put back online before then decodes the job.
     - Top-level ``offline_reonline``.
   * - V7
     - The abort of queue 5 and the recall of its job J fall in one cycle. The abort marks J ABORTED while the recall resets its status, and the order of the two writes is not fixed in the plan.
     - low
     - Built. The abort wins, and two assertions of the scheduler checker check it in every simulation.
     - ``test-unit-sched`` times the abort to the recall in one cycle on two seeds in three. Top-level ``abort_recall`` sweeps the abort's APB write over 17 cycles around the decode start that follows an ENG_CTRL offline write, a window that holds the recall, and checks one ABORTED record, one LLR read and no payload in every run. The recall cannot be seen at the ports, so no top-level cover point counts the same-cycle runs.
   * - V8
     - A tag read of four descriptors gets SLVERR on one beat only. The specification's TAG 0 rule reads as applying to all four records, the plan gives TAG 0 to the failed descriptor only.
     - low
     - Built. The specification gives TAG 0 only to the record of a descriptor carried by an errored beat.
     - Top-level ``abort_tag_err`` and ``test-unit-sched``.
   * - W1
     - Small build: queue 1 (priority 3, DEC_UCI at N = 1,024 and L = 4, full ring) keeps two decodes waiting and both engine input buffers full when queue 0 (full 64-entry decode ring) is aborted. Its four jobs keep 4 of the 8 job-table entries for a whole decode, so the tag reads run on 4 entries for about 2,250 cycles and the abort settles after 3,400 to 4,000 cycles. With the engine offline and four recalled decodes, the tag reads run on 4 entries throughout.
     - high
     - Built with T1 to T5. Tag reads hold no job-table entry and go into a tag buffer, so entries held by other queues do not slow them.
     - Top-level ``abort_hold`` builds this load on both builds and holds the settle to 3,000 cycles.
   * - W2
     - Two queues are aborted one cycle apart, each with a full 64-entry ring. The specification does not say how their tag reads share the freed entries, and 128 tag reads take about 4,000 cycles on the small build even with no other traffic.
     - high
     - Built with T1 and T2. Up to four aborting queues read at once, each in a share of 16 entries of the tag buffer, and the AXI master keeps about four merged descriptor reads in flight.
     - Top-level ``abort_four`` aborts four full rings by consecutive writes on both builds, each held to 3,000 cycles, and ``abort_all`` measures sixteen at once on the large build.
   * - W3
     - An aborted job's engine report arrives while its early record still waits behind older records, or its recall falls in the abort's cycle, so the entry could wait for a report that already came and the abort would never end.
     - high
     - No change. The design clears the owed report on the engine report or a recall in any entry state, and gives no early record in a cycle in which the engine releases or recalls the buffer. The recall of an offline engine reaches only a job whose record was never handed off, while an engine's drop of an aborted job may come after its early record and clears the owed report.
     - ``test-unit-sched`` (seed 5, the abort-recall cases and the drops after an early record in its aborts of a job behind another queue's decode), the cover ``c_drop_owed`` of ``make formal-sched_cover``, top-level ``abort_contend``, and the property that every accepted job posts exactly one record, bound in every simulation.
   * - W4
     - The early-record condition (decode of the aborted queue, rate recovery reported, input buffer not released) also holds for a job whose decode is running. Its record leaves with cycle count 0 while the engine reports the cycles it ran into STAT_BUSY, and a payload request the engine had already presented is written after the record.
     - high
     - Built. The job table follows each engine's older held input buffer and gives no early record to the job in the buffer that its engine decodes, and the checker's ``a_early_not_started`` fails any such record.
     - ``test-unit-sched`` seed 4 aborts a queue while its job decodes, and top-level ``stat_counters`` checks STAT_BUSY against the records after such an abort.
   * - W5
     - A combining job ends OK and its slot flips at the hand-off of its record, whose write then fails, and firmware aborts the queue. If the abort marked the job ABORTED, its rewritten record would say ABORTED while the buffer holds its sum.
     - high
     - No change in the design, which marks only jobs whose record was never handed off and keeps a rewritten record's status. The specification now says so.
     - Top-level ``abort_cpl_comb`` aborts a queue whose failed record burst holds a combining job and checks that the rewritten record keeps the status, COMB_VALID, metric and cycle count of its first hand-off.
   * - W6
     - Firmware rings the doorbell of a queue while it is still ABORTING after its last ABORTED record, because a skipped job's engine report is still owed. The specification gave no outcome.
     - low
     - Replaced by T5. A doorbell while the queue is ABORTING is refused and logged like any refused doorbell.
     - Top-level ``abort_doorbell`` rings the doorbell just after the abort and again once SQ_CONS has reached SQ_PROD while ABORTING is set.
   * - T1
     - Small build: queue 2 is aborted with a full ring and its first burst of tag records gets SLVERR. Tag records freed at hand-off cannot be written again, and tag records kept in the buffer fill it while the queue is stopped, so the next aborting queue and every fetch wait forever. The same holds without an error when a queue whose stream is already stopped is aborted before another.
     - high
     - Built. Tag entries are freed at hand-off. A failed tag record stops the queue's stream, drops its unsent tag entries, sets SQ_CONS back to the first tag job whose record did not complete and gives its share to the other aborting queues. After the resume those descriptors are read again, each record with the GEN of the new read. An abort of a queue whose stream is stopped issues no tag read.
     - Top-level ``abort_tag_slverr`` fails a burst of tag records while a second queue aborts, checks the second settle against 3,000 cycles, then rewrites CQ_BASE and resumes, and runs a second part that aborts a stopped queue before another. ``test-unit-sched`` rewinds after failed tag records.
   * - T2
     - Small build: all four queues with full rings are aborted by writes at cycles 0, 2, 4 and 6. With the tag reads holding entries from the read to the write response (about 230 cycles), 248 descriptors need about 3,560 cycles.
     - high
     - Built. Entries are freed at hand-off, and up to four aborting queues read at once, each in its own share of 16 entries.
     - Top-level ``abort_four`` on both builds (each settle at most 3,000 cycles) and ``abort_all``, which aborts every queue of the build at once and reports the settle of each, which has no limit.
   * - T3
     - Queue 1 with a full ring is aborted. Its last tag group is issued with 14 records unwritten and nothing of the queue in the job table, so ABORTING clears, PAUSED sets, STATUS shows 0 in flight, and a RING_SIZE write is accepted while the last records land in the resized ring.
     - high
     - Built. A job is in flight from the issue of its descriptor read until its record completes, from the job table or the tag buffer, and that count decides ABORTING, PAUSED, STATUS and the refusal of SQ_BASE and RING_SIZE writes.
     - Top-level ``abort_inflight`` holds the last record responses and polls STATUS and writes RING_SIZE and SQ_BASE until the last B handshake.
   * - T4
     - Queue 5 combines, buffer 17 holds an abandoned valid sequence, and descriptors 40 (COMB_FIRST), 41 and 42 become tag reads. The tag buffer kept no COMB_FIRST or COMB_BUF, so contents-valid was not cleared and a restarted sequence without COMB_FIRST added the old sums.
     - medium
     - Built. Tag entries keep COMB_FIRST, COMB_BUF and the combining enable, and the hand-off raises the same clear as a table entry.
     - Top-level ``abort_comb_tag``: the restarted sequence without COMB_FIRST decodes as the model decodes its own LLRs alone.
   * - T5
     - Queues 1 and 2 are aborted together. Queue 1's tag reads reach SQ_PROD and firmware rings its doorbell with 8 more, so queue 1 never finishes or starves queue 2.
     - medium
     - Built. A doorbell while the queue is ABORTING is refused and logged like any refused doorbell, so the work of each abort is fixed at its command.
     - Top-level ``abort_doorbell`` checks the refusal, DB_REFUSED and the log entry, with queue 2's settle at most 3,000 cycles.
   * - U1
     - Queue 2 combines and is aborted. Its COMB_FIRST descriptor for buffer 5 becomes a tag record, clears buffer 5 at hand-off, and the record's write gets SLVERR. Queue 3 then runs a whole sequence on buffer 5. Queue 2's ring is rewritten and resumed, the descriptor is read again, and its record clears buffer 5 a second time, so queue 3's next repetition combines with zeros.
     - high
     - Built. The clear of an aborted COMB_FIRST descriptor is raised once. A record that raised it at an earlier hand-off raises none when it is read again, and an entry dropped before its hand-off raises it at its first.
     - Top-level ``abort_comb_reread`` makes the case above and checks queue 3's combined LLRs against the model, then drops a COMB_FIRST entry whose write-back is held and checks that a restart without COMB_FIRST sees zeros. ``test-unit-sched`` fails a second clear of one descriptor and checks that a rewound record still shows COMB_VALID 0.
   * - U2
     - All sixteen queues of the large build are aborted at once. Shares go to the lowest-numbered waiting queue, so queue 15 waits for fifteen others and settles at about 9,800 cycles, and a queue aborted later but numbered lower overtakes it.
     - medium
     - Built. A free share goes to the waiting queue whose abort was written first, from an order matrix set by the abort writes.
     - Top-level ``abort_all`` writes its aborts from the highest queue down, checks that the shares follow the order of the writes and reports each queue's settle. ``test-unit-sched`` checks every fetch pick against a reference that gives the shares in the order of the abort writes, and ``make formal`` checks share ownership and order to a depth of 19 cycles.
   * - U3
     - The last ABORTED record of a queue is written, but an engine still holds a skipped job of that queue until another queue's decode ends. ABORTING stays set and firmware cannot resume, while the settle figure stopped at the record.
     - medium
     - Built. An engine that walks the decoding tree of a job releases a complete buffered job of an aborted queue as a recall without waiting for the end of that decode, and the scheduler ends the job ABORTED at the recall. ABORTING still waits for another queue's decode when the aborted job is found after that decode's tree walk: it is skipped once that decode's final choice, traceback and payload write have ended (interface specification section 17.2, README known issues). The settle is measured to the later of the last record's B response and the clearing of ABORTING.
     - Every settle test measures both ends and checks the later against 3,000 cycles. Top-level ``abort_skip`` aborts jobs waiting behind N = 1,024 decodes of another queue at the build's largest L, ``abort_skip_long`` a full ring behind decodes of about 4,800 cycles, and ``abort_skip_refused`` and ``abort_skip_refused_short`` a combining ring whose first jobs construction refuses. ``test-unit-engine`` checks that a waiting job of an aborted queue behind a running decode (complete, with a bad header or still being written) is dropped within 4 cycles, and sweeps the abort across a short decode. ``test-unit-sched`` aborts queues with a job dropped behind another queue's decode, and ``make formal-sched`` proves to 19 cycles that a dropped job is not dispatched again and that its records are ABORTED.
   * - X1
     - With ``mrn_sc`` a hard block, the list unit's wait for the search result is a stall that leaves the block and comes back into every path's stage enables. A registered stall would let the datapath and the selection unit finish a fork step before the list unit has chosen.
     - high
     - Dropped with the whole-block layout. In the flat design the controller waits on the list unit's idle flag, which is a register.
     - None, the layout it concerns is not made.
   * - X2
     - A die of 7 mm by 7 mm is 49 mm², which the large build's 43.9 mm² of cells cannot fill at a routable density, and blocks abstracted on every layer cut off the routes between units.
     - medium
     - Dropped with the whole-block layout.
     - None, the layout it concerns is not made.
   * - X3
     - The stock flow's block rule waits for a typical-corner model that a run at the slow and fast corners never writes, so every top-level call lays ``mrn_sc`` out again.
     - medium
     - Dropped with the whole-block layout.
     - None, the layout it concerns is not made.
   * - X4
     - A block's supply straps on the top metals are blocked in its abstract, and the stock grid has no macro grid, so the engines would be left unpowered without a supply check of the assembled layout noticing.
     - high
     - Dropped with the whole-block layout.
     - None, the layout it concerns is not made.
   * - X5
     - Large build: the majority gate at the start of the fetch pick and of the retire point, which met the clock by 0.106 ns after synthesis, drives both paths negative.
     - high
     - Built. The capture's GEN increment is formed per queue ahead of the queue select, the descriptor address rebuild adds the ring slot to six bits and selects an upper part incremented ahead, the job table's recall counts take each engine buffer's entry looked up ahead, the retire point matches each share's owner against the entries ahead and falls back to its idle offers on no pick. No capture, fetch, commit or retire offset moved.
     - ``make synth`` of both builds at four and three threads with the triplicated state (``syn/README.rst`` section 2 gives the figures and any miss).
   * - X6
     - Tests and proofs upset copies through their own version of the triplicated register, so a fault that reads copy 0 alone, or reloads a held copy from itself, passes every test, while in orbit every upset of copy 0 reaches the logic.
     - high
     - Built. Each copy is an instance of ``mrn_tmr_copy``, the only module that verification replaces. The top-level testbench builds take a copy of their own that a test can flip, so every upset runs through the shipped vote and rewrite.
     - ``make formal-tmr`` proves, unbounded, that one upset of one copy never changes the primitive's output or the voted array's read data and is gone a cycle later. Mutant rows on the vote and the rewrite run against that proof. ``upset_random`` and ``upset_directed`` upset copies under traffic at the top level.
   * - X7
     - An idle queue's active word holds a double error. At SCRUB_PERIOD = 16 the scrubber reads it every 256 cycles and logs, counts and interrupts each time, filling the error log in about 4,100 cycles and losing a later bus-error entry.
     - medium
     - Built. A per-queue report flag, set by the scrubber's report and cleared by a commit of the queue, allows one report per fault.
     - ``scrub_double_once`` holds a double error on an idle queue at SCRUB_PERIOD = 16 over at least ten walks and sees one SCRUB entry, one error interrupt and one count, then a second report after a new faulty commit. ``test-unit-csr`` checks the same at the register block.
   * - X8
     - A commit whose write lands in the cycle of the scrubber's read is outside both cancel windows, so the scrubber writes back the older corrected word, and later jobs report the new generation while running the old list size.
     - medium
     - Built. A commit of the queue that takes effect in the cycle of the scrubber's read or of its check cancels the write-back, the count and the report.
     - ``scrub_commit_offsets`` commits at every offset from one cycle before the scrubber's read to one cycle after its write-back and checks ACTIVE_CTX, both counters and the context and GEN that a later job captures. ``test-unit-csr`` and the register block's checker check the cancel in every simulation.
   * - X9
     - An upset in a shadow context or a ring pointer of ``mrn_csr`` reaches protected state. A commit stores a flipped combining enable as a clean word, and a flipped producer index makes the scheduler run 32 stale descriptors.
     - medium
     - Built. On the large build every register of the register block other than the active context words is triplicated.
     - ``upset_random`` upsets random copies of random registers of the scheduler and the register block under random traffic with pause, commit, abort and engine offline, and ``upset_directed`` upsets the shadow contexts and ring indexes while they are in use. The scoreboard checks every job, and STAT_UPSET must equal the number of upsets.
