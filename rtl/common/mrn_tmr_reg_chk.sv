// =============================================================================
// mrn_tmr_reg_chk.sv
// Vote and repair checks of the triplicated register
// =============================================================================

module mrn_tmr_reg_chk #(
  parameter int unsigned WIDTH  = 1,
  parameter bit          TRIPLE = 1'b1
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [WIDTH-1:0] q_o,
  input logic             upset_o
);

  if (TRIPLE) begin : g_triple_chk
    logic [WIDTH-1:0] copy [3];
    logic             differ;
    logic             pair;
    logic [WIDTH-1:0] majority;

    // The copies are read upward through the primitive's own names, so the
    // checks hold with whichever copy module the build compiles.
    assign copy[0] = g_triple.copy[0];
    assign copy[1] = g_triple.copy[1];
    assign copy[2] = g_triple.copy[2];

    // Case equality leaves a register whose copies agree on an unknown value
    // outside the checks, as four-state simulation needs.
    assign differ   = (copy[0] !== copy[1]) || (copy[0] !== copy[2]);
    assign pair     = (copy[0] === copy[1]) || (copy[0] === copy[2]) || (copy[1] === copy[2]);
    assign majority = (copy[1] === copy[2]) ? copy[1] : copy[0];

    // two agreeing copies set the output
    a_vote : assert property (@(posedge clk_i)
      pair |-> (q_o === majority));

    // One copy that differs is rewritten at the next edge. The tests never
    // upset one register at two edges in a row, which would hide the repair.
    a_repair : assert property (@(posedge clk_i)
      rst_ni && differ && pair |=> !differ);

    a_upset : assert property (@(posedge clk_i)
      $isunknown(upset_o) || (upset_o == differ));
  end

endmodule

bind mrn_tmr_reg mrn_tmr_reg_chk #(
  .WIDTH  (WIDTH),
  .TRIPLE (TRIPLE)
) u_tmr_chk (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .q_o    (q_o),
  .upset_o(upset_o)
);
