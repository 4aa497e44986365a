// =============================================================================
// mrn_rrec_bind.sv
// Binds the rate recovery checker
// =============================================================================

bind mrn_rrec mrn_rrec_chk u_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .job_valid    (job.valid),
  .job_ready    (job.ready),
  .job_job      (job.job),
  .fifo_count   (fifo_count),
  .fifo_pop     (fifo_pop),
  .tag_push     (req_take),
  .tag_ready    (tag_ready),
  .out_push     (sb_out_valid),
  .out_ready    (out_ready),
  .sb_busy      (sb_busy),
  .rd_req_valid (llr_rd.req_valid),
  .rd_req_ready (llr_rd.req_ready),
  .rd_req_addr  (llr_rd.req_addr),
  .rd_req_len   (llr_rd.req_len),
  .rpt_valid    (rpt.valid),
  .rpt_ready    (rpt.ready),
  .rpt_job_id   (rpt.job_id),
  .rpt_status   (rpt.status),
  .hand         (hand),
  .back_done    (back_q == B_DONE),
  .back_read    (back_q == B_READ),
  .sb_out_valid (sb_out_valid),
  .acq_grant    (u_lock.acq_grant),
  .acq_valid    (lock.acq_valid),
  .acq_done     (lock.acq_done),
  .acq_free     (u_lock.acq_free),
  .rel_valid    (lock.rel_valid),
  .rel_owned    (u_lock.owned[u_lock.rel_idx]),
  .owned_q      (u_lock.owned_q),
  .pop_combine  (pop_combine),
  .pop_owned    (u_lock.owned[u_lock.look_buf_i]),
  .pop_owner    (u_lock.owner_q[u_lock.look_buf_i]),
  .pop_job_id   (fifo_out.job.job_id)
);
