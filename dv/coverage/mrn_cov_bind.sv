// =============================================================================
// mrn_cov_bind.sv
// Binds the cover modules into mrn_top and its units
// =============================================================================

// Engine signals are listed per build, because the small build has one engine.
`ifdef MRN_BUILD_SMALL
`define MRN_COV_ENG(bus, field) bus[0].field
`else
`define MRN_COV_ENG(bus, field) {bus[1].field, bus[0].field}
`endif

bind mrn_top mrn_cov_top u_cov (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .cmd_abort      (qctl.cmd_abort),
  .cmd_commit     (qctl.cmd_commit),
  .cap_valid      (qctl.cap_valid),
  .cap_queue      (qctl.cap_queue),
  .eng_offline    (qctl.eng_offline),
  .sq_base        (qctl.sq_base),
  .desc_req_valid (rd[RD_DESC].req_valid),
  .desc_req_ready (rd[RD_DESC].req_ready),
  .desc_req_addr  (rd[RD_DESC].req_addr),
  .desc_dat_valid (rd[RD_DESC].dat_valid),
  .desc_dat_ready (rd[RD_DESC].dat_ready),
  .desc_dat_last  (rd[RD_DESC].dat_last),
  .dispatch_valid (dispatch.valid),
  .dispatch_ready (dispatch.ready),
  .dispatch_job   (dispatch.job),
  .enc_valid      (enc_job.valid),
  .enc_ready      (enc_job.ready),
  .enc_job        (enc_job.job),
  .rrec_valid     (rrec_job.valid),
  .rrec_ready     (rrec_job.ready),
  .rrec_job       (rrec_job.job),
  .llr_done       (`MRN_COV_ENG(eng_llr, done)),
  .llr_buf        (`MRN_COV_ENG(eng_llr, buf_sel)),
  .eng_busy       (`MRN_COV_ENG(eng, busy)),
  .rel_valid      (`MRN_COV_ENG(eng, rel_valid)),
  .rel_buf        (`MRN_COV_ENG(eng, rel_buf)),
  .rel_recall     (`MRN_COV_ENG(eng, rel_recall)),
  .rpt_enc_valid  (rpt_enc.valid),
  .rpt_enc_ready  (rpt_enc.ready),
  .rpt_enc_job_id (rpt_enc.job_id),
  .rpt_eng_valid  (`MRN_COV_ENG(rpt_eng, valid)),
  .rpt_eng_ready  (`MRN_COV_ENG(rpt_eng, ready)),
  .rpt_eng_job_id (`MRN_COV_ENG(rpt_eng, job_id)),
  .cpl_valid      (cpl.valid),
  .cpl_ready      (cpl.ready),
  .cpl_job_id     (cpl.job_id),
  .rec_req_valid  (wr[WR_CPL].req_valid),
  .rec_req_ready  (wr[WR_CPL].req_ready),
  .rec_req_beats  (wr[WR_CPL].req_beats)
);

bind mrn_sel mrn_cov_sel u_cov_sel (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .op_valid   (op.valid),
  .op_kind    (op.kind),
  .live       (op.live),
  .metric     (op.metric),
  .rpt_valid  (rpt.valid),
  .rpt_ready  (rpt.ready),
  .rpt_status (rpt.status)
);

bind mrn_sched mrn_cov_upset_sched u_cov_upset (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .arb_upset   (arb_upset),
  .fetch_upset (fetch_upset),
  .table_upset (table_upset),
  .tag_upset   (tag_upset),
  .retire_upset(retire_upset),
  .own_upset   (own_upset)
);

bind mrn_csr mrn_cov_upset_csr u_cov_upset (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .own_upset(own_upset)
);

`undef MRN_COV_ENG
