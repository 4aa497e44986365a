// =============================================================================
// mrn_sched_tag_chk.sv
// Bound assertions of the tag buffer's shares, order and marks
// =============================================================================

// Every property is one clocked expression, so the proof reads the same text
// as the simulations. Array reads go through wires first. The checker is
// bound to the scheduler, because it reads the tag base of each queue in
// u_queue as well as the tag buffer.
module mrn_sched_tag_chk
  import mrn_pkg::*;
#(
  parameter  int unsigned NQ          = 16,
  parameter  int unsigned SHARES      = 4,
  parameter  int unsigned SHARE_DEPTH = 16,
  parameter  int unsigned RAISE_SPAN  = 32,
  localparam int unsigned SW          = (SHARES > 1) ? $clog2(SHARES) : 1,
  localparam int unsigned DW          = $clog2(SHARE_DEPTH)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic [NQ-1:0]     aborting,
  input  logic [RIDX_W-1:0] tag_base   [NQ],
  input  logic [RIDX_W-1:0] mark       [NQ],
  input  logic [NQ-1:0]     mark_valid,
  input  logic              live       [SHARES],
  input  logic              drop       [SHARES],
  input  logic [DW:0]       alloc      [SHARES],
  input  logic [DW:0]       fill       [SHARES],
  input  logic [DW:0]       free       [SHARES],
  input  logic [SHARES-1:0] assign_oh,
  input  logic              hand_pend,
  input  logic [SW-1:0]     hand_share,
  input  logic              hand,
  input  logic              fill_valid,
  input  logic              fill_write,
  input  logic [SW-1:0]     fill_share,
  input  logic [RIDX_W-1:0] fill_idx,
  input  logic [RIDX_W-1:0] rec_idx
);

  // ===========================================================================
  // Idle dropped shares
  // ===========================================================================
  // A dropped share with every read back and no hand-off left is idle, and
  // must be free by the next cycle.
  logic [SHARES-1:0] idle;
  logic [SHARES-1:0] idle_q;

  always_comb begin
    for (int unsigned s = 0; s < SHARES; s++) begin
      idle[s] = live[s] && drop[s] && (alloc[s] == fill[s]) &&
                !(hand_pend && (hand_share == SW'(s)));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) idle_q <= '0;
    else idle_q <= idle;
  end

  // ===========================================================================
  // Entries of each share
  // ===========================================================================
  // Reads issued and not yet handed off never exceed the share.
  logic [SHARES-1:0] overfull;

  always_comb begin
    for (int unsigned s = 0; s < SHARES; s++) begin
      overfull[s] = live[s] && (32'((DW + 1)'(alloc[s] - free[s])) > SHARE_DEPTH);
    end
  end

  // ===========================================================================
  // Index order of each share
  // ===========================================================================
  // From its assignment a share is filled with consecutive descriptors of
  // its queue, and hands its records off in that order, starting with the
  // first one filled. The hand-off's record comes from the entry RAM in the
  // next cycle.
  logic [SHARES-1:0] filled_q;
  logic [RIDX_W-1:0] fill_next_q [SHARES];
  logic [RIDX_W-1:0] hand_next_q [SHARES];
  logic              hand_q;
  logic [SW-1:0]     read_share_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      filled_q <= '0;
      hand_q   <= 1'b0;
    end else begin
      hand_q <= hand;
      for (int unsigned s = 0; s < SHARES; s++) begin
        if (assign_oh[s]) begin
          filled_q[s] <= 1'b0;
        end else if (fill_write && (fill_share == SW'(s))) begin
          filled_q[s]    <= 1'b1;
          fill_next_q[s] <= fill_idx + 1'b1;
          if (!filled_q[s]) hand_next_q[s] <= fill_idx;
        end
        if (hand_q && (read_share_q == SW'(s))) hand_next_q[s] <= rec_idx + 1'b1;
      end
    end
    if (hand) read_share_q <= hand_share;
  end

  logic              fill_live;
  logic              fill_filled;
  logic [RIDX_W-1:0] fill_expect;
  logic [RIDX_W-1:0] hand_expect;

  assign fill_live   = live[fill_share];
  assign fill_filled = filled_q[fill_share];
  assign fill_expect = fill_next_q[fill_share];
  assign hand_expect = hand_next_q[read_share_q];

  // ===========================================================================
  // Span of the clear marks
  // ===========================================================================
  // The clears raised in an abort are kept for the RAISE_SPAN indexes below
  // the mark, taken modulo that span, so the queue's tag base must never lie
  // further below the mark. The mark stays valid after the abort ends while
  // the base follows SQ_CONS past it, so only aborting queues are checked.
  logic [RIDX_W-1:0] span  [NQ];
  logic [NQ-1:0]     watch;

  for (genvar q = 0; q < NQ; q++) begin : g_span
    assign span[q]  = mark[q] - tag_base[q];
    assign watch[q] = aborting[q] && mark_valid[q];
  end

  // ===========================================================================
  // Ownership, order and span checks
  // ===========================================================================
  for (genvar s = 0; s < SHARES; s++) begin : g_share
    a_idle_freed : assert property (@(posedge clk_i) !rst_ni || !(idle_q[s] && idle[s]));

    a_share_bound : assert property (@(posedge clk_i) !rst_ni || !overfull[s]);
  end

  a_fill_owned : assert property (@(posedge clk_i) !rst_ni || !fill_valid || fill_live);

  a_fill_order : assert property (@(posedge clk_i)
    !rst_ni || !fill_write || !fill_filled || (fill_idx == fill_expect));

  a_hand_order : assert property (@(posedge clk_i) !rst_ni || !hand_q || (rec_idx == hand_expect));

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    a_mark_span : assert property (@(posedge clk_i)
      !rst_ni || !watch[q] || (32'(span[q]) <= RAISE_SPAN));
  end

endmodule

bind mrn_sched mrn_sched_tag_chk #(
  .NQ          (NQ),
  .SHARES      (SH),
  .SHARE_DEPTH (SD)
) u_tag_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .aborting   (aborting_q),
  .tag_base   (u_queue.tag_base_q),
  .mark       (u_tag.mark_q),
  .mark_valid (u_tag.mark_valid_q),
  .live       (u_tag.u_share.live_q),
  .drop       (u_tag.u_share.drop_q),
  .alloc      (u_tag.u_share.alloc_q),
  .fill       (u_tag.u_share.fill_q),
  .free       (u_tag.u_share.free_q),
  .assign_oh  (u_tag.u_share.assign_oh),
  .hand_pend  (u_tag.u_share.hand_pend_q),
  .hand_share (u_tag.u_share.hand_share_q),
  .hand       (tag_hand),
  .fill_valid (tag_fire),
  .fill_write (u_tag.fill_we),
  .fill_share (u_tag.fill_share_i),
  .fill_idx   (cap_job.ring_idx),
  .rec_idx    (tag_rec.ring_idx)
);
