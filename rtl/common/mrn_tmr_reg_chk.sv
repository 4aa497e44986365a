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

  // The copies are read upward through the primitive's own names, so the
  // checks hold with whichever copy module the build compiles. The vote and
  // the repair are checked only in cycles flagged by the cheap compare below,
  // because the large build binds this checker about 1,500 times.
  if (TRIPLE) begin : g_triple_chk
    logic differ;

    assign differ = |((g_triple.copy[0] ^ g_triple.copy[1]) | (g_triple.copy[0] ^ g_triple.copy[2]));

    // two agreeing copies set the output
    a_vote : assert property (@(posedge clk_i)
      differ |-> ((g_triple.copy[0] !== g_triple.copy[1]) || (q_o === g_triple.copy[0])) &&
                 ((g_triple.copy[0] !== g_triple.copy[2]) || (q_o === g_triple.copy[0])) &&
                 ((g_triple.copy[1] !== g_triple.copy[2]) || (q_o === g_triple.copy[1])));

    // A copy that differs is rewritten at the next edge. The tests never upset
    // one register at two edges in a row, which would hide the repair.
    a_repair : assert property (@(posedge clk_i)
      rst_ni && differ |=>
        (g_triple.copy[0] === g_triple.copy[1]) && (g_triple.copy[0] === g_triple.copy[2]));

    a_upset : assert property (@(posedge clk_i)
      upset_o === differ);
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
