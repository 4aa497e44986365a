=====================================
maroon-scl interface specification
=====================================

1. Design
=========

maroon-scl encodes and decodes 5G NR polar codes for a satellite payload. It is
one synchronous block on one clock with one active-low synchronous reset. A
host programs it through an APB4 slave and places descriptors in per-queue
rings in system memory. The block reads descriptors, payloads and LLRs over an
AXI4 master with 128-bit data, and writes codewords, decoded payloads,
combining buffers and completion records over the same master.

Five operations exist. ENC_DCI, ENC_BCH and ENC_UCI run in the shared encoder.
DEC_UCI and DEC_DCI run in a decode engine, which performs CRC-aided
successive-cancellation list decoding after rate recovery. Every accepted job
posts exactly one completion record.

The chain follows 3GPP TS 38.212 clauses 5.1, 5.3.1, 5.4.1, 6.3.1.2 to 6.3.1.4,
7.1.4 to 7.1.5 and 7.3.2 to 7.3.4. Conventions not fixed by the standard follow
py3gpp 0.6.0 (an LLR is positive for bit 0, a hard decision on an LLR of
exactly 0 gives 0).

2. Builds
=========

Both builds come from one RTL tree. The table below lists the values that
differ, and the two protection features of sections 7.4 and 19.

=========================== ======= =======
Parameter                   Large   Small
=========================== ======= =======
Queues (NQ)                 16      4
Decode engines (NE)         2       1
Maximum list size           8       4
Processing elements a path  32      16
Combining buffers (NB)      64      16
Job table entries           16      8
Interrupt groups (NG)       4       2
Triplicated state           yes     no
Context scrubbing           yes     yes
=========================== ======= =======

Register fields sized by these values read as zero above the build's count,
and writes to them are ignored.

3. Ports
========

The ports of ``mrn_top`` are listed below. AXI signals carry the prefix
``m_axi_`` and the suffix ``_o`` for outputs and ``_i`` for inputs.

============== ===== ===== ===================================================
Port           Dir   Width Description
============== ===== ===== ===================================================
clk_i          in    1     Clock, 80 MHz
rst_ni         in    1     Synchronous reset, active low
psel_i         in    1     APB select
penable_i      in    1     APB enable
pwrite_i       in    1     APB write
paddr_i        in    12    APB byte address
pwdata_i       in    32    APB write data
pstrb_i        in    4     APB write strobes (ignored, full words only)
pprot_i        in    3     APB protection (ignored)
prdata_o       out   32    APB read data
pready_o       out   1     APB ready
pslverr_o      out   1     APB error
m_axi_aw*      out   ...   AXI4 write address (ID 4, address 32, len 8, size, burst, cache, prot)
m_axi_w*       out   ...   AXI4 write data (data 128, strobe 16, last)
m_axi_b*       in    ...   AXI4 write response (ID, response)
m_axi_ar*      out   ...   AXI4 read address (ID 4, address 32, len 8, size, burst, cache, prot)
m_axi_r*       in    ...   AXI4 read data (ID, data 128, response, last)
irq_o          out   NG    Completion interrupt per group, level
irq_err_o      out   1     Error interrupt, level
============== ===== ===== ===================================================

4. Clock and reset
==================

The block has one clock and one reset domain. Its reset is also the reset of
its APB and AXI interfaces, so the interconnect and memory resets with it and
no transaction survives a reset on either side. While ``rst_ni`` is low the
block drives ``m_axi_arvalid_o``, ``m_axi_awvalid_o`` and ``m_axi_wvalid_o``
low, holds ``m_axi_rready_o``, ``m_axi_bready_o`` and ``pready_o`` low, and
holds ``irq_o`` and ``irq_err_o`` low. Every register returns to its reset
value. The first APB access in the first cycle after reset is served, and a
doorbell written then is acted on.

5. Register map
===============

5.1 Access rules
----------------

Every register is 32 bits wide at a word address. A field without a stated
reset value resets to 0. Accesses complete with no wait state except
statistics reads, which take exactly two. Reads of unused addresses return 0
and writes to them are ignored. ``pslverr_o`` is asserted only for the refused
writes named below.

The block registers the address of every access in its setup phase (PSEL
high, PENABLE low), and ``prdata_o`` is selected by that registered address.
A read of any register outside the statistics returns the value the register
holds in the access cycle, the cycle in which the read completes. It
therefore shows every write that completed before that cycle and every
change of state up to the clock edge that starts it. Statistics reads sample
their counter in a later cycle, given in section 5.4. An access must keep its
address and direction from the setup phase to its completion, as APB4
requires.

Only the access phase of a read acts, never its setup phase. The one read
with a side effect is a STAT_BUSY_LO read, which copies bits 47:32 of its
engine's count into STAT_BUSY_HI in the cycle in which it samples the low
word. A write to a statistics address other than STAT_CLEAR has no effect.

5.2 Global registers
--------------------

The global registers are listed below.

========= ============== ====== ==========================================================
Offset    Name           Access Fields
========= ============== ====== ==========================================================
0x000     ID             RO     [7:0] NQ, [11:8] NE, [15:12] maximum L, [23:16] PEs a path,
                                [29:24] job table entries, [30] context scrubbing present,
                                [31] triplicated state present (section 19)
0x004     ENG_CTRL       RW     [e] engine e offline (1) or online (0), reset 0, section 17.3
0x008     ENG_STATUS     RO     [e] DECODING, [8+e] OFFLINE_IDLE of engine e, section 17.3
0x00C     AGE_LIMIT      RW     [15:0] age promotion limit in cycles, 0 disables, reset 2048
0x010     COMB_BASE      RW     [31:4] base address of combining buffer 0, [3:0] read 0
0x014     COMB_INV       WO     [5:0] buffer whose contents-valid bit is cleared
0x018     ECC_INJECT     RW     [21:0] bits flipped in the next context RAM write, then cleared
0x01C     ECC_COUNT      RW     [15:0] corrected errors, [31:16] uncorrectable errors,
                                saturating, any write clears both
0x020     IRQ_STATUS     W1C    [g] group g pending, [16] error interrupt pending, reset 0
0x024     IRQ_ENABLE     RW     [g] group g enabled, [16] error interrupt enabled, reset 0
0x028     LOG_STATUS     RW     [3:0] entries held, [8] overflow, write 1 to [8] clears it
0x02C     LOG_INFO       RO     head entry [3:0] code, [7:4] queue, [31:16] information
0x030     LOG_ADDR       RO     head entry address
0x034     LOG_POP        WO     any write removes the head entry
0x038     VERSION        RO     [15:8] major, [7:0] minor release, reads 0x0000_0102
0x040+8g  COAL_COUNT     RW     [7:0] completions that make group g signal, reset 0,
                                0 and 1 signal every completion
0x044+8g  COAL_TIMER     RW     [15:0] cycles from the first unsignalled completion
                                to a signal, reset 0, 0 disables the timer
0x060     SCRUB_PERIOD   RW     [15:0] cycles between scrubber reads, 0 stops the scrubber,
                                reset 0 (section 7.4)
0x064     SCRUB_COUNT    RW     [15:0] words corrected by the scrubber, [31:16] uncorrectable
                                words it reported, saturating, any write clears both
0x068     UPSET_STATUS   W1C    [0] an upset of a triplicated register was seen, reset 0
                                (section 19)
========= ============== ====== ==========================================================

5.3 Queue registers
-------------------

Queue q has the registers below at 0x400 + 0x40 * q.

======= ============== ====== ==========================================================
Offset  Name           Access Fields
======= ============== ====== ==========================================================
0x00    SQ_BASE        RW     [31:5] submission ring base, [4:0] read 0
0x04    CQ_BASE        RW     [31:4] completion ring base, [3:0] read 0
0x08    RING_SIZE      RW     [2:0] log2 of the entries of both rings, 1 to 6, 0 disables
0x0C    SQ_PROD        RW     [6:0] submission producer index (the doorbell)
0x10    SQ_CONS        RO     [6:0] submission consumer index
0x14    CQ_PROD        RO     [6:0] completion producer index
0x18    CQ_CONS        RW     [6:0] completion consumer index
0x1C    SHADOW_CTX     RW     [15:0] shadow context, layout in section 7.1
0x20    ACTIVE_CTX     RO     [15:0] active context after correction, the stored data bits
                              as they are when the word has an uncorrectable error
0x24    GEN            RO     [15:0] generation of the active context
0x28    CMD            WO     [0] commit, [1] pause, [2] resume, [3] abort,
                              [4] clear DB_REFUSED
0x2C    STATUS         RO     [0] PAUSED, [1] FETCH_STOPPED, [2] ABORTING,
                              [3] CPL_STOPPED, [4] DB_REFUSED, [15:8] jobs in flight
======= ============== ====== ==========================================================

STATUS[1] FETCH_STOPPED is set by a pause or abort command and cleared by
the resume, and it also reads 1 while the queue is paused, aborting or has
its completion stream stopped (STATUS[0], [2] and [3]).

A write to SQ_BASE or RING_SIZE while the queue has a job in flight or an
unconsumed completion record is refused with ``pslverr_o``. A write to
RING_SIZE sets all four indexes of the queue to 0. CQ_BASE may be written at
any time, and takes effect for the next record written.

5.4 Statistics
--------------

The statistics registers are listed below. Counters are cleared by reset and
by STAT_CLEAR, and saturate at their maximum. Reads take two wait states
(section 5.1).
Registers of a queue or engine above the build's count read 0.

=================== ============== ====== =====================================================
Offset              Name           Access Fields
=================== ============== ====== =====================================================
0x800+0x20q+4s      STAT_CPL       RO     [31:0] records of queue q with status s (0 to 4)
0xC00+8e            STAT_BUSY_LO   RO     [31:0] bits 31:0 of engine e's busy-cycle count
0xC04+8e            STAT_BUSY_HI   RO     [15:0] bits 47:32 captured by the last STAT_BUSY_LO
                                          read of engine e
0xC40               STAT_AXI_RD    RO     [31:0] read bursts that ended with an error
0xC44               STAT_AXI_WR    RO     [31:0] data write bursts with an error response
0xC48               STAT_AXI_CPL   RO     [31:0] record write bursts with an error response
0xC4C               STAT_UPSET     RO     [31:0] cycles with an upset of a triplicated register
0xC80               STAT_CLEAR     WO     [0] clear STAT_CPL, [1] clear STAT_BUSY,
                                          [2] clear STAT_AXI_RD, _WR and _CPL,
                                          [3] clear STAT_UPSET
=================== ============== ====== =====================================================

The busy-cycle counters are 48 bits wide, moved from 0xC00 + 4 * e so that
each engine has a low and a high word. A read of STAT_BUSY_LO copies bits
47:32 of the same count into the engine's STAT_BUSY_HI, so a low-word read
followed by a high-word read gives one consistent value. STAT_CLEAR does not
change STAT_BUSY_HI.

The events counted are given below.

============== =================================================================
Counter        Counted event
============== =================================================================
STAT_CPL       A record that completes (section 12.3), in its completion cycle.
               A burst of n records adds to the counters of its records'
               statuses in that one cycle.
STAT_BUSY      The cycle count (record word 2) of every job that engine e
               reports, added before the job's record is written. Every
               report counts, whether or not the job wrote a payload (a
               skipped or aborted decode, a job that failed before decoding,
               the rerun of a recalled job). A recalled run is not reported
               and adds nothing.
STAT_AXI_RD    A read burst that had SLVERR or DECERR on any beat, once per burst.
STAT_AXI_WR    A B handshake with SLVERR or DECERR on write IDs 1 and above.
STAT_AXI_CPL   A B handshake with SLVERR or DECERR on write ID 0.
STAT_UPSET     A cycle in which a copy of a triplicated register differs from
               another copy, counted two cycles later (section 19).
============== =================================================================

Let w be the cycle in which a STAT_CLEAR access completes. The cleared
counters start again from 0 in cycle w + 1, and an event that counts in cycle
w + 1 is kept, while one that counts in cycle w is cleared. A counter cleared
in the cycle of a burst of n records reads n afterwards, and a busy counter
cleared in the cycle of a job report holds that job's cycle count. Every
read whose access completes after cycle w returns the cleared counter. A
statistics read returns the counter as held in the second cycle of its access
phase (the last cycle with ``pready_o`` low), so events counted in that cycle
show in the next read. The AXI error counters follow the error log entries of codes
AXI_READ, AXI_WRITE and CPL_WRITE, and count also those that the log drops.

Errors of the context store are counted in ECC_COUNT (section 7.3), which
has its own clear. A write to ECC_COUNT that completes in cycle w clears it at
the end of cycle w, and an error counted in cycle w is kept.

6. Queues and rings
===================

6.1 Indexes and the doorbell rule
---------------------------------

Each queue has a submission ring of 32-byte descriptors and a completion
ring of 16-byte records, both with S = 2^RING_SIZE entries. Indexes are 7-bit
counters that wrap at 128, and index i addresses slot i mod S. Descriptor i is
at SQ_BASE + 32 * (i mod S) and its record at CQ_BASE + 16 * (i mod S).

The host owns SQ_PROD and CQ_CONS and the block owns SQ_CONS and CQ_PROD. A
write of value p to SQ_PROD is accepted when (p - SQ_PROD) mod 128 plus
(SQ_PROD - CQ_CONS) mod 128 is at most S. Otherwise it is refused: SQ_PROD
keeps its value, DB_REFUSED is set, the error log receives a DOORBELL entry
with p as its information, and ``pslverr_o`` is not asserted. The rule
guarantees a free completion slot for every accepted job, also at S = 64,
where a step of 64 from a full ring would otherwise look like no step. A
write of value c to CQ_CONS is accepted when (c - CQ_CONS) mod 128 is at most
(CQ_PROD - CQ_CONS) mod 128, and refused with ``pslverr_o`` otherwise.

A write to SQ_PROD while the queue is ABORTING is refused in the same way,
whatever its value, so that the work of an abort is fixed by the descriptors
accepted when it was commanded. The first access after the CMD write that
starts an abort already sees the queue ABORTING.

A job is accepted when its descriptor index lies between SQ_CONS and SQ_PROD.
SQ_CONS advances when the descriptor read is issued. Records are written and
CQ_PROD advances as section 12.3 gives.

6.2 Fetch order
---------------

A queue is eligible for a descriptor fetch while it is enabled, not paused or
aborting, holds accepted descriptors, has fewer than two fetched jobs waiting
for dispatch, is not held behind a combining lock, and its operation class has
room: a decode queue while fewer than two decode jobs per online engine wait
for dispatch, an encode queue while the encoder has room for its job. Among
eligible queues the highest priority wins, round robin within a priority. A
queue that has been eligible and unserved for more than AGE_LIMIT cycles is
promoted above every priority until it is served, oldest first.

The tag reads of an aborting queue (section 17.2) come ahead of this order.
A queue has a tag read to issue while it is aborting, holds a share of the
tag buffer with a free entry, has accepted descriptors left to read, and its
completion stream is neither stopped nor waiting for write results after a
stop. While any queue has a tag read to issue, no other queue is fetched,
promoted queues included. Other queues keep counting their age meanwhile, so
a queue that was promoted is served first once the tag reads end. The hold
starts and ends one cycle after the state that causes it. A fetch chosen
before the hold still advances its SQ_CONS, so when the state begins in cycle
s, SQ_CONS of every other queue keeps the value it has in cycle s + 2 while
the state lasts. A tag read takes no job-table entry and needs no class room.

7. Contexts and generations
===========================

7.1 Context layout
------------------

A context holds the settings below.

======= ============ ===========================================================
Bits    Field        Meaning
======= ============ ===========================================================
[0]     IS_DECODE    Operation class, 0 encode, 1 decode
[2:1]   LIST_LOG2    List size L = 2^LIST_LOG2
[5:3]   LLR_SHIFT    Arithmetic right shift of input LLRs
[6]     COMB_EN      Soft combining enabled
[8:7]   PRIO         Fetch priority, 3 highest
[10:9]  IRQ_GROUP    Interrupt group of the queue's completions
[15:11] reserved     Stored, no effect
======= ============ ===========================================================

7.2 Commit and capture
----------------------

A commit (CMD bit 0) copies SHADOW_CTX into the queue's active context and
increments its GEN by one, wrapping at 2^16. Let a be the cycle in which its
APB access completes (``psel_i``, ``penable_i`` and ``pready_o`` high). The
commit takes effect in cycle a + 1, and every later access reads the new
ACTIVE_CTX and GEN. Reset sets every active context, shadow context and GEN
to 0.

Let t be the cycle in which the last R beat of a descriptor's read is accepted
at the AXI port. The job captures its queue's active context and GEN in cycle
t + 2. A commit of that queue that takes effect in cycle t + 2 or earlier is
captured, and one that takes effect later is not. A commit is therefore
captured when its access completes in cycle t + 1 or earlier, and a commit
whose access completes in the capture cycle t + 2 is not. The captured word
is checked (section 7.3) in cycle t + 3, and the job enters the job table in
cycle t + 4 with the checked context, the GEN and the outcome of the checks
of section 8.3. These two cycles apply to every job alike and stall nothing.
The job runs to its end under the captured values, and its record carries
the captured GEN.

A commit writes one context word and stalls no other queue's capture, fetch
or dispatch. A commit that changes the list size, priority or combining of
its own queue changes that queue's later use of shared units.

7.3 Context protection
----------------------

The active contexts are stored with a SECDED code over 16 data bits (22 bits a
word). GEN is held apart from them. A single-bit error found at capture is
corrected for the job and counted in ECC_COUNT. A double-bit error gives the
job BAD_DESC, logs an ECC_DOUBLE entry, counts in ECC_COUNT and pauses the
queue. A set bit b of ECC_INJECT flips bit b of the next stored word (bits
[15:0] data, [21:16] check bits), after which ECC_INJECT reads 0. The stored
error stays until the next commit of that queue, unless the scrubber
corrects it first (section 7.4). ECC_INJECT applies to commits only, never to
a scrubber write-back.

7.4 Context scrubbing
---------------------

The scrubber reads the active context words in the background, one word every
P cycles, where P is the value of SCRUB_PERIOD, in queue order 0 to NQ - 1 and
around again. P = 0 stops it. A write of SCRUB_PERIOD whose access completes
in cycle w restarts the walk: with P not 0, the k-th read (k = 0, 1, 2 and on)
takes the word of queue k mod NQ in cycle w + (k + 1) * P. A read in cycle r
takes the word as it is stored in cycle r, which holds every commit that took
effect in cycle r - 1 or earlier. A write of SCRUB_PERIOD does not cancel a read that the
old period places in the cycle of its access. The word is checked in cycle r + 1 with the
same code as a capture, and its outcome acts at the end of cycle r + 1 as given
below.

============ ===========================================================================
Outcome      Action at the end of cycle r + 1
============ ===========================================================================
No error     None.
Single error The corrected word is written back with fresh check bits, and
             SCRUB_COUNT[15:0] counts one.
Double error The word is left as it is. When the queue's report flag is clear and
             the register block offers no DOORBELL entry in cycle r + 2, an error
             log entry of code SCRUB with the queue is offered in cycle r + 2,
             SCRUB_COUNT[31:16] counts one and the report flag is set. Otherwise
             nothing is reported, and a later read of the word reports it.
============ ===========================================================================

A commit of the queue that takes effect in cycle r or r + 1 cancels every
action of that read, so a committed word is never overwritten by an older one
and its old error is neither counted nor reported. A commit that takes effect
in cycle c clears the queue's report flag at the end of cycle c, so each
uncorrectable fault is reported once, and a new fault after a commit is
reported again. Reset clears every report flag. The scrubber never delays a
commit, a capture or an APB access, and a double error that a capture takes
gives BAD_DESC, an ECC_DOUBLE entry and a pause as in section 7.3, whether or
not the scrubber has reported it. A single error that a capture takes before
the scrubber has written it back is corrected for the job and counted in
ECC_COUNT as before.

8. Descriptors
==============

8.1 Layout
----------

A descriptor is 32 bytes, read as eight little-endian 32-bit words.

====== ======== ==========================================================
Word   Bits     Field
====== ======== ==========================================================
0      [3:0]    OP: 1 ENC_DCI, 2 ENC_BCH, 3 ENC_UCI, 9 DEC_UCI, 10 DEC_DCI
0      [8]      COMB_FIRST, first repetition of a combining sequence
0      [9]      COMB_LAST, last repetition of a combining sequence
0      [21:16]  COMB_BUF, combining buffer index
1      [15:0]   TAG, returned in the record
1      [31:16]  RNTI, DCI CRC mask
2      [10:0]   A, payload bits
2      [29:16]  E, rate-matched bits
4      [31:0]   IN_ADDR, payload (encode) or LLRs (decode), any byte address
5      [31:0]   OUT_ADDR, codeword (encode) or payload (decode), 16-byte aligned
====== ======== ==========================================================

Other bits and words are reserved and ignored.

8.2 Operations and limits
-------------------------

The operations and their parameter limits are given below. K is A plus the
CRC length.

======== ====== ========== ================================ ===================
OP       CRC    nmax       A                                E
======== ====== ========== ================================ ===================
ENC_DCI  24C    9          12 to 140                        K to 8192
ENC_BCH  24C    9          32                               864
ENC_UCI  6, 11  10         12 to 1012, below 360 if E>=1088 K + nPC to 8192
DEC_UCI  6, 11  10         as ENC_UCI                       as ENC_UCI
DEC_DCI  24C    9          as ENC_DCI                       as ENC_DCI
======== ====== ========== ================================ ===================

UCI uses CRC6 with three parity-check bits for 12 <= A <= 19 and CRC11 with
none for A >= 20. K, as used for N, the rate-matching mode and nPC_wm, does
not count parity-check bits. BCH ignores RNTI. DCI prepends 24 ones before its CRC and masks the last 16
CRC bits with RNTI (RNTI bit 15 on the first of them). BCH and DCI use the
input interleaver, UCI the channel interleaver.

8.3 BAD_DESC rules
------------------

A job gets BAD_DESC, and nothing is read or written for it but its record,
when any of the following holds:

1. OP is not one of the five operations.
2. OP is an encode and the context is a decode context, or the reverse.
3. The context word has an uncorrectable error.
4. OUT_ADDR is not 16-byte aligned.
5. A decode job's list size exceeds the build's maximum.
6. A combining job's COMB_BUF is NB or above.
7. A or E is outside the limits of section 8.2.
8. A combining job without COMB_FIRST finds its buffer valid with another
   (OP, A, E).

Rules 1, 2 and 4 to 6 add a BAD_DESC entry to the error log with the TAG as
information and the descriptor address, as rule 8 does (section 16). Rule 3
adds only the ECC_DOUBLE entry of section 7.3, and rule 7 adds none. Rule 8
is applied before rule 7.

9. Data formats
===============

A bit sequence of length M in memory occupies ceil(M/8) bytes, with bit i in
byte i/8 at bit position i mod 8. The block writes exactly those bytes
(strobes cover nothing else) and writes padding bits of the last byte as 0.
Encode input is the A-bit payload, encode output the E-bit codeword in
transmission order (after the UCI channel interleaver). Decode output is the
A-bit payload.

Decode input is E signed 8-bit LLRs in transmission order, one byte each,
positive for bit 0.

10. Code construction
=====================

10.1 Mother code length
-----------------------

N = 2^n with n = max(min(n1, n2, nmax), 5), where n2 = ceil(log2(8K)) and
n1 = ceil(log2 E) - 1 when E <= (9/8) * 2^(ceil(log2 E) - 1) and K/E < 9/16,
else ceil(log2 E).

10.2 Rate matching and frozen set
---------------------------------

Repetition applies when E >= N, puncturing when E < N and K/E <= 7/16, and
shortening otherwise. J is the subblock interleaver pattern of clause 5.4.1.1.
Pre-frozen positions are J(j) for j < N - E when puncturing or j >= E when
shortening and, when puncturing, also every u index below
ceil(3N/4 - E/2) if E >= 3N/4, else below ceil(9N/16 - E/4). The information
and parity-check set is the K + nPC most reliable of the remaining positions
below N, taken from the reliability sequence of clause 5.3.1.2. Parity-check
positions are placed as that clause gives: nPC = 3 for UCI with
12 <= A <= 19. When E - K + 3 > 192, nPC_wm = 1 and one of them is placed at
the position of minimum row weight among the K most reliable positions of the
set, the most reliable one on a tie. The others take the least reliable
positions of the set.

11. Decoding
============

11.1 Rate recovery
------------------

Every input LLR x becomes sat6(x >>> LLR_SHIFT), where >>> is an arithmetic
shift and sat6 clamps to [-32, 31]. For UCI the E values are first
de-interleaved by the inverse of the channel interleaver. For repetition the
value of transmission position k is added to subblock position k mod N at full
precision and the sum is clamped once to [-32, 31]. For puncturing, subblock
positions below N - E are 0, and for shortening, positions from E up are 31.
The subblock de-interleaver then places subblock position j at mother-code
position J(j).

11.2 Arithmetic
---------------

Internal LLRs are 8-bit and clamp to [-127, 127] (sat8). The decoder walks the
code tree in successive-cancellation order from the channel LLRs at the root.
For a node of 2m LLRs a with left-child decisions b:

* f(a_i, a_{i+m}) = s_i * min(``|a_i|``, ``|a_{i+m}|``), where s_i is -1 when exactly
  one of them is negative and +1 otherwise.
* g(a_i, a_{i+m}, b_i) = sat8(a_{i+m} + a_i) when b_i = 0 and
  sat8(a_{i+m} - a_i) when b_i = 1.
* The node's partial sums are (b_left xor b_right, b_right).

The hard decision HD(a) is 0 when a >= 0 and 1 otherwise.

11.3 Leaves and special nodes
-----------------------------

Construction marks the nodes of the tree as Rate-0 (all leaves frozen), Rate-1
(all information), repetition (all frozen but the last, which is
information), single parity check (the first frozen, the rest information) or
other. A two-leaf node with a frozen and an information leaf is a repetition
node. Each node is typed from its own leaves, also below a marked node. A node that holds a parity-check bit is other. Rate-0 nodes of any size
are marked. The other special kinds are marked only up to the build's
processing elements a path, and at L = 1 only Rate-0 and repetition nodes are
marked. The decoder stops at the first marked node on its way down.

The path metric is unsigned, 16 bits and saturating. Decisions and penalties
are as follows.

* Frozen leaf: decision 0, penalty ``|a|`` when a < 0.
* Information leaf: the two candidates 0 and 1 each add ``|a|`` when they differ
  from HD(a). At L = 1 the decision is HD(a).
* Parity-check leaf: the decision is the path's parity register bit y0, with
  penalty ``|a|`` when it differs from HD(a).
* Rate-0 node: all decisions 0, penalty the sum of ``|a_i|`` over a_i < 0.
* Repetition node: candidate v sets every bit to v with penalty the sum of
  ``|a_i|`` over HD(a_i) != v. At L = 1 the decision is HD(r), where r is formed
  by repeatedly replacing the vector with sat8(a_i + a_{i+m}) pairwise, in the
  order the g operations would use, until one value remains.
* Rate-1 node (L > 1): the path takes the hard decisions, then makes
  min(L - 1, size) fork steps over its least reliable positions in ascending
  (``|a|``, index) order, where each candidate keeps or flips that position and a
  flip adds ``|a|``.
* Single-parity-check node (L > 1): the path takes the hard decisions, and
  when their parity is odd flips its least reliable position and adds its
  ``|a|``. It then makes min(L, size) - 1 fork steps over the next least reliable
  positions in ascending (``|a|``, index) order, where a flip of position i also
  flips the least reliable position and adds ``|a_i|`` plus or minus the least
  reliable ``|a|`` so that the parity stays even.

The numbers of Rate-1 and single-parity-check fork steps follow the
context's L, not the number of paths active. A fork-step candidate that keeps
its bit counts as bit value 0 and one that flips it as 1.

At L = 1 an information leaf adds nothing to the metric, and a repetition
node adds the penalty of the value it decides.

The parity register of clause 5.3.1.2 is kept per path. It rotates on every u
index, frozen ones included. The bit of an information position is XORed in
after the rotation, and a parity-check leaf takes y0 after its rotation and
leaves the register as it is. Special nodes step through their u bits (the
node's decided bits times G) in leaf order.

For DEC_DCI the CRC is checked through syndrome columns. The column of a
payload bit is the CRC remainder of that bit alone, the column of CRC bit i
has bit 23 - i set, and the initial syndrome is the register after 24 ones
followed by A zeros. A path passes when its syndrome ends at RNTI.

11.4 List management
--------------------

The list starts with one path in slot 0. At a fork step each active path
yields two candidates. When at most L candidates exist all survive, otherwise
the L with the smallest metrics survive. Survivors take slots 0 upwards in
ascending order of (metric, parent slot, bit value), which also decides ties.

11.5 Final choice
-----------------

A path passes when its CRC holds, for DCI with the RNTI mask of the
descriptor. The winner is the passing path with the smallest metric, the
lowest slot on a tie, and the job's status is OK. When no path passes, the
path with the smallest metric is reported with CRC_FAIL. The record carries
the winner's metric, and its payload is written.

12. Completion records
======================

12.1 Layout
-----------

A record is 16 bytes, four little-endian 32-bit words.

====== ======== ================================================================
Word   Bits     Field
====== ======== ================================================================
0      [15:0]   TAG of the descriptor, 0 when the descriptor read failed
0      [18:16]  STATUS: 0 OK, 1 CRC_FAIL, 2 ABORTED, 3 BAD_DESC, 4 AXI_ERR
0      [19]     COMB_VALID, contents-valid of the job's combining buffer after it
0      [23:20]  Queue
0      [30:24]  Descriptor index
1      [15:0]   Captured generation
1      [31:16]  Winning path metric for a decode that ends OK or CRC_FAIL, else 0
2      [31:0]   Cycles the job occupied its engine or the encoder
3      [31:0]   0
====== ======== ================================================================

12.2 Status
-----------

OK and CRC_FAIL come from a decode that ran, and OK from an encode. ABORTED,
BAD_DESC and AXI_ERR take precedence over them in that order. A job's record
is written only after every data write of the job has its write response.

12.3 Record writes
------------------

Records of one queue are written in index order. Consecutive records of a
queue that are ready together are written as one burst on write ID 0, with
one 16-byte beat a record. A burst holds at most 16 records and never
crosses a 4 KB boundary or the end of the ring, where the next record goes
to slot 0. The block chooses where bursts split, and a testbench must accept
any split that keeps these rules and the rule for the records of a tag read
in section 17.2. Records of different queues are written as
section 18 gives.

Let b be the cycle of a burst's B handshake at the AXI port. A burst completes
when its response is OKAY and its first record is the one at CQ_PROD, so that
no earlier record of the queue is still owed. Every record of a completing
burst is complete in cycle b + 1: CQ_PROD passes all of its slots, the records
count for interrupts (section 13.1) and statistics (section 5.4), and a
CQ_PROD read that completes in cycle b + 2 or later returns the new value. A
burst with an error response does not complete, and section 15.2 applies from
its first record. Bursts of the same queue issued after it do not complete
either, whatever their response, and their records are written again after
the queue resumes.

13. Interrupts
==============

13.1 Completion interrupts
--------------------------

A record counts for the interrupt group named by IRQ_GROUP in the context
that its job captured, in the cycle in which it completes (section 12.3). A
record whose write failed does not count, and it counts when its rewrite
completes. A commit that moves a queue to another group therefore changes
only the group of jobs captured after it. Records already counted, or
captured before the commit, stay with the old group and are signalled by it.
On the small build the group is IRQ_GROUP modulo 2, so values 2 and 3 name
groups 0 and 1.

Each group has a count C of its records not yet signalled, reset to 0, and a
timer. In a cycle in which n of its records complete, with T equal to
COAL_COUNT[g], or 1 when COAL_COUNT[g] is 0, the group acts as follows.

1. When C + n is at least T, the group signals, C becomes 0 and the timer
   stops.
2. Otherwise C becomes C + n. When C was 0 and COAL_TIMER[g] is not 0, the
   timer starts with the value of COAL_TIMER[g].

A timer started in cycle s with value V expires in cycle s + V, and the group
then signals, C becomes 0 and the timer stops. Records that complete in the
expiry cycle are signalled with it. A signal sets IRQ_STATUS[g] at the end of
its cycle, so a read that completes one cycle later returns it set. For a
record with threshold 1 and its B handshake in cycle b, IRQ_STATUS[g] reads 1
from cycle b + 2.

``irq_o[g]`` is registered from IRQ_STATUS[g] and IRQ_ENABLE[g]: in cycle t + 1
it equals their AND as held in cycle t. It therefore rises in cycle b + 3 for
the record above. After an IRQ_ENABLE write that completes in cycle w it
changes in cycle w + 2, and after an IRQ_STATUS acknowledge in cycle w + 3.

Firmware acknowledges group g by writing 1 to IRQ_STATUS[g]. A write that
completes in cycle w clears the bit at the end of cycle w + 1, so a signal
in cycle w or earlier is acknowledged by it. When the group signals in cycle
w + 1 the bit stays set, so no signal is lost. A read whose access completes
after cycle w returns the bit cleared unless the group signalled in or after
cycle w + 1. The acknowledge does not change C or the timer, so records
counted but not yet signalled are signalled later by the threshold or the
timer. Every record that counts is signalled exactly once, by the first signal
of its group in or after its count cycle.

A write to COAL_COUNT or COAL_TIMER takes effect in the next cycle. A new
threshold is compared at the group's next completion, so lowering it below C
does not signal by itself. A running timer keeps the value it started with.
With COAL_TIMER 0 and a threshold of 2 or more, records below the threshold
wait for further completions of the group, and firmware that needs them must
poll CQ_PROD.

13.2 Error interrupt
--------------------

The error interrupt is never coalesced. IRQ_STATUS[16] is set at the end of
every cycle in which an entry is offered to the error log (section 14), also
an entry that the log drops. For a refused doorbell whose access completes in
cycle w it reads 1 from cycle w + 2, and for a SCRUB entry of a read in
cycle r (section 7.4) from cycle r + 3. For AXI error responses and context
errors it is set within 16 cycles of the B handshake, the last R beat or the
capture. It is acknowledged as in section 13.1, and an entry offered in cycle
w + 1 of an acknowledge that completes in cycle w keeps it set.
``irq_err_o`` follows IRQ_STATUS[16] and IRQ_ENABLE[16] one cycle later, as
``irq_o`` does.

14. Error log
=============

The error log holds up to 8 entries in arrival order. An entry that finds it
full is dropped and sets the overflow flag. The codes are: 1 DOORBELL,
2 ECC_DOUBLE, 3 AXI_READ, 4 AXI_WRITE, 5 CPL_WRITE, 6 BAD_DESC, 7 SCRUB. AXI
entries carry queue 0, the burst's AXI ID as information and the failing
transaction's address. A SCRUB entry carries the queue, with information and
address 0. Entries offered in one cycle are stored in the order csr (DOORBELL
or SCRUB), scheduler (ECC_DOUBLE, BAD_DESC), DMA (AXI_READ, AXI_WRITE,
CPL_WRITE). A pop in the same cycle frees its entry for the entries of that
cycle.

15. AXI behaviour
=================

15.1 Transactions
-----------------

Every transaction uses INCR bursts of 16-byte beats (AxSIZE 4) with AxCACHE
and AxPROT 0. A burst has at most 16 beats and never crosses a 4 KB boundary.
At most 16 read and 8 write transactions are outstanding. Each client has its
own ID, so responses of one client arrive in order, and responses of
different IDs may be reordered.

============ ============= ======================================
ID           Channel       Client
============ ============= ======================================
0            read          descriptor fetch
1            read          rate recovery (LLRs, combining buffers)
2            read          encoder payload
0            write         completion records
1            write         combining write-back
2            write         encoder codewords
3 + e        write         payload of engine e
============ ============= ======================================

Reads may start at any byte address and cover the 16-byte words that hold the
requested bytes. Write data beats follow the order of their addresses.

15.2 Errors
-----------

An SLVERR or DECERR response on a job's read or write gives the job AXI_ERR
and an error log entry. A descriptor read with an error gives AXI_ERR with TAG
0. A failed completion-record write stops the queue's completion stream at the
first record of the failed burst: CQ_PROD does not pass it, the queue pauses,
CPL_STOPPED is set and a CPL_WRITE entry is logged. The host may rewrite
CQ_BASE and resume the queue, which rewrites the failed record and continues.

16. Soft combining
==================

Combining buffer b has two 1,024-byte slots at COMB_BASE + 2048 * b and
COMB_BASE + 2048 * b + 1024, holding N mother-code LLRs as signed bytes. A
buffer has one owner at a time, a current slot, a contents-valid bit and the
(OP, A, E) of its sequence. A decode job of a queue with COMB_EN takes the
lock of COMB_BUF before dispatch. The job's parameters are stored when
COMB_FIRST is set or contents-valid is clear, and checked against the stored
ones otherwise. The job reads the current slot (zeros when contents-valid is
clear or COMB_FIRST is set), adds its own recovered LLRs, clamps to [-32, 31],
decodes the sum and writes it to the other slot unless COMB_LAST is set. At
retirement with OK or CRC_FAIL the current slot flips and contents-valid is
set, or cleared after COMB_LAST. A job that ends otherwise leaves the buffer
as it was, except that a COMB_FIRST job clears contents-valid. A job refused
under rule 8 of section 8.3 leaves the buffer as it is, and its record has
COMB_VALID 1. The refusal also adds a BAD_DESC entry to the error log with the
descriptor TAG as its information and the descriptor address. COMB_INV clears
contents-valid of a buffer without an owner. Reset clears contents-valid and
makes slot 0 the current slot of every buffer. A combining sequence must use
one queue.

17. Pause, abort and engine offline
===================================

17.1 Pause
----------

Pause stops fetching from the queue after any descriptor read already
issued. Jobs already fetched complete normally, and PAUSED is set when none
of the queue's jobs is in flight. For a pause whose access completes in cycle
p, SQ_CONS keeps the value it holds in cycle p + 3. Resume restarts fetching.

17.2 Abort
----------

Abort stops fetching, marks every job of the queue in flight, and then reads
the queue's remaining accepted descriptors for their tags. Every such job is
retired once with ABORTED, in index order, and the queue is left paused with
SQ_CONS equal to SQ_PROD. A job is in flight from the issue of its
descriptor read (the step of SQ_CONS) until its record completes (section
12.3), whether the job held a job-table entry or was read for its tag.
A decode whose payload write has been requested when the abort comes
completes that write before its ABORTED record. No other aborted decode
writes its payload.

The abort marks only jobs whose record has not yet been handed to the
completion writer. A record that is written again after a failed record
write (section 12) keeps the status, COMB_VALID, metric and cycle count of
its first hand-off, so a combining job whose slot flipped at that hand-off
is never reported ABORTED.

The descriptors that the abort reads hold no job-table entry. They go into
a tag buffer of 64 entries, split into four shares of 16, on both builds.
An aborting queue with descriptors left to read and a running completion
stream takes a free share and keeps it until it has read and handed off all
of them. When several queues wait, a free share goes to the queue whose
abort was written first, so each abort waits only for aborts written before
it. Up to four queues therefore read at once, and a fifth waits for a
share. The tag reads come
ahead of every other queue's fetch (section 6.2), so jobs of other queues,
whatever their priority or age, cannot hold the abort back.

The tag reads of consecutive descriptors are merged into reads of up to four
descriptors (128 bytes), which never pass the end of the ring or the free
entries of the queue's share. Each job of such a read captures its context
and GEN as section 7.2 gives, with t the cycle of the second R beat of its
own descriptor, and its record carries that GEN and that context's
IRQ_GROUP. A tag read is not checked against section 8.3. An error response
on a beat of a tag read gives TAG 0 in the record of the descriptor that
beat carried, and only in that record: the other descriptors of a merged
read keep their tags. Every record of the read has status ABORTED and a
metric and cycle count of 0. Its COMB_VALID is contents-valid of the job's
combining buffer after it, as section 12.1 gives, which is 0 for a
COMB_FIRST job (below).

The records of a tag read are handed to the completion writer once every
descriptor of the read has arrived and every earlier job of the queue has
been handed off, one record a cycle, and the completion writer keeps them in
one burst. Two consecutive records of one tag read are therefore always
consecutive beats of one burst, except in the cases below.

* The burst that holds the first record already holds 16 records.
* The second record is the first slot of a 4 KB page of the completion ring.
* The two records have different IRQ_GROUP, because a commit between their
  captures changed the queue's interrupt group.

Records of consecutive tag reads of a queue, and the queue's records from
the job table, may share a burst with them or not, as section 12.3 allows.
A run of tag records of one queue holds at most 16 records before records of
other queues are started again (section 18).

A decode job of the queue that waits in a complete input buffer of an engine
during the abort, not yet taken for decoding, is not decoded. An engine that
walks the decoding tree of a job of another queue releases the aborted job's
buffer without waiting for the end of that decode, once the buffer is
complete, which for a job refused by construction is once its header has
arrived. Any other engine skips the job as soon as it has reported the job
before it, so an idle engine skips it at once. The job's record has status
ABORTED and a metric and cycle count of 0. It may be written before the
engine releases the buffer, once rate recovery has finished with the job,
and nothing of such a job is written after its record. The queue stays
ABORTING until the engine has released the buffer, although the job no
longer counts among the jobs in flight of STATUS once its record is written.
Firmware waits for ABORTING to clear before it resumes the queue.

An engine takes the job of its other input buffer for decoding once it has
ended the tree walk of the job before it, unless the job's queue is aborting
then. A job that an engine has taken for decoding is a running decode, also
while the engine still finishes the final choice, traceback and payload
write of the job before it. It stops once those have ended, and its record,
with status ABORTED, a metric of 0 and the cycles it counted, holds back the
later records of the queue.

During the abort STATUS shows the fields below.

============== ================================================================
Field          Value during an abort
============== ================================================================
ABORTING       Set from the cycle after the abort's APB write until SQ_CONS
               equals SQ_PROD, every job of the queue has completed its
               record and no engine still holds an aborted job of the queue
PAUSED         Clear while ABORTING is set, and set in the cycle ABORTING
               clears
jobs in flight SQ_CONS - CQ_PROD mod 128, which counts the tag reads from
               their issue until their records complete
CPL_STOPPED    Set by a failed record write, tag records included
============== ================================================================

After the burst that completes the last record of the queue, ABORTING clears
and PAUSED sets within 32 cycles of that burst's B handshake, unless an
engine still holds an aborted job of the queue. A write to SQ_BASE or RING_SIZE is refused
while the queue has a job in flight, so it is refused during the whole abort
(section 5.3).

Doorbells are refused while ABORTING is set (section 6.1). Firmware rings
the doorbell again after ABORTING has cleared and the queue has been resumed.

A failed write of a tag record stops the queue's completion stream as any
failed record does (section 15.2). The queue then drops its tag entries that
were not yet handed off, gives up its share once its tag reads in flight have
returned, and sets SQ_CONS back to the index of its first tag job whose
record has not completed, which is the first failed tag record, or the first
dropped entry when the failed record came from the job table. The other
aborting queues take the share. An abort of a queue whose stream is already
stopped issues no tag read and holds no other queue. After the resume, once
every record of the queue handed to the completion writer has its write
result, the records of the job table are written again and the descriptors
from SQ_CONS are read again. Each record of a descriptor read again carries
the GEN and IRQ_GROUP of that read, which can differ from those of the
failed record after a commit. The abort settles only after the resume.

An abort settles within 3,000 cycles of its APB write. The settle time is
measured from the APB write of the abort to the later of the B handshake of
the last ABORTED record of the queue and the cycle in which ABORTING clears,
for a full 64-entry ring with jobs of the queue
in every unit, at the build's largest L and 100-cycle memory latency. It
holds under any traffic on other queues, and for each queue when up to four
queues with full rings are aborted by consecutive APB writes, each measured
from its own write. The settle of all sixteen queues of the large build
aborted at once with full rings has no limit and is measured and reported.

A COMB_FIRST job of a combining queue that is aborted before it holds its
buffer's lock (a job still waiting, or one whose descriptor the abort read)
clears contents-valid of that buffer. The clear is raised at the hand-off of
the job's record, also for a record from the tag buffer, which keeps
COMB_FIRST, COMB_BUF and COMB_EN of its descriptor and context. The buffer
is cleared at once when it has no owner then, and otherwise when its owner
releases it, whatever that owner's status. The aborted job's record has
COMB_VALID 0, and so has the record of an owner whose release applies the
clear. A COMB_FIRST job aborted while it holds the lock clears
contents-valid at its release, as section 16 gives. A COMB_FIRST descriptor
whose COMB_BUF is NB or above (possible only for a tag read, which is not
checked against rule 6) names no buffer and clears none. A tag read whose
descriptor beat had an error response clears nothing.

The clear of an aborted COMB_FIRST descriptor is raised once for its abort.
A tag record that raised it at its hand-off raises none when its descriptor
is read again after a failed tag-record write, so a sequence that another
queue started on that buffer in between keeps its contents. A tag entry that
was dropped before its hand-off raises the clear at its first hand-off.

17.3 Engine offline
-------------------

ENG_CTRL bit e takes engine e offline. From the cycle after the ENG_CTRL
write no job is dispatched to the engine. A job chosen for dispatch in the
cycle of the write still goes to that engine, and is recalled like the jobs
below.

A job dispatched to an offline engine that has not started decoding is
recalled when its input buffer is complete. A recalled job gets no record
at that point. It keeps its captured context and GEN, its combining lock and
its place among waiting jobs by fetch order, and it is dispatched again to an
online engine, where construction and rate recovery run again. A combining
job reads the same current slot again and writes the same other slot, so the
rerun gives the same sums. Nothing of the recalled run reaches its record. A
job that fails before decoding (BAD_DESC in construction, AXI_ERR in rate
recovery) ends with its record as usual, also while its engine is offline.
A combining job whose rate-recovery report is AXI_ERR (its write-back got an
error response after its LLRs were handed over) and whose engine is offline
when its input buffer is complete is not decoded again: it retires with
AXI_ERR, and releases its buffer's lock without a flip (section 16, a job
that ends otherwise). A decode already running finishes normally. An engine
put back online before a job's input buffer is complete decodes that job.

An engine takes one job at a time. A job whose input buffer is complete
while its engine still decodes an earlier job waits for that decode to end.
Its recall, or its decode, is then decided by ENG_CTRL as it is in the cycle
that decode ends: an engine put back online before then decodes the job and
recalls nothing, and an engine taken offline before then recalls it.

Jobs of one queue are dispatched in index order, except that a recalled job
is dispatched again after younger jobs of its queue that left before the
recall. Records stay in index order in every case. With no engine online,
decode jobs wait, a decode queue is not eligible for fetch (section 6.2
counts recalled jobs among the waiting ones), and encode jobs run on. Every
job completes once after an engine is online again. On the small build,
taking its one engine offline stops all decoding until it is online again.

ENG_STATUS has two bits per engine, given below.

====== ============ ==============================================================
Bit    Name         Set while
====== ============ ==============================================================
[e]    DECODING     Engine e decodes a job, from the start of the decode until the
                    release of its input buffer. A job that only waits in the
                    input buffer does not set it.
[8+e]  OFFLINE_IDLE ENG_CTRL[e] is set, DECODING is clear, and every job dispatched
                    to engine e has been recalled or has ended there, payload
                    write included. No such job is in construction, in rate
                    recovery, in the input buffer or writing its payload.
====== ============ ==============================================================

A read returns both bits as they are in the cycle in which the APB access
completes. After ENG_CTRL[e] is set, OFFLINE_IDLE rises once the running
decode has finished with its payload write and every job dispatched to the
engine has been recalled or has ended, and it stays set until ENG_CTRL[e] is
cleared. While it is set, engine e makes no AXI access.

18. Requests that meet
======================

The outcomes below apply when two requests meet on one resource.

* A commit whose access completes in the capture cycle of a job of the same
  queue: the capture takes the old context and generation. A commit whose
  access completes one cycle earlier is captured (section 7.2).
* A commit while the queue is paused or has jobs in flight: allowed, later
  captures take the new context.
* A doorbell and the fetch of the same queue in one cycle: the fetch sees the
  old SQ_PROD.
* A doorbell and an abort of the same queue: a doorbell whose access follows
  the abort's CMD write is refused while the queue is ABORTING (section 6.1).
* Pause and a descriptor read already issued: the read completes and its job
  runs.
* Two queues eligible in one cycle: the order of section 6.2.
* Completions of different queues: started round robin over the queues that
  have a record ready, so no queue's records starve, and completed in any
  order. Each queue's records are written in index order.
* Responses on different AXI IDs: accepted in any order.
* An IRQ_STATUS acknowledge whose access completes in cycle w and a signal of
  the same bit in cycle w + 1: the bit stays set (section 13.1).
* A STAT_CLEAR whose access completes in cycle w and a count of the same
  counter in cycle w + 1: the counter holds that cycle's count afterwards
  (section 5.4).
* An ECC_COUNT clear and a count in one cycle: the counter holds that cycle's
  count afterwards (section 5.4). The same holds for SCRUB_COUNT.
* A scrubber read of a queue's word in cycle r and a commit of that queue that
  takes effect in cycle r or r + 1: the commit's word is kept, and the read
  writes back, counts and reports nothing (section 7.4).
* A scrubber report and a refused doorbell in one cycle: the doorbell is
  logged, and the scrubber reports the word at a later read (section 7.4).
* COMB_INV on an owned buffer: ignored.
* An ENG_CTRL write that takes engine e offline and a dispatch to engine e in
  one cycle: the job goes to engine e and is recalled (section 17.3).
* An abort and a recalled job of the same queue: the recalled job is not
  dispatched again and retires with ABORTED, releasing its lock with no
  flip. This holds also when the abort's APB write and the recall fall in
  one cycle: the abort wins.
* An aborting queue's tag reads and other queues' fetches: the tag reads go
  first, promoted queues included (sections 6.2 and 17.2).
* Tag reads of several aborting queues: up to four queues read at once, each
  in its own share of the tag buffer, and a further queue waits for a share
  (section 17.2).
* A recall and a rate-recovery report of AXI_ERR for the same job: the job
  retires with AXI_ERR and is not decoded again (section 17.3).
* ENG_CTRL changes while a job waits behind a running decode: the value in
  the cycle the decode ends decides between its decode and its recall
  (section 17.3).
* The abort clear of a COMB_FIRST job (section 17.2) and an owned buffer: the
  clear waits for the owner's release and is applied there.
* The abort clear of a COMB_FIRST job and the owner's release of that buffer
  in one cycle: the clear is applied by that release, whose record has
  COMB_VALID 0, and a later owner's release is not affected.

19. Upset protection
====================

On the large build every register of the scheduler and of the register block
is held in three copies, other than the active context words, which the code
of section 7.3 and the scrubber protect. The value that the logic reads is the
majority of the copies, and a copy that differs from the other two is
rewritten from the majority at the end of the cycle, also when the register
holds. One upset of one copy therefore never changes the block's behaviour,
and it lasts one cycle. The small build holds one copy of each register and
never reports an upset. ID[31] tells the builds apart.

Let t be a cycle in which a copy of any triplicated register differs from
another copy of the same register. STAT_UPSET counts one at the end of cycle
t + 2, and UPSET_STATUS[0] is set at the end of cycle t + 2, so both read the
upset from cycle t + 3. Several upsets in one cycle count once, and upsets in
different cycles count once each. UPSET_STATUS[0] stays set until firmware
writes 1 to it. A write whose access completes in cycle w clears it at the end
of cycle w + 1, unless an upset sets it at the end of that same cycle.

The protection has limits. One particle that upsets two copies of the same bit
is outside it, because the placement does not keep the copies apart. The
completion writer, the engines, the AXI master, rate recovery, construction,
the encoder and every array held in a macro are not triplicated.

