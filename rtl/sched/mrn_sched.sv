// =============================================================================
// mrn_sched.sv
// Scheduler, job table and single retire point
// =============================================================================

module mrn_sched
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input  logic   clk_i,
  input  logic   rst_ni,

  mrn_qctl_if.sched qctl,
  mrn_rd_if.client  desc_rd,
  mrn_job_if.src    job,
  mrn_eng_if.sched  eng      [NUM_ENGINES],
  mrn_rpt_if.dst    rpt_enc,
  mrn_rpt_if.dst    rpt_rrec,
  mrn_rpt_if.dst    rpt_eng  [NUM_ENGINES],
  mrn_cpl_if.src    cpl,
  mrn_ctl_if.src    ctl,
  mrn_lock_if.sched lock,
  mrn_err_if.src    err
);

  // own and sub-unit disagreements
  logic [1:0]  upset;
  logic        ring_upset;
  logic        log_upset;
  logic        queue_upset;
  logic        arb_upset;
  logic        fetch_upset;
  logic        table_upset;
  logic        tag_upset;
  logic        retire_upset;

  localparam int unsigned NQ     = NUM_QUEUES;
  localparam int unsigned NE     = NUM_ENGINES;
  localparam int unsigned JE     = JOB_ENTRIES;
  localparam int unsigned QW     = QID_W;
  localparam int unsigned JW     = JOB_ID_W;
  localparam int unsigned PEND_W = $clog2(JE + 1);
  localparam int unsigned ENG_CNT_W = $clog2(NE + 1);

  // tag buffer, four shares of 16 descriptors (fewer and smaller for the
  // two-queue proof configuration)
  localparam int unsigned SH = (NQ < 4) ? NQ : 4;
  localparam int unsigned SD = (NQ < 4) ? 4 : 16;
  localparam int unsigned SW = (SH > 1) ? $clog2(SH) : 1;
  localparam int unsigned DW = $clog2(SD);

  // per-queue waiting jobs and per-class room
  localparam int unsigned Q_PEND_MAX   = 2;
  localparam int unsigned ENC_PEND_MAX = 2;
  localparam int unsigned DEC_PER_ENG  = 2;

  // ===========================================================================
  // Engine and report ports, flattened
  // ===========================================================================
  logic [NE-1:0]       rel_valid;
  logic [NE-1:0]       rel_buf;
  logic [NE-1:0]       rel_recall;
  logic [NE-1:0]       eng_busy;
  logic [NE-1:0]       eng_rpt_valid;
  logic [JW-1:0]       eng_rpt_id     [NE];
  status_e             eng_rpt_status [NE];
  logic [METRIC_W-1:0] eng_rpt_metric [NE];
  logic [CYCLE_W-1:0]  eng_rpt_cycles [NE];
  logic [1:0]          resv           [NE];
  logic [NE-1:0]       eng_owed;

  for (genvar e = 0; e < NE; e++) begin : g_eng
    assign eng[e].offline     = qctl.eng_offline[e];
    assign rel_valid[e]       = eng[e].rel_valid;
    assign rel_buf[e]         = eng[e].rel_buf;
    assign rel_recall[e]      = eng[e].rel_recall;
    assign eng_busy[e]        = eng[e].busy;
    assign rpt_eng[e].ready   = rst_ni;
    assign eng_rpt_valid[e]   = rpt_eng[e].valid;
    assign eng_rpt_id[e]      = rpt_eng[e].job_id;
    assign eng_rpt_status[e]  = rpt_eng[e].status;
    assign eng_rpt_metric[e]  = rpt_eng[e].metric;
    assign eng_rpt_cycles[e]  = rpt_eng[e].cycles;
    assign qctl.eng_idle[e]   = !eng_busy[e] && (resv[e] == 2'b00) && !eng_owed[e];
    assign qctl.eng_busy[e]   = eng_busy[e];
  end

  // every report is taken in its first cycle, and none in reset
  assign rpt_enc.ready  = rst_ni;
  assign rpt_rrec.ready = rst_ni;

  // ===========================================================================
  // Queue state
  // ===========================================================================
  logic [RIDX_W-1:0] sq_cons_q     [NQ];
  logic [RIDX_W-1:0] sq_cons_next  [NQ];
  logic [NQ-1:0]     paused_q;
  logic [NQ-1:0]     cpl_stopped_q;
  logic [NQ-1:0]     aborting_q;
  logic [NQ-1:0]     lock_wait;
  logic [NQ-1:0]     stop;
  logic [PEND_W-1:0] inflight      [NQ];
  logic [NQ-1:0]     owed;
  logic [NQ-1:0]     flight;
  logic [NQ-1:0]     tag_hold_q;
  logic [NQ-1:0]     tag_idle;
  logic              tag_ok;
  logic [QW-1:0]     tag_ok_queue;

  logic              cap_pause;
  logic [QW-1:0]     cap_queue;

  // ===========================================================================
  // Fetch eligibility
  // ===========================================================================
  logic [PEND_W-1:0]    q_pend [NQ];
  logic [PEND_W-1:0]    dec_pend;
  logic [PEND_W-1:0]    enc_pend;
  logic [ENG_CNT_W-1:0] online_count;
  logic                 dec_room;
  logic                 enc_room;
  logic                 free_valid;
  logic [JW-1:0]        free_entry;
  logic                 fetch_room;
  logic                 fetch_take;
  logic [NQ-1:0]        desc_left;
  logic [NQ-1:0]        waiting;
  logic [NQ-1:0]        abort_read;
  logic [NQ-1:0]        eligible;
  logic                 pick;
  logic                 pick_abort_q;
  logic                 pick_abort;
  logic                 pick_dec;
  logic                 table_pick;
  logic [QW-1:0]        grant_queue;
  logic [NQ-1:0]        grant_oh;

  // The grant of the arbiter is registered (pick, grant_oh), and the counts
  // take it in the grant cycle. A pick in that cycle is possible only while
  // the grant keeps a group of tag reads open, so the descriptors left, the
  // share room and the read tracker count the grant. The job-table counts
  // need no such term, because a job-table grant is never followed by a
  // pick in its own cycle (mrn_sched_fetch).
  assign pick_abort = pick_abort_q;
  assign table_pick = pick && !pick_abort;

  always_comb begin
    online_count = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      if (!qctl.eng_offline[e]) online_count = online_count + 1'b1;
    end
  end

  // The room for each possible count of online engines is formed from the
  // waiting count alone, and the count of this cycle only selects it.
  // (counts above NE never occur, their entries only fill the table)
  logic [2**ENG_CNT_W-1:0] dec_room_by;

  always_comb begin
    for (int unsigned k = 0; k < 2**ENG_CNT_W; k++) dec_room_by[k] = 32'(dec_pend) < DEC_PER_ENG * k;
  end

  assign dec_room = dec_room_by[online_count];
  assign enc_room = 32'(enc_pend) < ENC_PEND_MAX;

  // An aborting queue reads its remaining descriptors for their tags only,
  // into its share of the tag buffer, so neither a job-table entry, class
  // room nor the queue limit holds them back. A stopped completion stream
  // does, and after a stop so do the queue's records still in flight.
  //
  // While some queue has a tag read to issue, no other queue is fetched,
  // promoted ones included. The hold is seen one cycle late (abort_hold_q)
  // to keep the reduction over the queues off the pick path; it starts and
  // ends one cycle after the tag reads.
  logic          abort_hold_q;
  logic [NQ-1:0] tag_want;
  logic [NQ-1:0] tag_keep;
  logic [NQ-1:0] tag_room;

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_abort_hold (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (abort_read != '0),
    .q_o    (abort_hold_q),
    .upset_o(upset[0])
  );

  // A tag read was picked while the hold was up, and no other queue then, so
  // the hold register of the pick cycle (pick_abort_q) alone tells a tag
  // grant from a job-table grant.
  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_pick_abort (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (abort_hold_q),
    .q_o    (pick_abort_q),
    .upset_o(upset[1])
  );

  // Descriptors waiting per queue, from registered SQ_PROD compares, and the
  // grant's descriptor address
  logic [NQ-1:0]         has_desc_q;
  logic [NQ-1:0]         has_two_q;
  logic [NQ-1:0]         ring_on_q;
  logic                  pick_ring_end;
  logic [AXI_ADDR_W-1:0] pick_addr;
  logic [RIDX_W-1:0]     pick_idx;

  mrn_sched_ring #(
    .NQ (NQ)
  ) u_ring (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sq_base_i       (qctl.sq_base),
    .ring_log2_i     (qctl.ring_log2),
    .sq_prod_i       (qctl.sq_prod),
    .ring_clear_i    (qctl.ring_clear),
    .sq_cons_i       (sq_cons_q),
    .sq_cons_next_i  (sq_cons_next),
    .pick_i          (pick),
    .grant_oh_i      (grant_oh),
    .has_desc_o      (has_desc_q),
    .has_two_o       (has_two_q),
    .ring_on_o       (ring_on_q),
    .pick_ring_end_o (pick_ring_end),
    .pick_addr_o     (pick_addr),
    .pick_idx_o      (pick_idx),
    .upset_o         (ring_upset)
  );

  logic [NQ-1:0] q_decode;

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      q_decode[q]   = qctl.q_is_decode[q];
      desc_left[q]  = grant_oh[q] ? has_two_q[q] : has_desc_q[q];
      waiting[q]    = ring_on_q[q] && !paused_q[q] && desc_left[q] &&
                      (32'(q_pend[q]) < Q_PEND_MAX) && !lock_wait[q];
      tag_want[q]   = aborting_q[q] && !cpl_stopped_q[q] && !tag_hold_q[q] && ring_on_q[q] &&
                      desc_left[q];
      tag_keep[q]   = aborting_q[q] && has_desc_q[q];
      abort_read[q] = tag_want[q] && tag_room[q];
      eligible[q]   = ((waiting[q] && (qctl.q_is_decode[q] ? dec_room : enc_room) &&
                        !abort_hold_q && free_valid) || (abort_read[q] && abort_hold_q)) &&
                      fetch_room && (!pick || grant_oh[q]);
    end
  end

  mrn_sched_arb #(
    .NQ (NQ)
  ) u_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .waiting_i     (waiting | abort_read),
    .eligible_i    (eligible),
    .class_i       (q_decode),
    .prio_i        (qctl.q_prio),
    .age_limit_i   (qctl.age_limit),
    .take_i        (fetch_take),
    .grant_valid_o (pick),
    .grant_queue_o (grant_queue),
    .grant_oh_o    (grant_oh),
    .grant_class_o (pick_dec),
    .upset_o (arb_upset)
  );

  // ===========================================================================
  // Descriptor fetch and capture
  // ===========================================================================
  logic       cap_fire;
  logic [JW-1:0] cap_entry;
  logic       tag_fire;
  logic       tag_last;
  logic [SW-1:0] tag_share;
  logic       fetch_err_valid;
  err_entry_t fetch_err_entry;
  job_t       cap_job;
  status_e    cap_status;

  mrn_sched_fetch #(
    .NQ (NQ)
  ) u_fetch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pick_valid_i  (pick),
    .pick_queue_i  (grant_queue),
    .pick_idx_i    (pick_idx),
    .pick_entry_i  (pick_abort ? JW'(tag_share) : free_entry),
    .pick_abort_i  (pick_abort),
    .pick_ring_end_i (pick_ring_end),
    .take_o        (fetch_take),
    .room_o        (fetch_room),
    .pick_addr_i   (pick_addr),
    .req_valid_o   (desc_rd.req_valid),
    .req_ready_i   (desc_rd.req_ready),
    .req_addr_o    (desc_rd.req_addr),
    .req_len_o     (desc_rd.req_len),
    .dat_valid_i   (desc_rd.dat_valid && rst_ni),
    .dat_data_i    (desc_rd.dat_data),
    .dat_last_i    (desc_rd.dat_last),
    .dat_err_i     (desc_rd.dat_err),
    .cap_valid_o   (qctl.cap_valid),
    .cap_queue_o   (cap_queue),
    .cap_ctx_i     (qctl.cap_ctx),
    .cap_gen_i     (qctl.cap_gen),
    .cap_ecc_dbl_i (qctl.cap_ecc_dbl),
    .cap_abort_i   (aborting_q),
    .cap_fire_o    (cap_fire),
    .cap_entry_o   (cap_entry),
    .cap_job_o     (cap_job),
    .cap_status_o  (cap_status),
    .cap_pause_o   (cap_pause),
    .tag_fire_o    (tag_fire),
    .tag_last_o    (tag_last),
    .err_valid_o   (fetch_err_valid),
    .err_entry_o   (fetch_err_entry),
    .upset_o (fetch_upset)
  );

  assign qctl.cap_queue = cap_queue;
  assign desc_rd.dat_ready = rst_ni;

  // ===========================================================================
  // Job table and dispatch
  // ===========================================================================
  logic                send;
  logic [JW-1:0]       send_entry;
  logic                done_ok;
  logic                done_err;
  logic [JW-1:0]       done_entry;
  logic [JE-1:0]       ready_vec;
  logic [QW-1:0]       ent_queue [JE];
  cpl_rec_t            ent_rec   [JE];
  logic [GRP_W-1:0]    ent_group [JE];
  logic                bad_log;
  logic [JW-1:0]       bad_log_entry;
  logic                table_inv;
  logic [CBUF_W-1:0]   table_inv_buf;
  logic [CBUF_W-1:0]   table_rel_buf;

  mrn_sched_table #(
    .NQ (NQ),
    .NE (NE),
    .JE (JE)
  ) u_table (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alloc_i           (pick && !pick_abort),
    .alloc_queue_i     (grant_queue),
    .alloc_oh_i        (grant_oh),
    .alloc_idx_i       (pick_idx),
    .alloc_dec_i       (pick_dec),
    .free_valid_o      (free_valid),
    .free_entry_o      (free_entry),
    .cap_fire_i        (cap_fire),
    .cap_entry_i       (cap_entry),
    .cap_job_i         (cap_job),
    .cap_status_i      (cap_status),
    .job_valid_o       (job.valid),
    .job_ready_i       (job.ready),
    .job_o             (job.job),
    .eng_offline_i     (qctl.eng_offline),
    .rel_valid_i       (rel_valid),
    .rel_buf_i         (rel_buf),
    .rel_recall_i      (rel_recall),
    .eng_busy_i        (eng_busy),
    .resv_o            (resv),
    .eng_owed_o        (eng_owed),
    .acq_valid_o       (lock.acq_valid),
    .acq_job_id_o      (lock.acq_job_id),
    .acq_buf_o         (lock.acq_buf),
    .acq_op_o          (lock.acq_op),
    .acq_a_len_o       (lock.acq_a_len),
    .acq_e_len_o       (lock.acq_e_len),
    .acq_first_o       (lock.acq_first),
    .acq_done_i        (lock.acq_done),
    .acq_granted_i     (lock.acq_granted),
    .acq_bad_i         (lock.acq_bad),
    .rel_valid_o       (lock.rel_valid),
    .rel_buf_o         (table_rel_buf),
    .rel_flip_o        (lock.rel_flip),
    .rel_last_o        (lock.rel_last),
    .rel_first_o       (lock.rel_first),
    .rel_valid_after_i (lock.rel_valid_after),
    .inv_valid_o       (table_inv),
    .inv_buf_o         (table_inv_buf),
    .bad_log_o         (bad_log),
    .bad_log_entry_o   (bad_log_entry),
    .abort_mark_i      (qctl.cmd_abort),
    .enc_valid_i       (rpt_enc.valid),
    .enc_id_i          (rpt_enc.job_id),
    .enc_status_i      (rpt_enc.status),
    .enc_metric_i      (rpt_enc.metric),
    .enc_cycles_i      (rpt_enc.cycles),
    .rrec_valid_i      (rpt_rrec.valid),
    .rrec_id_i         (rpt_rrec.job_id),
    .rrec_status_i     (rpt_rrec.status),
    .eng_valid_i       (eng_rpt_valid),
    .eng_id_i          (eng_rpt_id),
    .eng_status_i      (eng_rpt_status),
    .eng_metric_i      (eng_rpt_metric),
    .eng_cycles_i      (eng_rpt_cycles),
    .send_i            (send),
    .send_entry_i      (send_entry),
    .done_ok_i         (done_ok),
    .done_err_i        (done_err),
    .done_entry_i      (done_entry),
    .ready_vec_o       (ready_vec),
    .ent_queue_o       (ent_queue),
    .ent_rec_o         (ent_rec),
    .ent_group_o       (ent_group),
    .q_pend_o          (q_pend),
    .lock_wait_o       (lock_wait),
    .dec_pend_o        (dec_pend),
    .enc_pend_o        (enc_pend),
    .owed_o            (owed),
    .upset_o (table_upset)
  );

  // ===========================================================================
  // Error log
  // ===========================================================================
  // fetch entries first, rule 8 entries from u_log
  logic       rule8_valid;
  err_entry_t rule8_entry;

  mrn_sched_log #(
    .NQ (NQ)
  ) u_log (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .sq_base_i         (qctl.sq_base),
    .ring_log2_i       (qctl.ring_log2),
    .entry_queue_i     (ent_queue[bad_log_entry]),
    .entry_tag_i       (ent_rec[bad_log_entry].tag),
    .entry_idx_i       (ent_rec[bad_log_entry].ring_idx[5:0]),
    .bad_log_i         (bad_log),
    .fetch_err_valid_i (fetch_err_valid),
    .rule8_valid_o     (rule8_valid),
    .rule8_entry_o     (rule8_entry),
    .upset_o           (log_upset)
  );

  assign err.valid = fetch_err_valid || rule8_valid;
  assign err.entry = fetch_err_valid ? fetch_err_entry : rule8_entry;

  // ===========================================================================
  // Tag buffer
  // ===========================================================================
  logic [SH-1:0]    share_live;
  logic [QW-1:0]    share_queue  [SH];
  logic [DW:0]      share_avail  [SH];
  logic [SH-1:0]    share_joined;
  logic [SH-1:0]    share_fire;
  logic [SH-1:0]    share_busy;
  logic             tag_hand;
  logic             tag_pick;
  cpl_rec_t         tag_rec;
  logic [GRP_W-1:0] tag_group;
  logic             tag_joined;
  logic             tag_inv;
  logic [CBUF_W-1:0] tag_inv_buf;

  mrn_sched_tag #(
    .NQ          (NQ),
    .SHARES      (SH),
    .SHARE_DEPTH (SD)
  ) u_tag (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .abort_cmd_i    (qctl.cmd_abort),
    .aborting_i     (aborting_q),
    .want_i         (tag_want),
    .keep_i         (tag_keep),
    .stopped_i      (cpl_stopped_q),
    .room_o         (tag_room),
    .alloc_i        (pick && pick_abort),
    .alloc_oh_i     (grant_oh),
    .alloc_share_o  (tag_share),
    .fill_i         (tag_fire),
    .fill_share_i   (SW'(cap_entry)),
    .fill_last_i    (tag_last),
    .fill_job_i     (cap_job),
    .share_live_o   (share_live),
    .share_queue_o  (share_queue),
    .share_avail_o  (share_avail),
    .share_joined_o (share_joined),
    .fire_i         (share_fire),
    .busy_i         (share_busy),
    .hand_i         (tag_hand),
    .rec_o          (tag_rec),
    .group_o        (tag_group),
    .joined_o       (tag_joined),
    .inv_valid_o    (tag_inv),
    .inv_buf_o      (tag_inv_buf),
    .valid_after_i  (lock.rel_valid_after),
    .upset_o (tag_upset)
  );

  // The table and the tag buffer act on the lock table only at a hand-off,
  // one record a cycle, so they never meet. A tag hand-off names its buffer
  // on rel_buf, with no release, to read its contents-valid. Both buffers
  // are selected by the registered pick rather than by the hand-off, which
  // keeps the completion ready and its reset out of the lock table's lookup.
  assign lock.inv_valid = table_inv || tag_inv;
  assign lock.inv_buf   = tag_pick ? tag_inv_buf : table_inv_buf;
  assign lock.rel_buf   = tag_pick ? tag_inv_buf : table_rel_buf;

  // ===========================================================================
  // Retire point
  // ===========================================================================
  mrn_sched_retire #(
    .NQ (NQ),
    .JE (JE),
    .SH (SH),
    .SD (SD)
  ) u_retire (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (pick && !pick_abort),
    .alloc_queue_i  (grant_queue),
    .alloc_entry_i  (free_entry),
    .ready_vec_i    (ready_vec),
    .ent_queue_i    (ent_queue),
    .ent_rec_i      (ent_rec),
    .ent_group_i    (ent_group),
    .cpl_stopped_i  (cpl_stopped_q),
    .share_live_i   (share_live),
    .share_queue_i  (share_queue),
    .share_avail_i  (share_avail),
    .share_joined_i (share_joined),
    .share_fire_o   (share_fire),
    .share_busy_o   (share_busy),
    .tag_hand_o     (tag_hand),
    .tag_pick_o     (tag_pick),
    .tag_rec_i      (tag_rec),
    .tag_group_i    (tag_group),
    .tag_joined_i   (tag_joined),
    .cpl_valid_o    (cpl.valid),
    .cpl_ready_i    (cpl.ready),
    .cpl_job_id_o   (cpl.job_id),
    .cpl_group_o    (cpl.irq_group),
    .cpl_rec_o      (cpl.rec),
    .cpl_joined_o   (cpl.joined),
    .cpl_done_i     (cpl.done),
    .cpl_done_id_i  (cpl.done_job_id),
    .cpl_done_err_i (cpl.done_err),
    .send_o         (send),
    .send_entry_o   (send_entry),
    .done_ok_o      (done_ok),
    .done_err_o     (done_err),
    .done_entry_o   (done_entry),
    .stop_o         (stop),
    .inflight_o     (inflight),
    .flight_o       (flight),
    .tag_ok_o       (tag_ok),
    .tag_ok_queue_o (tag_ok_queue),
    .upset_o (retire_upset)
  );

  // ===========================================================================
  // Consumer index, pause, abort and stopped completion stream
  // ===========================================================================
  mrn_sched_queue #(
    .NQ (NQ),
    .JE (JE)
  ) u_queue (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ring_clear_i      (qctl.ring_clear),
    .sq_prod_i         (qctl.sq_prod),
    .cmd_pause_i       (qctl.cmd_pause),
    .cmd_resume_i      (qctl.cmd_resume),
    .cmd_abort_i       (qctl.cmd_abort),
    .table_grant_i     (table_pick),
    .tag_grant_i       (pick && pick_abort),
    .grant_oh_i        (grant_oh),
    .cap_pause_i       (cap_pause),
    .cap_pause_queue_i (cap_job.queue),
    .stop_i            (stop),
    .flight_i          (flight),
    .tag_ok_i          (tag_ok),
    .tag_ok_queue_i    (tag_ok_queue),
    .inflight_i        (inflight),
    .owed_i            (owed),
    .sq_cons_o         (sq_cons_q),
    .sq_cons_next_o    (sq_cons_next),
    .paused_o          (paused_q),
    .cpl_stopped_o     (cpl_stopped_q),
    .aborting_o        (aborting_q),
    .tag_hold_o        (tag_hold_q),
    .tag_idle_o        (tag_idle),
    .upset_o           (queue_upset)
  );

  // A queue granted in this cycle steps SQ_CONS at its end, so it is not
  // shown paused in between.
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      qctl.sq_cons[q]       = sq_cons_q[q];
      qctl.q_idle[q]        = (inflight[q] == '0) && !owed[q] && tag_idle[q];
      qctl.q_paused[q]      = paused_q[q] && !aborting_q[q] && (inflight[q] == '0) && !owed[q] &&
                              !grant_oh[q];
      qctl.q_cpl_stopped[q] = cpl_stopped_q[q];
    end
  end

  assign qctl.q_aborting = aborting_q;
  assign ctl.abort_q     = aborting_q;

  logic unused_inputs;
  assign unused_inputs = ^qctl.cmd_commit;

  // ===========================================================================
  // Upsets
  // ===========================================================================
  // The sub-units' disagreements are registered here and counted by mrn_csr.
  logic own_upset;
  logic flag_upset;
  logic upset_q;

  assign own_upset = (upset != '0) || ring_upset || log_upset || queue_upset;

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_upset (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (arb_upset || fetch_upset || table_upset || tag_upset || retire_upset ||
             own_upset || flag_upset),
    .q_o    (upset_q),
    .upset_o(flag_upset)
  );

  assign qctl.upset = upset_q;

endmodule
