// =============================================================================
// mrn_rrec_chdeint_chk.sv
// Channel de-interleaver input window checker
// =============================================================================

module mrn_rrec_chdeint_chk
  import mrn_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,

  input logic       writing,
  input logic [5:0] win_count,
  input logic       seg_write,
  input logic [7:0] seg_count,
  input logic       in_ready
);

  localparam int unsigned WINDOW = 32;
  localparam int unsigned BEAT   = LLR_PER_WORD;

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // Input window room
  // ---------------------------------------------------------------------------
  // The values left once this cycle's segment is written, plus a full beat,
  // must fit the window. The ready is asserted exactly when they do, so the
  // input rate is bounded from both sides.
  int unsigned held_after;

  assign held_after = int'(win_count) - (seg_write ? int'(seg_count) : 0);

  a_seg_held: assert property (seg_write |-> seg_count <= 8'(win_count));

  a_ready_room: assert property (writing && held_after + BEAT <= WINDOW |-> in_ready);

  a_room_ready: assert property (in_ready |-> writing && held_after + BEAT <= WINDOW);

  c_ready_write: cover property (in_ready && seg_write);

endmodule
