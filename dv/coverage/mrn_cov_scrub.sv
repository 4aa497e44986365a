// =============================================================================
// mrn_cov_scrub.sv
// Outcomes of the context scrubber
// =============================================================================

module mrn_cov_scrub (
  input logic clk_i,
  input logic rst_ni,
  input logic scrub_clean,
  input logic scrub_single,
  input logic scrub_report,
  input logic scrub_held_by_flag,
  input logic scrub_held_by_doorbell,
  input logic scrub_cancel
);

  mrn_cov_scrub_clean_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_clean);

  mrn_cov_scrub_single_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_single);

  mrn_cov_scrub_report_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_report);

  mrn_cov_scrub_held_by_flag_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_held_by_flag);

  mrn_cov_scrub_held_by_doorbell_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_held_by_doorbell);

  mrn_cov_scrub_cancel_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_cancel);

endmodule
