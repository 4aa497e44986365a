// =============================================================================
// mrn_sched_tag_share.sv
// Tag buffer's shares, abort order and hand-off pointer
// =============================================================================

module mrn_sched_tag_share
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned NQ          = NUM_QUEUES,
  parameter  int unsigned SHARES      = 4,
  parameter  int unsigned SHARE_DEPTH = 16,
  localparam int unsigned QW          = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned SW          = (SHARES > 1) ? $clog2(SHARES) : 1,
  localparam int unsigned DW          = $clog2(SHARE_DEPTH),
  localparam int unsigned AW          = SW + DW
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // queue state
  input  logic [NQ-1:0]     abort_cmd_i,
  input  logic [NQ-1:0]     aborting_i,
  input  logic [NQ-1:0]     want_i,
  input  logic [NQ-1:0]     keep_i,
  input  logic [NQ-1:0]     stopped_i,
  output logic [NQ-1:0]     room_o,
  output logic [NQ-1:0]     abort_start_o,

  // entry taken at the registered tag-read grant
  input  logic              alloc_i,
  input  logic [NQ-1:0]     alloc_oh_i,
  output logic [SW-1:0]     alloc_share_o,

  // descriptor captured, and the entry it is written to
  input  logic              fill_i,
  input  logic [SW-1:0]     fill_share_i,
  input  logic              fill_last_i,
  output logic              fill_write_o,
  output logic [AW-1:0]     fill_addr_o,

  // offers to the retire point, and the next entry of each share
  output logic [SHARES-1:0] share_live_o,
  output logic [QW-1:0]     share_queue_o [SHARES],
  output logic [DW:0]       share_avail_o [SHARES],
  output logic [DW-1:0]     rd_slot_o     [SHARES],

  // pick and hand-off from the retire point
  input  logic [SHARES-1:0] fire_i,
  input  logic [SHARES-1:0] busy_i,
  input  logic              hand_i,
  output logic [AW-1:0]     hand_addr_o,

  // copies that disagree in this cycle
  output logic upset_o
);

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
  // Entry written by a capture
  // ===========================================================================
  logic [AW-1:0] fill_addr;

  always_comb begin
    fill_addr = '0;
    for (int unsigned s = 0; s < SHARES; s++) begin
      if (fill_hit[s]) fill_addr = {SW'(s), fill_q[s][DW-1:0]};
    end
  end

  assign fill_addr_o  = fill_addr;
  assign fill_write_o = fill_i && !drop_q[fill_share_i];

  // ===========================================================================
  // Offers and hand-off pointer
  // ===========================================================================
  always_comb begin
    for (int unsigned s = 0; s < SHARES; s++) begin
      share_live_o[s]  = live_q[s] && !drop_q[s];
      share_queue_o[s] = owner_q[s];
      share_avail_o[s] = whole_q[s] - rd_q[s];
      rd_slot_o[s]     = rd_q[s][DW-1:0];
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

  assign abort_start_o = abort_start;
  assign hand_addr_o   = hand_addr_q;

  // ===========================================================================
  // Upsets
  // ===========================================================================
  assign upset_o = (before_upset != '0) || (live_upset != '0) || (drop_upset != '0) ||
                   (owner_upset != '0) || (alloc_upset != '0) || (fill_upset != '0) ||
                   (whole_upset != '0) || (rd_upset != '0) || (free_upset != '0) ||
                   room_upset || room_two_upset || hand_pend_upset || hand_share_upset ||
                   hand_addr_upset;

endmodule
