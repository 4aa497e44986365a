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

  // verilog_format: off
  logic              live_q   [SHARES];
  logic              drop_q   [SHARES];
  logic [QW-1:0]     owner_q  [SHARES];
  logic [DW:0]       alloc_q  [SHARES];
  logic [DW:0]       fill_q   [SHARES];
  logic [DW:0]       whole_q  [SHARES];
  logic [DW:0]       rd_q     [SHARES];
  logic [DW:0]       free_q   [SHARES];
  logic [NQ-1:0]     room_q;
  logic [NQ-1:0]     room_two_q;
  logic [NQ-1:0]     before_q [NQ];
  // verilog_format: on

  // ===========================================================================
  // Abort order
  // ===========================================================================
  // before_q[q][p] is set when the abort of queue p was written before that
  // of queue q. A command to a queue that already aborts keeps its place.
  logic [NQ-1:0] abort_start;
  logic [NQ-1:0] before_d [NQ];
  logic [NQ-1:0] before_upset;

  assign abort_start = abort_cmd_i & ~aborting_i;

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      before_d[q] = before_q[q];
      for (int unsigned p = 0; p < NQ; p++) begin
        if (abort_start[q]) before_d[q][p] = aborting_i[p] || (abort_start[p] && p < q);
        else if (abort_start[p]) before_d[q][p] = 1'b0;
      end
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_order
    mrn_tmr_reg #(
      .WIDTH       (NQ),
      .RESET_VALUE ('0)
    ) u_before (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (before_d[q]),
      .q_o    (before_q[q]),
      .upset_o(before_upset[q])
    );
  end

  // ===========================================================================
  // Share assignment
  // ===========================================================================
  // One share a cycle goes to the waiting queue whose abort was written
  // first, and the lowest free share takes it.
  logic [NQ-1:0]     has_share;
  logic [NQ-1:0]     asking;
  logic [NQ-1:0]     first_asking;
  logic              assign_valid;
  logic [QW-1:0]     assign_queue;
  logic [SW-1:0]     assign_share;
  logic [SHARES-1:0] assign_oh;
  logic [SHARES-1:0] release_share;

  always_comb begin
    has_share = '0;
    for (int unsigned s = 0; s < SHARES; s++) begin
      if (live_q[s] && !drop_q[s]) has_share[owner_q[s]] = 1'b1;
    end
    asking = want_i & ~has_share;
  end

  // Every asking queue aborts, and the aborts are in a total order, so
  // exactly one asking queue has no earlier one.
  always_comb begin
    assign_queue = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      first_asking[q] = asking[q] && ((asking & before_q[q]) == '0);
      assign_queue    = assign_queue | (first_asking[q] ? QW'(q) : '0);
    end
    assign_share = '0;
    assign_oh    = '0;
    for (int s = SHARES - 1; s >= 0; s--) begin
      if (!live_q[s]) assign_share = SW'(s);
    end
    assign_valid = (asking != '0);
    for (int unsigned s = 0; s < SHARES; s++) begin
      assign_oh[s] = assign_valid && (assign_share == SW'(s)) && !live_q[s];
    end
  end

  // ===========================================================================
  // Allocation, fill and hand-off pointers
  // ===========================================================================
  // alloc_q counts reads issued, fill_q captured descriptors, whole_q the
  // captures of reads that have fully arrived, rd_q records picked and
  // free_q records handed off. Entries are free again at hand-off.
  logic [SHARES-1:0] alloc_hit;
  logic [SHARES-1:0] fill_hit;
  logic [SHARES-1:0] hand_hit;
  logic [SHARES-1:0] drop_now;
  logic              hand_pend_q;
  logic [SW-1:0]     hand_share_q;
  logic [AW-1:0]     hand_addr_q;

  always_comb begin
    alloc_share_o = '0;
    for (int unsigned s = 0; s < SHARES; s++) begin
      alloc_hit[s] = alloc_i && live_q[s] && !drop_q[s] && alloc_oh_i[owner_q[s]];
      fill_hit[s]  = fill_i && (fill_share_i == SW'(s));
      hand_hit[s]  = hand_i && (hand_share_q == SW'(s));
      if (alloc_hit[s]) alloc_share_o = alloc_share_o | SW'(s);
    end
  end

  // A share is dropped once its queue's completion stream stops, unless a
  // record of it is being picked or a read's records are still leaving.
  // The last pick of a dropped share still hands off, and its reads in
  // flight are discarded as they arrive, so the share is free only after
  // both. The grant of a read picked before the stop is still counted.
  always_comb begin
    for (int unsigned s = 0; s < SHARES; s++) begin
      drop_now[s]      = live_q[s] && !drop_q[s] && stopped_i[owner_q[s]] && !busy_i[s];
      release_share[s] = live_q[s] && !alloc_hit[s] && (drop_q[s] ?
                         ((alloc_q[s] == fill_q[s]) && !(hand_pend_q && hand_share_q == SW'(s))) :
                         ((alloc_q[s] == free_q[s]) && !keep_i[owner_q[s]]));
    end
  end

  // verilog_format: off
  logic              live_d   [SHARES];
  logic              drop_d   [SHARES];
  logic [QW-1:0]     owner_d  [SHARES];
  logic [DW:0]       alloc_d  [SHARES];
  logic [DW:0]       fill_d   [SHARES];
  logic [DW:0]       whole_d  [SHARES];
  logic [DW:0]       rd_d     [SHARES];
  logic [DW:0]       free_d   [SHARES];
  // verilog_format: on

  always_comb begin
    for (int unsigned s = 0; s < SHARES; s++) begin
      logic [DW:0] fill_next;
      fill_next = fill_q[s] + (DW + 1)'(fill_hit[s]);

      live_d[s]  = live_q[s];
      drop_d[s]  = drop_q[s];
      owner_d[s] = owner_q[s];
      alloc_d[s] = alloc_q[s];
      whole_d[s] = whole_q[s];

      if (assign_oh[s]) begin
        live_d[s]  = 1'b1;
        drop_d[s]  = 1'b0;
        owner_d[s] = assign_queue;
        alloc_d[s] = '0;
        fill_d[s]  = '0;
        whole_d[s] = '0;
        rd_d[s]    = '0;
        free_d[s]  = '0;
      end else begin
        if (release_share[s]) live_d[s] = 1'b0;
        if (drop_now[s]) drop_d[s] = 1'b1;
        if (alloc_hit[s]) alloc_d[s] = alloc_q[s] + 1'b1;
        fill_d[s]  = fill_next;
        free_d[s]  = free_q[s] + (DW + 1)'(hand_hit[s]);
        if (drop_q[s] || drop_now[s]) begin
          whole_d[s] = fill_next;
          rd_d[s]    = fill_next;
        end else begin
          if (fill_hit[s] && fill_last_i) whole_d[s] = fill_next;
          rd_d[s] = rd_q[s] + (DW + 1)'(fire_i[s]);
        end
      end
    end
  end

  logic [SHARES-1:0] live_upset;
  logic [SHARES-1:0] drop_upset;
  logic [SHARES-1:0] owner_upset;
  logic [SHARES-1:0] alloc_upset;
  logic [SHARES-1:0] fill_upset;
  logic [SHARES-1:0] whole_upset;
  logic [SHARES-1:0] rd_upset;
  logic [SHARES-1:0] free_upset;

  for (genvar s = 0; s < SHARES; s++) begin : g_share
    mrn_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0)
    ) u_live (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (live_d[s]),
      .q_o    (live_q[s]),
      .upset_o(live_upset[s])
    );

    mrn_tmr_reg #(
      .WIDTH       (1),
      .RESET_VALUE (1'b0)
    ) u_drop (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (drop_d[s]),
      .q_o    (drop_q[s]),
      .upset_o(drop_upset[s])
    );

    mrn_tmr_reg #(
      .WIDTH       (QW),
      .RESET_VALUE ('0)
    ) u_owner (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (owner_d[s]),
      .q_o    (owner_q[s]),
      .upset_o(owner_upset[s])
    );

    mrn_tmr_reg #(
      .WIDTH       (DW + 1),
      .RESET_VALUE ('0)
    ) u_alloc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (alloc_d[s]),
      .q_o    (alloc_q[s]),
      .upset_o(alloc_upset[s])
    );

    mrn_tmr_reg #(
      .WIDTH       (DW + 1),
      .RESET_VALUE ('0)
    ) u_fill (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (fill_d[s]),
      .q_o    (fill_q[s]),
      .upset_o(fill_upset[s])
    );

    mrn_tmr_reg #(
      .WIDTH       (DW + 1),
      .RESET_VALUE ('0)
    ) u_whole (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (whole_d[s]),
      .q_o    (whole_q[s]),
      .upset_o(whole_upset[s])
    );

    mrn_tmr_reg #(
      .WIDTH       (DW + 1),
      .RESET_VALUE ('0)
    ) u_rd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (rd_d[s]),
      .q_o    (rd_q[s]),
      .upset_o(rd_upset[s])
    );

    mrn_tmr_reg #(
      .WIDTH       (DW + 1),
      .RESET_VALUE ('0)
    ) u_free (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (free_d[s]),
      .q_o    (free_q[s]),
      .upset_o(free_upset[s])
    );
  end

  // Room is registered per queue with this cycle's allocation and hand-off
  // counted, for one more entry of its share (room_q) and for two
  // (room_two_q). The grant of the next cycle allocates one entry, so a pick
  // in that cycle needs the room for two, and a queue picked in consecutive
  // cycles never overfills its share. A queue's room is set only for a live
  // share that is not dropped, which keeps drop_q and the owners out of the
  // fetch pick. It is cleared by a stopped stream already, which reads
  // nothing, so the retire point's pick stays out of it.
  logic [NQ-1:0] room_d;
  logic [NQ-1:0] room_two_d;
  logic          room_upset;
  logic          room_two_upset;

  always_comb begin
    room_d     = '0;
    room_two_d = '0;
    for (int unsigned s = 0; s < SHARES; s++) begin
      logic [DW:0]   used;
      logic          usable;
      logic [QW-1:0] owner;
      used   = alloc_q[s] - free_q[s] - (DW + 1)'(hand_hit[s]) + (DW + 1)'(alloc_hit[s]);
      usable = live_q[s] && !drop_q[s] && !stopped_i[owner_q[s]] && !release_share[s];
      owner  = assign_oh[s] ? assign_queue : owner_q[s];
      if (assign_oh[s] || (usable && (32'(used) < SHARE_DEPTH))) room_d[owner] = 1'b1;
      if (assign_oh[s] || (usable && (32'(used) + 1 < SHARE_DEPTH))) room_two_d[owner] = 1'b1;
    end
  end

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('0)
  ) u_room (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (room_d),
    .q_o    (room_q),
    .upset_o(room_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('0)
  ) u_room_two (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (room_two_d),
    .q_o    (room_two_q),
    .upset_o(room_two_upset)
  );

  logic [NQ-1:0] alloc_queue;

  assign alloc_queue = alloc_i ? alloc_oh_i : '0;
  assign room_o      = (room_q & ~alloc_queue) | (room_two_q & alloc_queue);

  // ===========================================================================
  // Entries
  // ===========================================================================
  logic              fill_we;
  logic [AW-1:0]     fill_addr;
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
    fill_addr = '0;
    for (int unsigned s = 0; s < SHARES; s++) begin
      if (fill_hit[s]) fill_addr = {SW'(s), fill_q[s][DW-1:0]};
    end
  end

  assign fill_we = fill_i && !drop_q[fill_share_i];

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
  always_comb begin
    for (int unsigned s = 0; s < SHARES; s++) begin
      share_live_o[s]   = live_q[s] && !drop_q[s];
      share_queue_o[s]  = owner_q[s];
      share_avail_o[s]  = whole_q[s] - rd_q[s];
      share_joined_o[s] = !last_q[{SW'(s), rd_q[s][DW-1:0]}];
    end
  end

  // The picked entry's address is registered, so the entry read is a stage
  // of its own.
  logic          hand_pend_d;
  logic [SW-1:0] hand_share_d;
  logic [AW-1:0] hand_addr_d;
  logic          hand_pend_upset;
  logic          hand_share_upset;
  logic          hand_addr_upset;

  always_comb begin
    hand_pend_d  = hand_pend_q;
    hand_share_d = hand_share_q;
    hand_addr_d  = hand_addr_q;
    if (fire_i != '0) begin
      hand_pend_d = 1'b1;
      for (int unsigned s = 0; s < SHARES; s++) begin
        if (fire_i[s]) begin
          hand_share_d = SW'(s);
          hand_addr_d  = {SW'(s), rd_q[s][DW-1:0]};
        end
      end
    end else if (hand_i) begin
      hand_pend_d = 1'b0;
    end
  end

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_hand_pend (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (hand_pend_d),
    .q_o    (hand_pend_q),
    .upset_o(hand_pend_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (SW),
    .RESET_VALUE ('0)
  ) u_hand_share (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (hand_share_d),
    .q_o    (hand_share_q),
    .upset_o(hand_share_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (AW),
    .RESET_VALUE ('0)
  ) u_hand_addr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (hand_addr_d),
    .q_o    (hand_addr_q),
    .upset_o(hand_addr_upset)
  );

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
  assign upset_o = (before_upset != '0) || (live_upset != '0) || (drop_upset != '0) ||
                   (owner_upset != '0) || (alloc_upset != '0) || (fill_upset != '0) ||
                   (whole_upset != '0) || (rd_upset != '0) || (free_upset != '0) ||
                   room_upset || room_two_upset || entries_upset || (last_upset != '0) ||
                   (comb_upset != '0) || (first_upset != '0) || (clear_upset != '0) ||
                   (raised_e_upset != '0) || (cbuf_upset != '0) || hand_read_upset ||
                   mark_valid_upset || (mark_upset != '0) || (raised_upset != '0) ||
                   hand_pend_upset || hand_share_upset || hand_addr_upset || joined_upset ||
                   hand_raised_upset || comb_valid_upset;

endmodule
