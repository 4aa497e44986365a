=====================================
mrn_dma microarchitecture
=====================================

1. Design
=========

``mrn_dma`` is the single AXI4 master of the block. It serves three read
clients and four or five write clients (two or one engine payload writers),
each on its own AXI ID. Every client request passes through a splitter of its
own that cuts it into INCR bursts of 16-byte beats. A round-robin arbiter per
direction picks one burst a cycle and loads it into the AR or AW output
register. Read data goes into a per-client buffer whose space was reserved
when the burst was issued, and a per-client realigner packs it into the byte
stream of ``mrn_rd_if``. Write data is taken from the clients in the order of
the AW handshakes. B responses are counted per client request, and the last
one of a request raises ``rsp_valid``.

The unit is split into the modules below.

==================== ==========================================================
Module               Contents
==================== ==========================================================
mrn_dma              Interface arrays to flat signals, AXI port, error log push
mrn_dma_rd           Read splitters, credits, AR register, read buffers, R demultiplexer
mrn_dma_wr           Write splitters, AW register, W order queue, B tracking
mrn_dma_split        Request to burst splitter, one per client
mrn_dma_arb          Round-robin arbiter
mrn_dma_realign      Byte realigner and output register, one per read client
mrn_dma_chk          Bound checker (``mrn_dma_bind.sv``)
==================== ==========================================================

2. Ports
========

The ports are fixed by ``mrn_top`` and listed below.

============= ================== =============================================
Port          Type               Use
============= ================== =============================================
clk_i         input              Clock
rst_ni        input              Synchronous reset, active low
rd            mrn_rd_if.dma      Read clients, indexed by RD_DESC, RD_RREC, RD_ENC
wr            mrn_wr_if.dma      Write clients, indexed by WR_CPL, WR_RREC, WR_ENC, WR_ENG0 + e
err           mrn_err_if.src     Error log entries
m_axi_*       AXI4 master        Flat AXI4 signals of section 3 of the interface specification
============= ================== =============================================

3. Read path
============

3.1 Splitting
-------------

A request of ``req_len`` bytes at ``req_addr`` covers
ceil((req_addr mod 16 + req_len) / 16) words. The splitter takes the request
when it is idle and its client's request queue has room, and then offers one
burst every second cycle. A burst has min(16, words left, words to the next
4 KB boundary) beats. A read of up to four descriptors (8 beats) is therefore
one burst, or two bursts when it crosses a 4 KB page.
Bursts are never aligned to 16-beat boundaries first, so an unaligned request
can give a short burst at each 4 KB page. The next burst's word and the
words left are formed in the cycle that chooses the burst length, so taking
a burst only selects them. A burst stays inside its page, so the page number
of the next word is the current one, or its increment when the burst ends on
the page boundary.

3.2 Issue and credits
---------------------

Each read client has a data buffer of the depth given below. A burst may be
issued only when the client's free credit covers all of its beats. The
credit is taken when the burst wins arbitration and returned beat by beat
when the realigner pops the buffer. The R channel therefore never waits on a
client, and ``m_axi_rready_o`` stays high except while an error report is
waiting (section 5).

A read is in flight from the cycle its burst enters the AR register until its
RLAST is accepted. No client issues while 16 reads are in flight. Rate
recovery and the encoder also stop while they hold 12 among themselves, so
four slots are always left for descriptor reads. The descriptor client may
take any free slot, which it needs for the second burst of a tag read split
at a 4 KB page. Up to four descriptor bursts in flight therefore never wait a
memory round trip for a slot, and a fifth waits until fewer than 16 reads are
in flight.

======== ============== ============== ============ ==================================================
Client   Buffer (beats) Request queue  Address FIFO Reason
======== ============== ============== ============ ==================================================
RD_DESC  31             4              16           About four reads of four descriptors in flight
RD_RREC  192            8              16           One 16-beat burst on each of the 12 shared slots
RD_ENC   16             8              16           Encoder payload, at most a few hundred bytes
======== ============== ============== ============ ==================================================

The request queue holds requests accepted ahead of their data, and the
address FIFO the start address of every burst in flight. A client streams at
most its buffer depth per memory round trip. The RD_RREC buffer holds 192
beats, so it can keep all 12 shared slots busy with full bursts and its LLR
stream runs at one beat a cycle once the first data returns. The RD_DESC and
RD_ENC buffers are flip-flop FIFOs. The RD_RREC buffer (192 by 128 bits) is
above the flip-flop limit, so its data is kept in ``mrn_fifo_ram`` on four
256x32 two-port macros, and its per-beat error flags in a 192-entry
flip-flop FIFO beside it. No depth needs to be a power of two (section 10).

The limits of 16 reads and 8 writes in flight are reached only with several
clients active at once. 16 reads need four descriptor fetches in flight
together with 12 bursts of rate-recovery and encoder reads, for example an
LLR read of at least 3,072 bytes. 8 writes need the write-back of a
combining buffer (64 beats, 4 bursts) to overlap an encoder output of 4
bursts, or either of them to overlap completion records and engine payloads,
because none of these requests has more than 4 bursts.

The arbiter is round robin over clients with an eligible burst, and it moves
on after every burst. A descriptor read therefore waits behind at most one
burst of each other client, never behind a whole 1,024-byte LLR read.

3.3 Realignment
---------------

The realigner keeps the request at the head of its queue (start offset o and
length) and at most one held word. A word at offset 0, or one that holds
every remaining byte, is shifted and sent at once. Otherwise it is held, and
each later word is sent together with the held one as bytes o to o + 15 of
the pair. The last beat of a request carries ``dat_bytes`` = remaining bytes
and ``dat_last``. ``dat_err`` is the OR of the error flags of the one or two
words the beat was taken from. The output is a register with a valid-ready
handshake, so data, bytes, last and err stay stable while ``dat_ready`` is
low.

When the realigner is idle it takes the offset and length straight from the
queue head, so the first word of a request is packed in the cycle after it is
buffered. The two length compares that steer a step (every remaining byte in
the current word, and at most 16 bytes left) are not formed from the length
in that cycle. Those of the first word are computed as the request enters
the queue and are held in the queue entry, and those of each later word are
registered with the remaining length. This keeps the adder off the path from
the step decision to the queue and buffer pointers. An R beat accepted in cycle t is written to the buffer at the end
of t, packed at the end of t + 1 and shown on ``dat_valid`` in t + 2. For the
descriptor client, which reads 32-byte aligned words and holds ``dat_ready``
high, the last beat is therefore presented exactly two cycles after the last
R beat of the request is accepted, which for a read split at a 4 KB page is
the RLAST of its second burst.

4. Write path
=============

A write burst is eligible once its splitter offers it and the client shows
``dat_valid``, so a client that has not started its data does not hold the W
channel for others. Issue stops at 8 writes in flight. At the AW handshake
the burst's client and length enter the W order queue (8 entries). The W
stage takes beats from the client at the head of that queue into the W
output register, with ``wlast`` on the burst's last beat, and ``dat_ready``
is given to that client only. W data therefore never precedes its AW at the
port, and the client's own ``dat_last`` is not used.

Each client has a tracking FIFO of 8 entries holding the address of every
burst awaiting B and whether it ends a request. The end flag is kept in the
reset part of the FIFO entry (section 6). B responses of one ID arrive
in order, so each B pops the head of its client's FIFO. The error flags of a
request's bursts are ORed, and the B of its last burst pulses ``rsp_valid``
with ``rsp_err`` one cycle later.

5. Errors
=========

A read burst whose beats carry SLVERR or DECERR (``rresp[1]`` set) gives one
ERR_AXI_READ entry at its RLAST. A write burst with an error response gives
one ERR_AXI_WRITE entry, or ERR_CPL_WRITE for the WR_CPL client. The entry's
address is the burst's start address. The read and write sides each hold one
pending report, and ``mrn_dma`` alternates between them when both wait. A
side drops RREADY or BREADY only while its pending report has not been taken,
so no entry is lost. The entry fields are given below.

========= ====================================================================
Field     Value
========= ====================================================================
code      ERR_AXI_READ, ERR_AXI_WRITE or ERR_CPL_WRITE
addr      Start address of the failing burst
info      AXI ID of the failing burst (bits 3:0), other bits 0
queue     0, because the DMA does not know the job's queue
========= ====================================================================

6. Reset
========

All control state is reset synchronously. The five AXI handshake outputs
(ARVALID, AWVALID, WVALID, RREADY, BREADY) are also ANDed with ``rst_ni``,
because the registers behind them only clear at the first clock edge of the
reset. Incoming valid and ready signals are masked the same way. Nothing
outstanding survives a reset, as the memory side resets with the block, and
a request offered in the first cycle after reset is accepted.

FIFO entries whose fields steer a control output are reset as well, so that
a netlist started from unknown values leaves reset with every control output
known. These are the read request queues (offset and length, which set
``dat_bytes`` and ``dat_last``), the error flag of each read buffer entry
(``dat_err``), the W order queue (client and length, which set ``dat_ready``
and ``wlast``) and the request-end flag of the write tracking FIFOs
(``rsp_valid`` and ``rsp_err``). Addresses and data are not reset.

7. Decisions where the specification is silent
==============================================

The points below are not fixed by the interface specification and were
decided as follows.

* A read request must have ``req_len`` from 1 to 8,192 and a write request
  ``req_beats`` of 1 or more. The checker asserts both.
* A write client must deliver every beat of an accepted request without
  waiting for another DMA transfer, because W data follows AW order across
  clients.
* Bursts are cut greedily from the request start, with no alignment to 16-beat
  boundaries.
* One error log entry is pushed per failing burst, so a request of several
  failing bursts gives several entries.
* The bytes of a ``dat_data`` word above ``dat_bytes`` are don't care.

8. Checker
==========

``mrn_dma_chk`` is bound into every ``mrn_dma`` by ``mrn_dma_bind.sv``
(``rtl/dma/dma_chk.f``). Its concurrent assertions are listed below. All but
the first are disabled in reset.

====================== ========================================================
Assertion              Property
====================== ========================================================
a_quiet_in_reset       No ARVALID, AWVALID, WVALID, RREADY or BREADY in reset
a_ar_stable            AR held with stable payload until ARREADY
a_aw_stable            AW held with stable payload until AWREADY
a_w_stable             W held with stable payload until WREADY
a_dat_stable           Client read beat held stable until ``dat_ready``
a_ar_shape             AR: at most 16 beats, aligned, inside one 4 KB page, fixed size, burst, cache, prot, known ID
a_aw_shape             The same for AW
a_rd_limit             At most 16 reads in flight at the AXI port, from AR handshake to RLAST
a_wr_limit             At most 8 writes in flight at the AXI port, from AW handshake to B
a_rd_no_issue_at_limit No AR handshake while 16 reads are in flight
a_wr_no_issue_at_limit No AW handshake while 8 writes are in flight
a_r_expected           R only for an ID with a read in flight
a_b_expected           B only for an ID with a write in flight
a_buffer_space         No R beat finds its client's data buffer full
a_address_space        No burst finds its client's address FIFO full
a_buffer_ram_ports     The RAM of the rate-recovery read buffer never reads and writes one word in a cycle
a_w_after_aw           W beat only after its AW handshake
a_wlast                WLAST exactly on the last beat of each burst
a_dat_requested        Client read data only for an accepted request
a_dat_shape            ``dat_last`` and ``dat_bytes`` match the request length, in request order
a_rsp_requested        ``rsp_valid`` only for an accepted request
a_rsp_after_data       ``rsp_valid`` only after all beats of that request were taken
a_data_requested       Write data only for an accepted request
a_client_last          Client ``dat_last`` on the last beat of its request
a_req_len              Read request length within the rules of section 7
a_req_beats            Write request length within the rules of section 7
a_desc_shape           Descriptor reads of 32 to 128 bytes in steps of 32, 32-byte aligned
a_desc_end_rlast       The last R beat of a descriptor request carries RLAST
a_desc_timing          Descriptor last beat two cycles after the last R beat of the request
====================== ========================================================

Two cover properties, ``c_rd_limit`` and ``c_wr_limit``, are hit when 16
reads or 8 writes are in flight.

9. Verification
===============

The unit testbench is in ``dv/unit/dma`` and runs with ``make
test-unit-dma``. It is class-based. An AXI slave model serves a 512 KB memory
array with a latency drawn per transaction, a ready delay drawn per address
handshake, a W stall rate and an R or B gap rate drawn per burst, and R beats
interleaved beat by beat in random order across IDs. SLVERR and DECERR come
from error pages, a few in the read region and one in each write client's
region. Read clients check every byte, ``dat_bytes``, ``dat_last`` and
``dat_err`` against the memory array. Apart from the descriptor client, which
holds ``dat_ready`` high, they draw ``dat_ready`` per cycle and now and then
hold it low for 50 to 400 cycles. Write clients check ``rsp_err`` and the
written bytes, strobes included, at each response. The error log entries are
matched against the error responses the slave model gave. A run has a
short-latency phase started in the first cycle after reset, a reset in
mid-traffic, a phase at 90 to 110 cycles of latency, and a phase of reads of
at most 16 bytes and single-beat writes at the same latency with many error
pages, which fills the 16 read and 8 write slots and makes read and write
error reports meet. After each long-latency phase the longest descriptor
read, from request to last beat, must be at most 150 cycles. The slave model
counts a read from its AR handshake until its RLAST is taken and a write from
its AW handshake until its B is taken, and fails the run at a handshake that
makes more than 16 reads or 8 writes outstanding, and at a burst of more than
16 beats or across a 4 KB page. A slot limit phase at a fixed latency of 200
cycles puts five descriptor bursts in flight, one of them the second burst of
a read split at a 4 KB page, and then asks for a 4,096-byte LLR read. It must
reach exactly 16 reads outstanding. A page crossing phase reads two to four
descriptors starting one to three descriptors below a 4 KB page, beside
random reads of the other clients. A last phase
measures the LLR stream of RD_RREC alone. One read of E bytes is issued at a
fixed latency of 100 cycles, with no ready delay, no gaps and ``dat_ready``
held high, and the time from its request handshake to its last beat is
printed.

The runs of ``make test-unit-dma`` are listed below. Each passed with the RTL
described here.

=============================== ================== ===================================
Run                             Build              Result
=============================== ================== ===================================
Simulator, seed 1               large              pass
Simulator, seed 2               small              pass
Simulator, seed 3, random start large              pass
Verilator, seed 4, coverage     large              pass, all reachable DMA lines and branches hit
RAM wrappers, simulator seed 5  none               pass
RAM wrappers, Verilator seed 6  none               pass
=============================== ================== ===================================

The LLR stream times of the simulator run with seed 1 are listed below. An
ideal port that returns the first beat after 100 cycles and then one beat a
cycle would take 164 and 612 cycles.

=================== ============ ===================
E (bytes)           Cycles       Beats a cycle
=================== ============ ===================
1,024               170          0.38
8,192               618          0.83
=================== ============ ===================

In the Verilator run every line and branch of ``rtl/dma`` is hit except the
constant functions that size the read buffers, which are evaluated at
elaboration. The counts are merged over the clients' instances of a module.
A descriptor read has at most 8 beats, so the descriptor client's splitter
never limits a burst to 16 beats. Its 4 KB branch is reached, because a merged
tag read of a ring that crosses a 4 KB page is split there, and the page
crossing phase gives such reads. Every run reaches 16 reads and 8 writes in
flight, and the longest descriptor read was 117 to 140 cycles at 90 to 110
cycles of memory latency. The throughput target of the block is not measured
by this testbench.

10. RAM wrappers
================

``mrn_ram_1r1w`` and ``mrn_ram_1rw`` keep arrays of up to 4,096 bits in
flip-flops. Larger arrays are tiled from the kit's SRAM macros in width and
depth, with padding bits masked off and a registered row select on the read
data. Where the depth or the number of macro rows is not a power of two, the
word or row is selected by comparison with the address rather than by
indexing, so an address past the end writes nothing and reads zero, and no
read can pass the end of an array. ``mrn_fifo`` selects its head the same way.
Both wrappers give read data in the cycle after the read and hold it until
the next read. After a write of ``mrn_ram_1rw``, ``rdata_o`` is undefined
until the next read. The flip-flop mapping and the macro models hold it, but
no caller may rely on that. The macro chosen for an array is given below.

============== ============================ ===================================
Wrapper        Array (WIDTH, DEPTH)         Macro
============== ============================ ===================================
mrn_ram_1r1w   WIDTH ≤ 16, DEPTH ≤ 256      RM_IHPSG13_2P_256x16_c2_bm_bist
mrn_ram_1r1w   WIDTH ≤ 16, DEPTH ≤ 512      RM_IHPSG13_2P_512x16_c2_bm_bist
mrn_ram_1r1w   WIDTH ≤ 16, DEPTH > 512      RM_IHPSG13_2P_1024x16_c2_bm_bist
mrn_ram_1r1w   WIDTH > 16, DEPTH ≤ 256      RM_IHPSG13_2P_256x32_c2_bm_bist
mrn_ram_1r1w   WIDTH > 16, DEPTH ≤ 512      RM_IHPSG13_2P_512x32_c2_bm_bist
mrn_ram_1r1w   WIDTH > 16, DEPTH > 512      RM_IHPSG13_2P_1024x32_c2_bm_bist
mrn_ram_1rw    DEPTH ≤ 256                  RM_IHPSG13_1P_256x64_c2_bm_bist
mrn_ram_1rw    DEPTH ≤ 512                  RM_IHPSG13_1P_512x64_c2_bm_bist
mrn_ram_1rw    DEPTH ≤ 1,024                RM_IHPSG13_1P_1024x64_c2_bm_bist
mrn_ram_1rw    DEPTH > 1,024                RM_IHPSG13_1P_2048x64_c2_bm_bist
============== ============================ ===================================

Every 1R1W array maps to two-port macros (port A writes, port B reads, both
on ``clk_i``), so no banked arrangement is needed. The macros have no
conflict handling, so a read of the word written in the same cycle returns
undefined data from a macro, while the flip-flop mapping returns the old
word. Callers must not rely on either. The ``*_DLY`` pins are tied high and
the BIST pins are tied off.

The bound checkers ``mrn_ram_1r1w_chk`` and ``mrn_ram_1rw_chk``
(``rtl/common/common_chk.f``) assert that every enabled read and write
address of a wrapper is below its DEPTH, so no caller relies on the zero
read or the dropped write past the end. They are bound in the top-level
tests and in the unit tests of the AXI master and rate recovery.

``mrn_fifo_ram`` is a FIFO on ``mrn_ram_1r1w`` for buffers above the
flip-flop limit. A word is read from the RAM at the earliest one cycle after
it was written, so the two ports never meet on one word. Two output registers
behind the RAM's one-cycle read latency give one word a cycle to a reader
that takes one a cycle. The FIFO accepts a word while fewer than DEPTH words
are in the RAM, so it can hold up to DEPTH + 2 words in all. The first word
of an empty FIFO is shown three cycles after it is written.

The RAM testbench (``tb_ram.sv``) checks each wrapper against a reference
array at the sizes below, and checks ``mrn_fifo_ram`` and ``mrn_fifo``
against a reference queue through phases of filling, draining and full-rate
streaming.

=================== ============================================================
Module              Sizes (WIDTH x DEPTH)
=================== ============================================================
mrn_ram_1r1w        8x512, 6x8192, 192x32, 40x1500, 24x168, 8x2500
mrn_ram_1rw         64x64, 16x4096, 100x300, 72x2500, 12x100, 16x5000
mrn_fifo_ram        128x192 (macros), 40x20 (flip-flops)
mrn_fifo            9x31, 1x192 (reset entries)
=================== ============================================================

The simulation models in ``rtl/common/macros`` were written from the macro
datasheets of the PDK and carry the kit's module and pin names. They model
the functional mode (read, write with bit mask, write-through) and flag BIST
mode, a low ``*_DLY`` pin and, on the two-port models, a same-word conflict
with X. Synthesis must take the macros from the kit's Liberty and LEF files
and leave ``rtl/common/macros/macros.f`` out.
