// =============================================================================
// mrn_rrec_lock_bind.sv
// Binds the lock table properties
// =============================================================================

bind mrn_rrec_lock mrn_rrec_lock_prop u_prop (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .acq_valid       (lock.acq_valid),
  .acq_job_id      (lock.acq_job_id),
  .acq_buf         (lock.acq_buf),
  .acq_op          (lock.acq_op),
  .acq_a_len       (lock.acq_a_len),
  .acq_e_len       (lock.acq_e_len),
  .acq_first       (lock.acq_first),
  .acq_done        (lock.acq_done),
  .acq_granted     (lock.acq_granted),
  .acq_bad         (lock.acq_bad),
  .rel_valid       (lock.rel_valid),
  .rel_buf         (lock.rel_buf),
  .rel_flip        (lock.rel_flip),
  .rel_last        (lock.rel_last),
  .rel_first       (lock.rel_first),
  .rel_valid_after (lock.rel_valid_after),
  .inv_valid       (comb.inv_valid),
  .inv_buf         (comb.inv_buf),
  .look_buf        (look_buf_i),
  .look_slot       (look_slot_o),
  .look_valid      (look_valid_o)
);
