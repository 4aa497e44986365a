// =============================================================================
// mrn_sched_table.sv
// Job table, waiting list, dispatch and report merge
// =============================================================================

module mrn_sched_table
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_sched_table_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  parameter int unsigned NE = NUM_ENGINES,
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned EW = (NE > 1) ? $clog2(NE) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1,
  localparam int unsigned PEND_W = $clog2(JE + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // allocation from the registered fetch grant
  input  logic                alloc_i,
  input  logic [QW-1:0]       alloc_queue_i,
  input  logic [NQ-1:0]       alloc_oh_i,
  input  logic [RIDX_W-1:0]   alloc_idx_i,
  input  logic                alloc_dec_i,
  output logic                free_valid_o,
  output logic [JW-1:0]       free_entry_o,

  // capture
  input  logic                cap_fire_i,
  input  logic [JW-1:0]       cap_entry_i,
  input  job_t                cap_job_i,
  input  status_e             cap_status_i,

  // dispatch
  output logic                job_valid_o,
  input  logic                job_ready_i,
  output job_t                job_o,

  // engine input buffers
  input  logic [NE-1:0]       eng_offline_i,
  input  logic [NE-1:0]       rel_valid_i,
  input  logic [NE-1:0]       rel_buf_i,
  input  logic [NE-1:0]       rel_recall_i,
  input  logic [NE-1:0]       eng_busy_i,
  output logic [1:0]          resv_o [NE],
  output logic [NE-1:0]       eng_owed_o,

  // combining locks
  output logic                acq_valid_o,
  output logic [JW-1:0]       acq_job_id_o,
  output logic [CBUF_W-1:0]   acq_buf_o,
  output logic [3:0]          acq_op_o,
  output logic [ALEN_W-1:0]   acq_a_len_o,
  output logic [ELEN_W-1:0]   acq_e_len_o,
  output logic                acq_first_o,
  input  logic                acq_done_i,
  input  logic                acq_granted_i,
  input  logic                acq_bad_i,
  output logic                rel_valid_o,
  output logic [CBUF_W-1:0]   rel_buf_o,
  output logic                rel_flip_o,
  output logic                rel_last_o,
  output logic                rel_first_o,
  input  logic                rel_valid_after_i,
  output logic                inv_valid_o,
  output logic [CBUF_W-1:0]   inv_buf_o,
  output logic                bad_log_o,
  output logic [JW-1:0]       bad_log_entry_o,

  // abort
  input  logic [NQ-1:0]       abort_mark_i,

  // reports
  input  logic                enc_valid_i,
  input  logic [JW-1:0]       enc_id_i,
  input  status_e             enc_status_i,
  input  logic [METRIC_W-1:0] enc_metric_i,
  input  logic [CYCLE_W-1:0]  enc_cycles_i,
  input  logic                rrec_valid_i,
  input  logic [JW-1:0]       rrec_id_i,
  input  status_e             rrec_status_i,
  input  logic [NE-1:0]       eng_valid_i,
  input  logic [JW-1:0]       eng_id_i     [NE],
  input  status_e             eng_status_i [NE],
  input  logic [METRIC_W-1:0] eng_metric_i [NE],
  input  logic [CYCLE_W-1:0]  eng_cycles_i [NE],

  // retire point
  input  logic                send_i,
  input  logic [JW-1:0]       send_entry_i,
  input  logic                done_ok_i,
  input  logic                done_err_i,
  input  logic [JW-1:0]       done_entry_i,
  output logic [JE-1:0]       ready_vec_o,
  output logic [QW-1:0]       ent_queue_o  [JE],
  output cpl_rec_t            ent_rec_o    [JE],
  output logic [GRP_W-1:0]    ent_group_o  [JE],

  // occupancy for fetch eligibility
  output logic [PEND_W-1:0]   q_pend_o     [NQ],
  output logic [NQ-1:0]       lock_wait_o,
  output logic [PEND_W-1:0]   dec_pend_o,
  output logic [PEND_W-1:0]   enc_pend_o,

  // queues with a job whose record has left before its engine report
  output logic [NQ-1:0]       owed_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  // entry view
  ent_state_e          state_q     [JE];
  logic                need_main_q [JE];
  logic                need_rrec_q [JE];
  logic [JE-1:0]       wait_vec;
  logic [JE-1:0]       older_q     [JE];
  logic [RIDX_W-1:0]   ring_idx_q  [JE];
  logic [QW-1:0]       queue_q     [JE];
  logic                cnt_dec_q   [JE];
  status_e             status_q    [JE];
  logic [METRIC_W-1:0] metric_q    [JE];
  logic [CYCLE_W-1:0]  cycles_q    [JE];
  logic [TAG_W-1:0]    tag_q       [JE];
  logic [GEN_W-1:0]    gen_q       [JE];
  logic [GRP_W-1:0]    group_q     [JE];
  logic                op_dec_q    [JE];
  logic [CBUF_W-1:0]   cbuf_q      [JE];
  logic [JE-1:0]       cbuf_ok_q;
  logic                cfirst_q    [JE];
  logic                clast_q     [JE];
  logic [JE-1:0]       same_q      [JE];
  logic [JE-1:0]       aborted;
  logic [JE-1:0]       comb_need;

  // locks
  logic                acq_busy;
  logic [JE-1:0]       locked_q;
  logic [JE-1:0]       sent_q;
  logic [JE-1:0]       cvalid_q;
  logic [JE-1:0]       cfinal_q;
  logic                send_cvalid;

  // dispatch and engine buffers
  logic                disp_fire;
  logic [JW-1:0]       disp_entry;
  logic [EW-1:0]       pick_engine;
  logic                pick_ibuf;
  logic [JE-1:0]       queue_head;
  logic [1:0]          resv_q      [NE];
  logic [JW-1:0]       buf_entry_q [NE][2];
  logic                drop_fire;
  logic [JW-1:0]       drop_entry;
  logic [PEND_W-1:0]   dec_pend_q;
  logic [PEND_W-1:0]   enc_pend_q;

  // reports and recalls
  logic                main_hit    [JE];
  logic                rrec_hit    [JE];
  status_e             merged      [JE];
  logic [METRIC_W-1:0] main_metric [JE];
  logic [CYCLE_W-1:0]  main_cycles [JE];
  logic [JE-1:0]       recall_hit;
  logic [JE-1:0]       recall_end;
  logic [PEND_W-1:0]   recall_queue_count [NQ];
  logic [PEND_W-1:0]   recall_dec_count;
  logic [PEND_W-1:0]   recall_enc_count;
  logic [JE-1:0]       early;
  logic [JE-1:0]       owe_q;
  logic [JE-1:0]       owe_clear;

  // copy disagreement
  logic                entry_upset;
  logic                field_upset;
  logic                lock_upset;
  logic                dispatch_upset;
  logic                report_upset;

  // ===========================================================================
  // Entry states, free entry and allocation order
  // ===========================================================================
  mrn_sched_table_entry #(
    .JE (JE)
  ) u_entry (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alloc_i      (alloc_i),
    .free_valid_o (free_valid_o),
    .free_entry_o (free_entry_o),
    .cap_fire_i   (cap_fire_i),
    .cap_entry_i  (cap_entry_i),
    .cap_status_i (cap_status_i),
    .aborted_i    (aborted),
    .comb_need_i  (comb_need),
    .disp_fire_i  (disp_fire),
    .disp_entry_i (disp_entry),
    .acq_busy_i   (acq_busy),
    .acq_entry_i  (acq_job_id_o),
    .lock_bad_i   (bad_log_o),
    .main_hit_i   (main_hit),
    .rrec_hit_i   (rrec_hit),
    .recall_hit_i (recall_hit),
    .recall_end_i (recall_end),
    .early_i      (early),
    .owe_i        (owe_q),
    .owe_clear_i  (owe_clear),
    .send_i       (send_i),
    .send_entry_i (send_entry_i),
    .done_ok_i    (done_ok_i),
    .done_err_i   (done_err_i),
    .done_entry_i (done_entry_i),
    .state_o      (state_q),
    .need_main_o  (need_main_q),
    .need_rrec_o  (need_rrec_q),
    .wait_o       (wait_vec),
    .older_o      (older_q),
    .drop_fire_o  (drop_fire),
    .drop_entry_o (drop_entry),
    .upset_o      (entry_upset)
  );

  // ===========================================================================
  // Entry fields
  // ===========================================================================
  mrn_sched_table_field #(
    .NQ (NQ),
    .JE (JE)
  ) u_field (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_i       (alloc_i),
    .alloc_queue_i (alloc_queue_i),
    .alloc_idx_i   (alloc_idx_i),
    .alloc_dec_i   (alloc_dec_i),
    .free_entry_i  (free_entry_o),
    .cap_fire_i    (cap_fire_i),
    .cap_entry_i   (cap_entry_i),
    .cap_job_i     (cap_job_i),
    .cap_status_i  (cap_status_i),
    .state_i       (state_q),
    .main_hit_i    (main_hit),
    .rrec_hit_i    (rrec_hit),
    .merged_i      (merged),
    .main_metric_i (main_metric),
    .main_cycles_i (main_cycles),
    .lock_bad_i    (bad_log_o),
    .acq_entry_i   (acq_job_id_o),
    .abort_mark_i  (abort_mark_i),
    .sent_i        (sent_q),
    .ring_idx_o    (ring_idx_q),
    .queue_o       (queue_q),
    .cnt_dec_o     (cnt_dec_q),
    .status_o      (status_q),
    .metric_o      (metric_q),
    .cycles_o      (cycles_q),
    .tag_o         (tag_q),
    .gen_o         (gen_q),
    .group_o       (group_q),
    .op_dec_o      (op_dec_q),
    .cbuf_o        (cbuf_q),
    .cbuf_ok_o     (cbuf_ok_q),
    .cfirst_o      (cfirst_q),
    .clast_o       (clast_q),
    .same_o        (same_q),
    .aborted_o     (aborted),
    .comb_need_o   (comb_need),
    .upset_o       (field_upset)
  );

  // ===========================================================================
  // Combining locks
  // ===========================================================================
  mrn_sched_table_lock #(
    .NQ (NQ),
    .JE (JE)
  ) u_lock (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_i           (alloc_i),
    .free_entry_i      (free_entry_o),
    .cap_fire_i        (cap_fire_i),
    .cap_entry_i       (cap_entry_i),
    .cap_job_i         (cap_job_i),
    .queue_head_i      (queue_head),
    .comb_need_i       (comb_need),
    .aborted_i         (aborted),
    .older_i           (older_q),
    .queue_i           (queue_q),
    .status_i          (status_q),
    .cbuf_i            (cbuf_q),
    .cbuf_ok_i         (cbuf_ok_q),
    .cfirst_i          (cfirst_q),
    .clast_i           (clast_q),
    .acq_valid_o       (acq_valid_o),
    .acq_job_id_o      (acq_job_id_o),
    .acq_buf_o         (acq_buf_o),
    .acq_op_o          (acq_op_o),
    .acq_a_len_o       (acq_a_len_o),
    .acq_e_len_o       (acq_e_len_o),
    .acq_first_o       (acq_first_o),
    .acq_done_i        (acq_done_i),
    .acq_granted_i     (acq_granted_i),
    .acq_bad_i         (acq_bad_i),
    .rel_valid_o       (rel_valid_o),
    .rel_buf_o         (rel_buf_o),
    .rel_flip_o        (rel_flip_o),
    .rel_last_o        (rel_last_o),
    .rel_first_o       (rel_first_o),
    .rel_valid_after_i (rel_valid_after_i),
    .inv_valid_o       (inv_valid_o),
    .inv_buf_o         (inv_buf_o),
    .bad_log_o         (bad_log_o),
    .bad_log_entry_o   (bad_log_entry_o),
    .send_i            (send_i),
    .send_entry_i      (send_entry_i),
    .acq_busy_o        (acq_busy),
    .lock_wait_o       (lock_wait_o),
    .locked_o          (locked_q),
    .sent_o            (sent_q),
    .cvalid_o          (cvalid_q),
    .cfinal_o          (cfinal_q),
    .send_cvalid_o     (send_cvalid),
    .upset_o           (lock_upset)
  );

  // ===========================================================================
  // Dispatch, engine buffers and waiting counts
  // ===========================================================================
  mrn_sched_table_dispatch #(
    .NQ (NQ),
    .NE (NE),
    .JE (JE)
  ) u_dispatch (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .alloc_i              (alloc_i),
    .alloc_oh_i           (alloc_oh_i),
    .alloc_dec_i          (alloc_dec_i),
    .cap_fire_i           (cap_fire_i),
    .cap_entry_i          (cap_entry_i),
    .cap_job_i            (cap_job_i),
    .cap_status_i         (cap_status_i),
    .state_i              (state_q),
    .wait_i               (wait_vec),
    .older_i              (older_q),
    .same_i               (same_q),
    .queue_i              (queue_q),
    .cnt_dec_i            (cnt_dec_q),
    .op_dec_i             (op_dec_q),
    .need_main_i          (need_main_q),
    .aborted_i            (aborted),
    .comb_need_i          (comb_need),
    .locked_i             (locked_q),
    .owe_i                (owe_q),
    .job_valid_o          (job_valid_o),
    .job_ready_i          (job_ready_i),
    .job_o                (job_o),
    .disp_fire_o          (disp_fire),
    .disp_entry_o         (disp_entry),
    .pick_engine_o        (pick_engine),
    .pick_ibuf_o          (pick_ibuf),
    .queue_head_o         (queue_head),
    .eng_offline_i        (eng_offline_i),
    .rel_valid_i          (rel_valid_i),
    .rel_buf_i            (rel_buf_i),
    .resv_o               (resv_q),
    .buf_entry_o          (buf_entry_q),
    .eng_owed_o           (eng_owed_o),
    .drop_fire_i          (drop_fire),
    .drop_entry_i         (drop_entry),
    .recall_queue_count_i (recall_queue_count),
    .recall_dec_count_i   (recall_dec_count),
    .recall_enc_count_i   (recall_enc_count),
    .q_pend_o             (q_pend_o),
    .dec_pend_o           (dec_pend_q),
    .enc_pend_o           (enc_pend_q),
    .upset_o              (dispatch_upset)
  );

  assign resv_o     = resv_q;
  assign dec_pend_o = dec_pend_q;
  assign enc_pend_o = enc_pend_q;

  // ===========================================================================
  // Report merge, recall and early record
  // ===========================================================================
  mrn_sched_table_report #(
    .NQ (NQ),
    .NE (NE),
    .JE (JE)
  ) u_report (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .state_i              (state_q),
    .status_i             (status_q),
    .queue_i              (queue_q),
    .cnt_dec_i            (cnt_dec_q),
    .op_dec_i             (op_dec_q),
    .need_main_i          (need_main_q),
    .need_rrec_i          (need_rrec_q),
    .aborted_i            (aborted),
    .disp_fire_i          (disp_fire),
    .disp_entry_i         (disp_entry),
    .pick_engine_i        (pick_engine),
    .pick_ibuf_i          (pick_ibuf),
    .job_valid_i          (job_valid_o),
    .job_ready_i          (job_ready_i),
    .job_id_i             (job_o.job_id),
    .resv_i               (resv_q),
    .buf_entry_i          (buf_entry_q),
    .rel_valid_i          (rel_valid_i),
    .rel_buf_i            (rel_buf_i),
    .rel_recall_i         (rel_recall_i),
    .eng_busy_i           (eng_busy_i),
    .enc_valid_i          (enc_valid_i),
    .enc_id_i             (enc_id_i),
    .enc_status_i         (enc_status_i),
    .enc_metric_i         (enc_metric_i),
    .enc_cycles_i         (enc_cycles_i),
    .rrec_valid_i         (rrec_valid_i),
    .rrec_id_i            (rrec_id_i),
    .rrec_status_i        (rrec_status_i),
    .eng_valid_i          (eng_valid_i),
    .eng_id_i             (eng_id_i),
    .eng_status_i         (eng_status_i),
    .eng_metric_i         (eng_metric_i),
    .eng_cycles_i         (eng_cycles_i),
    .main_hit_o           (main_hit),
    .rrec_hit_o           (rrec_hit),
    .merged_o             (merged),
    .main_metric_o        (main_metric),
    .main_cycles_o        (main_cycles),
    .recall_hit_o         (recall_hit),
    .recall_end_o         (recall_end),
    .recall_queue_count_o (recall_queue_count),
    .recall_dec_count_o   (recall_dec_count),
    .recall_enc_count_o   (recall_enc_count),
    .early_o              (early),
    .owe_o                (owe_q),
    .owe_clear_o          (owe_clear),
    .owed_o               (owed_o),
    .upset_o              (report_upset)
  );

  // ===========================================================================
  // Retire view
  // ===========================================================================
  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      ready_vec_o[i]          = (state_q[i] == E_DONE);
      ent_queue_o[i]          = queue_q[i];
      ent_group_o[i]          = group_q[i];
      ent_rec_o[i]            = '0;
      ent_rec_o[i].tag        = tag_q[i];
      ent_rec_o[i].status     = status_q[i];
      ent_rec_o[i].comb_valid = comb_need[i] && (cfinal_q[i] ? cvalid_q[i] : send_cvalid);
      ent_rec_o[i].queue[QW-1:0] = queue_q[i];
      ent_rec_o[i].ring_idx   = ring_idx_q[i];
      ent_rec_o[i].gen        = gen_q[i];
      ent_rec_o[i].cycles     = cycles_q[i];
      if (op_dec_q[i] && (status_q[i] inside {ST_OK, ST_CRC_FAIL})) ent_rec_o[i].metric = metric_q[i];
    end
  end

  // ===========================================================================
  // Copy disagreement
  // ===========================================================================
  assign upset_o = |{report_upset, dispatch_upset, lock_upset, field_upset, entry_upset};

endmodule
