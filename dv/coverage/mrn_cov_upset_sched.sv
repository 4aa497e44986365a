// =============================================================================
// mrn_cov_upset_sched.sv
// Upsets seen in each scheduler sub-unit
// =============================================================================

module mrn_cov_upset_sched (
  input logic clk_i,
  input logic rst_ni,
  input logic arb_upset,
  input logic fetch_upset,
  input logic table_upset,
  input logic tag_upset,
  input logic retire_upset,
  input logic own_upset
);

  mrn_cov_upset_arb_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arb_upset);

  mrn_cov_upset_fetch_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fetch_upset);

  mrn_cov_upset_table_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) table_upset);

  mrn_cov_upset_tag_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tag_upset);

  mrn_cov_upset_retire_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) retire_upset);

  mrn_cov_upset_sched_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) own_upset);

endmodule
