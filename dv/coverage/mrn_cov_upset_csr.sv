// =============================================================================
// mrn_cov_upset_csr.sv
// Upsets seen in the register block
// =============================================================================

module mrn_cov_upset_csr (
  input logic clk_i,
  input logic rst_ni,
  input logic own_upset
);

  mrn_cov_upset_csr_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) own_upset);

endmodule
