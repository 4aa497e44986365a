// =============================================================================
// mrn_cov_burst.sv
// Record write burst of one length
// =============================================================================

module mrn_cov_burst #(
  parameter int BEATS = 1
) (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        req_valid,
  input logic        req_ready,
  input logic [10:0] req_beats
);

  mrn_cov_burst_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  req_valid && req_ready && req_beats == 11'(BEATS));

endmodule
