// =============================================================================
// mrn_csr_ctx_bind.sv
// Binds the context properties
// =============================================================================

bind mrn_csr mrn_csr_ctx_prop u_ctx_prop (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .psel_i      (psel_i),
  .penable_i   (penable_i),
  .pwrite_i    (pwrite_i),
  .paddr_i     (paddr_i),
  .pwdata_i    (pwdata_i),
  .prdata_o    (prdata_o),
  .pready_o    (pready_o),
  .cap_valid   (qctl.cap_valid),
  .cap_queue   (qctl.cap_queue),
  .cap_ctx     (qctl.cap_ctx),
  .cap_gen     (qctl.cap_gen),
  .cap_ecc_dbl (qctl.cap_ecc_dbl),
  .cmd_commit  (qctl.cmd_commit),
  .scrub_fix   (scrub_fix),
  .state_shadow(shadow_q),
  .state_active(active_q),
  .state_gen   (gen_q),
  .state_inject(ecc_inject_q)
);
