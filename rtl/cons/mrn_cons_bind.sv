// =============================================================================
// mrn_cons_bind.sv
// Binds the assertion checker into mrn_cons
// =============================================================================

bind mrn_cons mrn_cons_chk u_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .job_valid  (job.valid),
    .job_ready  (job.ready),
    .job_job    (job.job),
    .enc_valid  (enc_job.valid),
    .enc_ready  (enc_job.ready),
    .enc_job    (enc_job.job),
    .enc_code   (enc_job.code),
    .rrec_valid (rrec_job.valid),
    .rrec_ready (rrec_job.ready),
    .rrec_job   (rrec_job.job),
    .rrec_code  (rrec_job.code),
    .tbl_valid  (out_valid_q),
    .tbl_ready  (out_ready),
    .tbl_enc    (out_enc_q),
    .tbl_kind   (out_kind_q),
    .tbl_addr   (out_addr_q),
    .tbl_data   (out_data_q),
    .tbl_buf_sel(out_enc_q ? enc_buf_q : job_q.ibuf),
    .rel_start  (rel_start),
    .rel_done   (rel_done),
    .pf_limit   (pf_limit_q)
);
