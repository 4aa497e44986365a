// =============================================================================
// mrn_enc_bind.sv
// Binds the assertion checker into mrn_enc
// =============================================================================

bind mrn_enc mrn_enc_chk u_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_req_valid(rd.req_valid),
    .rd_req_ready(rd.req_ready),
    .rd_req_addr (rd.req_addr),
    .rd_req_len  (rd.req_len),
    .wr_req_valid(wr.req_valid),
    .wr_req_ready(wr.req_ready),
    .wr_req_addr (wr.req_addr),
    .wr_req_beats(wr.req_beats),
    .wr_dat_valid(wr.dat_valid),
    .wr_dat_ready(wr.dat_ready),
    .wr_dat_data (wr.dat_data),
    .wr_dat_strb (wr.dat_strb),
    .wr_dat_last (wr.dat_last),
    .rpt_valid   (rpt.valid),
    .rpt_ready   (rpt.ready),
    .rpt_job_id  (rpt.job_id),
    .rpt_cycles  (rpt.cycles),
    .rpt_status  (rpt.status),
    .tbl_valid   (tbl.valid),
    .tbl_ready   (tbl.ready),
    .tbl_buf_sel (tbl.buf_sel),
    .complete    (u_tbl.complete_q),
    .now         (now_q)
);
