// =============================================================================
// mrn_sched_prop_bind.sv
// Binds the scheduler properties
// =============================================================================

bind mrn_sched mrn_sched_prop u_sched_prop (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .pick         (pick),
  .pick_queue   (grant_queue),
  .pick_entry   (free_entry),
  .sq_cons      (sq_cons_q),
  .ring_clear   (qctl.ring_clear),
  .cap_fire     (cap_fire),
  .cap_entry    (cap_entry),
  .job_valid    (job.valid),
  .job_ready    (job.ready),
  .job          (job.job),
  .rel_valid    (rel_valid),
  .rel_buf      (rel_buf),
  .rel_recall   (rel_recall),
  .enc_valid    (rpt_enc.valid),
  .enc_id       (rpt_enc.job_id),
  .rrec_valid   (rpt_rrec.valid),
  .rrec_id      (rpt_rrec.job_id),
  .eng_valid    (eng_rpt_valid),
  .eng_id       (eng_rpt_id),
  .send         (send),
  .send_entry   (send_entry),
  .cpl_valid    (cpl.valid),
  .cpl_ready    (cpl.ready),
  .cpl_job_id   (cpl.job_id),
  .cpl_rec      (cpl.rec),
  .cpl_done     (cpl.done),
  .cpl_done_id  (cpl.done_job_id),
  .cpl_done_err (cpl.done_err),
  .acq_valid    (lock.acq_valid),
  .acq_job_id   (lock.acq_job_id),
  .acq_buf      (lock.acq_buf),
  .acq_done     (lock.acq_done),
  .acq_granted  (lock.acq_granted),
  .lock_rel     (lock.rel_valid),
  .lock_rel_buf (lock.rel_buf)
);
