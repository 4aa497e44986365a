// =============================================================================
// mrn_sc_node_chk.sv
// Assertions on the least reliable search of a path
// =============================================================================

module mrn_sc_node_chk
  import mrn_eng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic spec_start,
    input logic spec_valid
);

  // First round alone, then pairs, and the last round always registered
  localparam int unsigned LATENCY = LOG_P / 2 + 1;

  a_search_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_start |-> ##LATENCY spec_valid)
  else $error("search result not %0d cycles after the node", LATENCY);

  a_search_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_valid |-> $past(spec_start, LATENCY))
  else $error("search result without a node %0d cycles before", LATENCY);

endmodule
