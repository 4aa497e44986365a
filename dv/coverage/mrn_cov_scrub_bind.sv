// =============================================================================
// mrn_cov_scrub_bind.sv
// Binds the scrubber cover module
// =============================================================================

bind mrn_csr_scrub mrn_cov_scrub u_cov_scrub (
  .clk_i                 (clk_i),
  .rst_ni                (rst_ni),
  .scrub_clean           (scrub_clean),
  .scrub_single          (scrub_single),
  .scrub_report          (scrub_report),
  .scrub_held_by_flag    (scrub_held_by_flag),
  .scrub_held_by_doorbell(scrub_held_by_doorbell),
  .scrub_cancel          (scrub_cancel)
);
