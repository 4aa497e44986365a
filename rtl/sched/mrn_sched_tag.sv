// =============================================================================
// mrn_sched_tag.sv
// Tag buffer of the abort's descriptor reads
// =============================================================================

module mrn_sched_tag
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned NQ          = NUM_QUEUES,
  parameter  int unsigned SHARES      = 4,
  parameter  int unsigned SHARE_DEPTH = 16,
  localparam int unsigned QW          = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned SW          = (SHARES > 1) ? $clog2(SHARES) : 1,
  localparam int unsigned DW          = $clog2(SHARE_DEPTH),
  localparam int unsigned TE          = SHARES * SHARE_DEPTH,
  localparam int unsigned AW          = SW + DW
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // queue state
  input  logic [NQ-1:0]       abort_cmd_i,
  input  logic [NQ-1:0]       aborting_i,
  input  logic [NQ-1:0]       want_i,
  input  logic [NQ-1:0]       keep_i,
  input  logic [NQ-1:0]       stopped_i,
  output logic [NQ-1:0]       room_o,

  // entry taken at the registered tag-read grant
  input  logic                alloc_i,
  input  logic [NQ-1:0]       alloc_oh_i,
  output logic [SW-1:0]       alloc_share_o,

  // descriptor captured
  input  logic                fill_i,
  input  logic [SW-1:0]       fill_share_i,
  input  logic                fill_last_i,
  input  job_t                fill_job_i,

  // offers to the retire point
  output logic [SHARES-1:0]   share_live_o,
  output logic [QW-1:0]       share_queue_o [SHARES],
  output logic [DW:0]         share_avail_o [SHARES],
  output logic [SHARES-1:0]   share_joined_o,

  // pick and hand-off from the retire point
  input  logic [SHARES-1:0]   fire_i,
  input  logic [SHARES-1:0]   busy_i,
  input  logic                hand_i,
  output cpl_rec_t            rec_o,
  output logic [GRP_W-1:0]    group_o,
  output logic                joined_o,

  // contents-valid clear of an aborted COMB_FIRST descriptor, and the
  // buffer's contents-valid for the record
  output logic                inv_valid_o,
  output logic [CBUF_W-1:0]   inv_buf_o,
  input  logic                valid_after_i,

  // copies that disagree in this cycle
  output logic upset_o
);

  typedef struct packed {
    logic [QW-1:0]     qid;
    logic [GRP_W-1:0]  group;
    logic [RIDX_W-1:0] ring_idx;
    logic [GEN_W-1:0]  gen;
    logic [TAG_W-1:0]  tag;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // ===========================================================================
  // Shares, abort order and hand-off pointer
  // ===========================================================================
  logic [NQ-1:0] abort_start;
  logic          fill_we;
  logic [AW-1:0] fill_addr;
  logic [DW-1:0] rd_slot [SHARES];
  logic [AW-1:0] hand_addr_q;
  logic          share_upset;

  mrn_sched_tag_share #(
    .NQ          (NQ),
    .SHARES      (SHARES),
    .SHARE_DEPTH (SHARE_DEPTH)
  ) u_share (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .abort_cmd_i   (abort_cmd_i),
    .aborting_i    (aborting_i),
    .want_i        (want_i),
    .keep_i        (keep_i),
    .stopped_i     (stopped_i),
    .room_o        (room_o),
    .abort_start_o (abort_start),
    .alloc_i       (alloc_i),
    .alloc_oh_i    (alloc_oh_i),
    .alloc_share_o (alloc_share_o),
    .fill_i        (fill_i),
    .fill_share_i  (fill_share_i),
    .fill_last_i   (fill_last_i),
    .fill_write_o  (fill_we),
    .fill_addr_o   (fill_addr),
    .share_live_o  (share_live_o),
    .share_queue_o (share_queue_o),
    .share_avail_o (share_avail_o),
    .rd_slot_o     (rd_slot),
    .fire_i        (fire_i),
    .busy_i        (busy_i),
    .hand_i        (hand_i),
    .hand_addr_o   (hand_addr_q),
    .upset_o       (share_upset)
  );

  // ===========================================================================
  // Entries
  // ===========================================================================
  entry_t            fill_entry;
  entry_t            hand_entry;
  logic [TE-1:0]     last_q;
  logic [TE-1:0]     first_q;
  logic [TE-1:0]     clear_q;
  logic [TE-1:0]     comb_q;
  logic [CBUF_W-1:0] cbuf_q [TE];
  logic [TE-1:0]     raised_e_q;
  logic              comb_fill;
  logic              first_fill;
  logic              raised;
  logic              entries_upset;

  always_comb begin
    fill_entry          = '0;
    fill_entry.qid      = fill_job_i.queue;
    fill_entry.group    = GRP_W'(fill_job_i.ctx.irq_group);
    fill_entry.ring_idx = fill_job_i.ring_idx;
    fill_entry.gen      = fill_job_i.gen;
    fill_entry.tag      = fill_job_i.tag;
  end

  mrn_tmr_ram #(
    .WIDTH (ENTRY_W),
    .DEPTH (TE)
  ) u_entries (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .we_i    (fill_we),
    .waddr_i (fill_addr),
    .wdata_i (fill_entry),
    .wmask_i ({ENTRY_W{1'b1}}),
    .re_i    (hand_i),
    .raddr_i (hand_addr_q),
    .rdata_o (hand_entry),
    .upset_o (entries_upset)
  );

  // ===========================================================================
  // Clears already raised
  // ===========================================================================
  // mark_q holds, per queue, the index after the last tag record handed off
  // in this abort, and raised_q whether the descriptor of each index below
  // it has had its clear raised in this abort. Records leave in index order,
  // so a descriptor read again after a failed record lies below the mark.
  // It raises no clear when its bit is set, and its record's hand-off
  // rewrites the bit. At most 32 records are in flight, so the indexes
  // between the oldest tag record without a write result and the mark fit
  // the 32 bits, taken modulo 32. Both are written from the entry read a
  // cycle after the hand-off, and the tag hold keeps every read again until
  // the records of the queue in flight are back, so they are current at its
  // capture.
  localparam int unsigned RAISE_SPAN = 32;
  localparam int unsigned RAISE_W    = $clog2(RAISE_SPAN);

  logic [RIDX_W-1:0]     mark_q       [NQ];
  logic [NQ-1:0]         mark_valid_q;
  logic [RAISE_SPAN-1:0] raised_q     [NQ];
  logic                  hand_read_q;
  logic                  hand_raised_q;
  logic [RIDX_W-1:0]     mark_d       [NQ];
  logic [NQ-1:0]         mark_valid_d;
  logic [RAISE_SPAN-1:0] raised_d     [NQ];
  logic [NQ-1:0]         mark_upset;
  logic                  mark_valid_upset;
  logic [NQ-1:0]         raised_upset;
  logic                  hand_read_upset;

  always_comb begin
    mark_d       = mark_q;
    mark_valid_d = mark_valid_q;
    raised_d     = raised_q;
    for (int unsigned q = 0; q < NQ; q++) begin
      logic [RIDX_W-1:0] ahead;
      ahead = hand_entry.ring_idx - mark_q[q];
      if (abort_start[q]) begin
        mark_valid_d[q] = 1'b0;
      end else if (hand_read_q && (hand_entry.qid == QW'(q))) begin
        raised_d[q][hand_entry.ring_idx[RAISE_W-1:0]] = hand_raised_q;
        if (!mark_valid_q[q] || !ahead[RIDX_W-1]) begin
          mark_valid_d[q] = 1'b1;
          mark_d[q]       = hand_entry.ring_idx + 1'b1;
        end
      end
    end
  end

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_hand_read (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (hand_i),
    .q_o    (hand_read_q),
    .upset_o(hand_read_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('0)
  ) u_mark_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (mark_valid_d),
    .q_o    (mark_valid_q),
    .upset_o(mark_valid_upset)
  );

  for (genvar q = 0; q < NQ; q++) begin : g_mark
    mrn_tmr_reg #(
      .WIDTH       (RIDX_W),
      .RESET_VALUE ('0)
    ) u_mark (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (mark_d[q]),
      .q_o    (mark_q[q]),
      .upset_o(mark_upset[q])
    );

    mrn_tmr_reg #(
      .WIDTH       (RAISE_SPAN),
      .RESET_VALUE ('0)
    ) u_raised (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (raised_d[q]),
      .q_o    (raised_q[q]),
      .upset_o(raised_upset[q])
    );
  end

  // Combining fields in flip-flops, read at hand-off for the clear and for
  // COMB_VALID. A COMB_FIRST descriptor of a combining queue clears only a
  // buffer of the build, and a failed read clears nothing (the fetch already
  // zeroes its COMB_FIRST and COMB_EN). A descriptor read again whose clear
  // was raised keeps it raised, even when its new read failed.
  always_comb begin
    logic [RIDX_W-1:0] behind;
    behind     = fill_job_i.ring_idx - mark_q[fill_job_i.queue];
    raised     = mark_valid_q[fill_job_i.queue] && behind[RIDX_W-1] &&
                 raised_q[fill_job_i.queue][fill_job_i.ring_idx[RAISE_W-1:0]];
    comb_fill  = op_is_decode(fill_job_i.op) && fill_job_i.ctx.comb_en &&
                 (32'(fill_job_i.comb_buf) < NUM_COMB_BUFS);
    first_fill = comb_fill && fill_job_i.comb_first;
  end

  logic [TE-1:0] entry_write;
  logic [TE-1:0] last_upset;
  logic [TE-1:0] comb_upset;
  logic [TE-1:0] first_upset;
  logic [TE-1:0] clear_upset;
  logic [TE-1:0] raised_e_upset;
  logic [TE-1:0] cbuf_upset;

  for (genvar e = 0; e < TE; e++) begin : g_entry
    assign entry_write[e] = fill_we && (fill_addr == AW'(e));

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_last (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (entry_write[e]),
      .d_i    (fill_last_i),
      .q_o    (last_q[e]),
      .upset_o(last_upset[e])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_comb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (entry_write[e]),
      .d_i    (comb_fill),
      .q_o    (comb_q[e]),
      .upset_o(comb_upset[e])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (entry_write[e]),
      .d_i    (first_fill),
      .q_o    (first_q[e]),
      .upset_o(first_upset[e])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_clear (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (entry_write[e]),
      .d_i    (first_fill && !raised),
      .q_o    (clear_q[e]),
      .upset_o(clear_upset[e])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_raised_e (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (entry_write[e]),
      .d_i    (first_fill || raised),
      .q_o    (raised_e_q[e]),
      .upset_o(raised_e_upset[e])
    );

    mrn_tmr_reg #(
      .WIDTH     (CBUF_W),
      .HAS_RESET (1'b0)
    ) u_cbuf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (entry_write[e]),
      .d_i    (fill_job_i.comb_buf),
      .q_o    (cbuf_q[e]),
      .upset_o(cbuf_upset[e])
    );
  end

  // ===========================================================================
  // Offers and hand-off
  // ===========================================================================
  // Offers and hand-off
  // ===========================================================================
  always_comb begin
    for (int unsigned s = 0; s < SHARES; s++) begin
      share_joined_o[s] = !last_q[{SW'(s), rd_slot[s]}];
    end
  end

  assign inv_valid_o = hand_i && clear_q[hand_addr_q];
  assign inv_buf_o   = cbuf_q[hand_addr_q];

  // The record shows the buffer as the lock table has it at the hand-off.
  // An aborted COMB_FIRST record shows 0, also when its descriptor was read
  // again and raised no clear.
  logic joined_q;
  logic comb_valid_q;
  logic joined_upset;
  logic hand_raised_upset;
  logic comb_valid_upset;

  mrn_tmr_reg #(
    .WIDTH     (1),
    .HAS_RESET (1'b0)
  ) u_joined (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (hand_i),
    .d_i    (!last_q[hand_addr_q]),
    .q_o    (joined_q),
    .upset_o(joined_upset)
  );

  mrn_tmr_reg #(
    .WIDTH     (1),
    .HAS_RESET (1'b0)
  ) u_hand_raised (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (hand_i),
    .d_i    (raised_e_q[hand_addr_q]),
    .q_o    (hand_raised_q),
    .upset_o(hand_raised_upset)
  );

  mrn_tmr_reg #(
    .WIDTH     (1),
    .HAS_RESET (1'b0)
  ) u_comb_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (hand_i),
    .d_i    (comb_q[hand_addr_q] && !first_q[hand_addr_q] && valid_after_i),
    .q_o    (comb_valid_q),
    .upset_o(comb_valid_upset)
  );

  always_comb begin
    rec_o                   = '0;
    rec_o.tag               = hand_entry.tag;
    rec_o.status            = 3'(ST_ABORTED);
    rec_o.comb_valid        = comb_valid_q;
    rec_o.queue[QW-1:0]     = hand_entry.qid;
    rec_o.ring_idx          = hand_entry.ring_idx;
    rec_o.gen               = hand_entry.gen;
  end

  assign group_o  = hand_entry.group;
  assign joined_o = joined_q;

  // the record needs only the tag, index, generation and combining fields
  logic unused_job;
  assign unused_job = ^{fill_job_i.job_id, fill_job_i.rnti, fill_job_i.a_len, fill_job_i.e_len,
                        fill_job_i.in_addr, fill_job_i.out_addr, fill_job_i.comb_last,
                        fill_job_i.ctx, fill_job_i.engine, fill_job_i.ibuf};

  // ===========================================================================
  // Upsets
  // ===========================================================================
  assign upset_o = share_upset || entries_upset || (last_upset != '0) || (comb_upset != '0) ||
                   (first_upset != '0) || (clear_upset != '0) || (raised_e_upset != '0) ||
                   (cbuf_upset != '0) || hand_read_upset || mark_valid_upset ||
                   (mark_upset != '0) || (raised_upset != '0) || joined_upset ||
                   hand_raised_upset || comb_valid_upset;

endmodule
