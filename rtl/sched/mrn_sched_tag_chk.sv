// =============================================================================
// mrn_sched_tag_chk.sv
// Bound assertions of the tag buffer's share ownership
// =============================================================================

module mrn_sched_tag_chk #(
  parameter  int unsigned SHARES      = 4,
  parameter  int unsigned SHARE_DEPTH = 16,
  localparam int unsigned SW          = (SHARES > 1) ? $clog2(SHARES) : 1,
  localparam int unsigned DW          = $clog2(SHARE_DEPTH)
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          live      [SHARES],
  input  logic          drop      [SHARES],
  input  logic [DW:0]   alloc     [SHARES],
  input  logic [DW:0]   fill      [SHARES],
  input  logic          hand_pend,
  input  logic [SW-1:0] hand_share,
  input  logic          fill_valid,
  input  logic [SW-1:0] fill_share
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
  // Ownership checks
  // ===========================================================================
  for (genvar s = 0; s < SHARES; s++) begin : g_share
    a_idle_freed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(idle_q[s] && idle[s]));
  end

  a_fill_owned : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid |-> live[fill_share]);

endmodule

bind mrn_sched_tag mrn_sched_tag_chk #(
  .SHARES      (SHARES),
  .SHARE_DEPTH (SHARE_DEPTH)
) u_tag_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .live       (live_q),
  .drop       (drop_q),
  .alloc      (alloc_q),
  .fill       (fill_q),
  .hand_pend  (hand_pend_q),
  .hand_share (hand_share_q),
  .fill_valid (fill_i),
  .fill_share (fill_share_i)
);
