// =============================================================================
// miter.sv
// mrn_sched against a copy with the mutated tag buffer
// =============================================================================

module miter
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // register block
  input  logic [AXI_ADDR_W-1:0]  sq_base         [NUM_QUEUES],
  input  logic [2:0]             ring_log2       [NUM_QUEUES],
  input  logic [RIDX_W-1:0]      sq_prod         [NUM_QUEUES],
  input  logic [NUM_QUEUES-1:0]  ring_clear,
  input  logic [1:0]             q_prio          [NUM_QUEUES],
  input  logic                   q_is_decode     [NUM_QUEUES],
  input  logic [15:0]            age_limit,
  input  ctx_t                   cap_ctx,
  input  logic [GEN_W-1:0]       cap_gen,
  input  logic                   cap_ecc_dbl,
  input  logic [NUM_QUEUES-1:0]  cmd_pause,
  input  logic [NUM_QUEUES-1:0]  cmd_resume,
  input  logic [NUM_QUEUES-1:0]  cmd_abort,
  input  logic [NUM_QUEUES-1:0]  cmd_commit,
  input  logic [NUM_ENGINES-1:0] eng_offline,

  // descriptor reads
  input  logic                   req_ready,
  input  logic                   dat_valid,
  input  logic [AXI_DATA_W-1:0]  dat_data,
  input  logic [4:0]             dat_bytes,
  input  logic                   dat_last,
  input  logic                   dat_err,

  // job hand-over and engines
  input  logic                   job_ready,
  input  logic [NUM_ENGINES-1:0] rel_valid,
  input  logic [NUM_ENGINES-1:0] rel_buf,
  input  logic [NUM_ENGINES-1:0] rel_recall,
  input  logic [NUM_ENGINES-1:0] eng_busy,

  // reports
  input  logic                   enc_valid,
  input  logic [JOB_ID_W-1:0]    enc_id,
  input  status_e                enc_status,
  input  logic [METRIC_W-1:0]    enc_metric,
  input  logic [CYCLE_W-1:0]     enc_cycles,
  input  logic                   rrec_valid,
  input  logic [JOB_ID_W-1:0]    rrec_id,
  input  status_e                rrec_status,
  input  logic [METRIC_W-1:0]    rrec_metric,
  input  logic [CYCLE_W-1:0]     rrec_cycles,
  input  logic [NUM_ENGINES-1:0] eng_valid,
  input  logic [JOB_ID_W-1:0]    eng_id          [NUM_ENGINES],
  input  status_e                eng_status      [NUM_ENGINES],
  input  logic [METRIC_W-1:0]    eng_metric      [NUM_ENGINES],
  input  logic [CYCLE_W-1:0]     eng_cycles      [NUM_ENGINES],

  // completion writer
  input  logic                   cpl_ready,
  input  logic                   cpl_done,
  input  logic [JOB_ID_W:0]      cpl_done_job_id,
  input  logic                   cpl_done_err,

  // lock table
  input  logic                   acq_done,
  input  logic                   acq_granted,
  input  logic                   acq_bad,
  input  logic                   rel_valid_after
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned NE = NUM_ENGINES;

  // ===========================================================================
  // Both copies
  // ===========================================================================
  mrn_qctl_if qctl_gold ();
  mrn_qctl_if qctl_mut ();
  mrn_rd_if   rd_gold ();
  mrn_rd_if   rd_mut ();
  mrn_job_if  job_gold ();
  mrn_job_if  job_mut ();
  mrn_eng_if  eng_gold [NE] ();
  mrn_eng_if  eng_mut  [NE] ();
  mrn_rpt_if  enc_gold ();
  mrn_rpt_if  enc_mut ();
  mrn_rpt_if  rrec_gold ();
  mrn_rpt_if  rrec_mut ();
  mrn_rpt_if  rpt_gold [NE] ();
  mrn_rpt_if  rpt_mut  [NE] ();
  mrn_cpl_if  cpl_gold ();
  mrn_cpl_if  cpl_mut ();
  mrn_ctl_if  ctl_gold ();
  mrn_ctl_if  ctl_mut ();
  mrn_lock_if lock_gold ();
  mrn_lock_if lock_mut ();
  mrn_err_if  err_gold ();
  mrn_err_if  err_mut ();

  // same stimulus to both copies
  assign qctl_gold.sq_base     = sq_base;
  assign qctl_gold.ring_log2   = ring_log2;
  assign qctl_gold.sq_prod     = sq_prod;
  assign qctl_gold.ring_clear  = ring_clear;
  assign qctl_gold.q_prio      = q_prio;
  assign qctl_gold.q_is_decode = q_is_decode;
  assign qctl_gold.age_limit   = age_limit;
  assign qctl_gold.cap_ctx     = cap_ctx;
  assign qctl_gold.cap_gen     = cap_gen;
  assign qctl_gold.cap_ecc_dbl = cap_ecc_dbl;
  assign qctl_gold.cmd_pause   = cmd_pause;
  assign qctl_gold.cmd_resume  = cmd_resume;
  assign qctl_gold.cmd_abort   = cmd_abort;
  assign qctl_gold.cmd_commit  = cmd_commit;
  assign qctl_gold.eng_offline = eng_offline;
  assign qctl_mut.sq_base      = sq_base;
  assign qctl_mut.ring_log2    = ring_log2;
  assign qctl_mut.sq_prod      = sq_prod;
  assign qctl_mut.ring_clear   = ring_clear;
  assign qctl_mut.q_prio       = q_prio;
  assign qctl_mut.q_is_decode  = q_is_decode;
  assign qctl_mut.age_limit    = age_limit;
  assign qctl_mut.cap_ctx      = cap_ctx;
  assign qctl_mut.cap_gen      = cap_gen;
  assign qctl_mut.cap_ecc_dbl  = cap_ecc_dbl;
  assign qctl_mut.cmd_pause    = cmd_pause;
  assign qctl_mut.cmd_resume   = cmd_resume;
  assign qctl_mut.cmd_abort    = cmd_abort;
  assign qctl_mut.cmd_commit   = cmd_commit;
  assign qctl_mut.eng_offline  = eng_offline;

  assign rd_gold.req_ready = req_ready;
  assign rd_gold.dat_valid = dat_valid;
  assign rd_gold.dat_data  = dat_data;
  assign rd_gold.dat_bytes = dat_bytes;
  assign rd_gold.dat_last  = dat_last;
  assign rd_gold.dat_err   = dat_err;
  assign rd_mut.req_ready  = req_ready;
  assign rd_mut.dat_valid  = dat_valid;
  assign rd_mut.dat_data   = dat_data;
  assign rd_mut.dat_bytes  = dat_bytes;
  assign rd_mut.dat_last   = dat_last;
  assign rd_mut.dat_err    = dat_err;

  assign job_gold.ready = job_ready;
  assign job_mut.ready  = job_ready;

  assign enc_gold.valid   = enc_valid;
  assign enc_gold.job_id  = enc_id;
  assign enc_gold.status  = enc_status;
  assign enc_gold.metric  = enc_metric;
  assign enc_gold.cycles  = enc_cycles;
  assign enc_mut.valid    = enc_valid;
  assign enc_mut.job_id   = enc_id;
  assign enc_mut.status   = enc_status;
  assign enc_mut.metric   = enc_metric;
  assign enc_mut.cycles   = enc_cycles;
  assign rrec_gold.valid  = rrec_valid;
  assign rrec_gold.job_id = rrec_id;
  assign rrec_gold.status = rrec_status;
  assign rrec_gold.metric = rrec_metric;
  assign rrec_gold.cycles = rrec_cycles;
  assign rrec_mut.valid   = rrec_valid;
  assign rrec_mut.job_id  = rrec_id;
  assign rrec_mut.status  = rrec_status;
  assign rrec_mut.metric  = rrec_metric;
  assign rrec_mut.cycles  = rrec_cycles;

  for (genvar e = 0; e < NE; e++) begin : g_engine
    assign eng_gold[e].rel_valid  = rel_valid[e];
    assign eng_gold[e].rel_buf    = rel_buf[e];
    assign eng_gold[e].rel_recall = rel_recall[e];
    assign eng_gold[e].busy       = eng_busy[e];
    assign eng_mut[e].rel_valid   = rel_valid[e];
    assign eng_mut[e].rel_buf     = rel_buf[e];
    assign eng_mut[e].rel_recall  = rel_recall[e];
    assign eng_mut[e].busy        = eng_busy[e];
    assign rpt_gold[e].valid      = eng_valid[e];
    assign rpt_gold[e].job_id     = eng_id[e];
    assign rpt_gold[e].status     = eng_status[e];
    assign rpt_gold[e].metric     = eng_metric[e];
    assign rpt_gold[e].cycles     = eng_cycles[e];
    assign rpt_mut[e].valid       = eng_valid[e];
    assign rpt_mut[e].job_id      = eng_id[e];
    assign rpt_mut[e].status      = eng_status[e];
    assign rpt_mut[e].metric      = eng_metric[e];
    assign rpt_mut[e].cycles      = eng_cycles[e];
  end

  assign cpl_gold.ready       = cpl_ready;
  assign cpl_gold.done        = cpl_done;
  assign cpl_gold.done_job_id = cpl_done_job_id;
  assign cpl_gold.done_err    = cpl_done_err;
  assign cpl_mut.ready        = cpl_ready;
  assign cpl_mut.done         = cpl_done;
  assign cpl_mut.done_job_id  = cpl_done_job_id;
  assign cpl_mut.done_err     = cpl_done_err;

  assign lock_gold.acq_done        = acq_done;
  assign lock_gold.acq_granted     = acq_granted;
  assign lock_gold.acq_bad         = acq_bad;
  assign lock_gold.rel_valid_after = rel_valid_after;
  assign lock_mut.acq_done         = acq_done;
  assign lock_mut.acq_granted      = acq_granted;
  assign lock_mut.acq_bad          = acq_bad;
  assign lock_mut.rel_valid_after  = rel_valid_after;

  mrn_sched u_gold (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .qctl     (qctl_gold),
    .desc_rd  (rd_gold),
    .job      (job_gold),
    .eng      (eng_gold),
    .rpt_enc  (enc_gold),
    .rpt_rrec (rrec_gold),
    .rpt_eng  (rpt_gold),
    .cpl      (cpl_gold),
    .ctl      (ctl_gold),
    .lock     (lock_gold),
    .err      (err_gold)
  );

  // The configuration at the end puts the mutated tag buffer into this copy.
  mrn_sched u_mut (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .qctl     (qctl_mut),
    .desc_rd  (rd_mut),
    .job      (job_mut),
    .eng      (eng_mut),
    .rpt_enc  (enc_mut),
    .rpt_rrec (rrec_mut),
    .rpt_eng  (rpt_mut),
    .cpl      (cpl_mut),
    .ctl      (ctl_mut),
    .lock     (lock_mut),
    .err      (err_mut)
  );

  // ===========================================================================
  // One reset, in the first cycle
  // ===========================================================================
  // A later reset is left out. It would let the hand-off flag write the
  // raised flag of the cycle before the reset, a case that this proof does
  // not cover.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    else assume (rst_ni);
  end

  // ===========================================================================
  // Every output equal
  // ===========================================================================
  always_comb begin
    if (!init_q) begin
      assert (qctl_gold.cap_valid == qctl_mut.cap_valid);
      assert (qctl_gold.cap_queue == qctl_mut.cap_queue);
      assert (qctl_gold.q_paused == qctl_mut.q_paused);
      assert (qctl_gold.q_idle == qctl_mut.q_idle);
      assert (qctl_gold.q_aborting == qctl_mut.q_aborting);
      assert (qctl_gold.q_cpl_stopped == qctl_mut.q_cpl_stopped);
      assert (qctl_gold.eng_idle == qctl_mut.eng_idle);
      assert (qctl_gold.eng_busy == qctl_mut.eng_busy);
      assert (rd_gold.req_valid == rd_mut.req_valid);
      assert (rd_gold.req_addr == rd_mut.req_addr);
      assert (rd_gold.req_len == rd_mut.req_len);
      assert (rd_gold.dat_ready == rd_mut.dat_ready);
      assert (job_gold.valid == job_mut.valid);
      assert (job_gold.job == job_mut.job);
      assert (enc_gold.ready == enc_mut.ready);
      assert (rrec_gold.ready == rrec_mut.ready);
      assert (cpl_gold.valid == cpl_mut.valid);
      assert (cpl_gold.job_id == cpl_mut.job_id);
      assert (cpl_gold.irq_group == cpl_mut.irq_group);
      assert (cpl_gold.rec == cpl_mut.rec);
      assert (cpl_gold.joined == cpl_mut.joined);
      assert (ctl_gold.abort_q == ctl_mut.abort_q);
      assert (lock_gold.acq_valid == lock_mut.acq_valid);
      assert (lock_gold.acq_job_id == lock_mut.acq_job_id);
      assert (lock_gold.acq_buf == lock_mut.acq_buf);
      assert (lock_gold.acq_op == lock_mut.acq_op);
      assert (lock_gold.acq_a_len == lock_mut.acq_a_len);
      assert (lock_gold.acq_e_len == lock_mut.acq_e_len);
      assert (lock_gold.acq_first == lock_mut.acq_first);
      assert (lock_gold.rel_valid == lock_mut.rel_valid);
      assert (lock_gold.rel_buf == lock_mut.rel_buf);
      assert (lock_gold.rel_flip == lock_mut.rel_flip);
      assert (lock_gold.rel_last == lock_mut.rel_last);
      assert (lock_gold.rel_first == lock_mut.rel_first);
      assert (lock_gold.inv_valid == lock_mut.inv_valid);
      assert (lock_gold.inv_buf == lock_mut.inv_buf);
      assert (err_gold.valid == err_mut.valid);
      assert (err_gold.entry == err_mut.entry);
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    always_comb begin
      if (!init_q) assert (qctl_gold.sq_cons[q] == qctl_mut.sq_cons[q]);
    end
  end

  for (genvar e = 0; e < NE; e++) begin : g_engine_ports
    always_comb begin
      if (!init_q) begin
        assert (eng_gold[e].offline == eng_mut[e].offline);
        assert (rpt_gold[e].ready == rpt_mut[e].ready);
      end
    end
  end

  // ===========================================================================
  // Strengthening
  // ===========================================================================
  // The mutant's hand-off flag differs only in the first cycle after reset,
  // where it writes the clear mark of the queue that the unwritten entry
  // names. The marks of a queue then differ until its first abort starts,
  // which clears both, and no tag read of a queue is picked, queued or
  // captured before that. The raised flags are written with the clear value
  // of the first cycle, so they never differ.
  localparam int unsigned FETCH_DEPTH = 16;
  localparam int unsigned PEND_W      = QID_W + 1 + JOB_ID_W + RIDX_W + AXI_ADDR_W;

  logic          first_q;
  logic [NQ-1:0] marks_equal;

  always_ff @(posedge clk_i) first_q <= init_q;

  for (genvar q = 0; q < NQ; q++) begin : g_marks
    assign marks_equal[q] = (u_gold.u_tag.mark_valid_q[q] == u_mut.u_tag.mark_valid_q[q]) &&
                            (!u_gold.u_tag.mark_valid_q[q] ||
                             (u_gold.u_tag.mark_q[q] == u_mut.u_tag.mark_q[q]));

    always_comb begin
      if (!init_q) begin
        assert (u_gold.u_tag.raised_q[q] == u_mut.u_tag.raised_q[q]);
        assert (!u_gold.aborting_q[q] || marks_equal[q]);
        assert (!(u_gold.pick_abort_q && u_gold.grant_oh[q]) || marks_equal[q]);
      end
    end

    for (genvar k = 0; k < 2; k++) begin : g_stage
      always_comb begin
        if (!init_q && u_gold.u_fetch.cap_stage_q[k].head.tag_read &&
            (u_gold.u_fetch.cap_stage_q[k].job.queue == QID_W'(q))) begin
          assert (marks_equal[q]);
        end
      end
    end

    for (genvar i = 0; i < FETCH_DEPTH; i++) begin : g_slot
      logic [PEND_W-1:0] slot;

      assign slot = u_gold.u_fetch.pend_q[i];

      always_comb begin
        if (!init_q && slot[PEND_W-QID_W-1] && (slot[PEND_W-1-:QID_W] == QID_W'(q))) begin
          assert (marks_equal[q]);
        end
      end
    end
  end

  always_comb begin
    if (!init_q && !first_q) assert (u_gold.u_tag.hand_read_q == u_mut.u_tag.hand_read_q);
  end

endmodule

config miter_cfg;
  design miter;
  instance miter.u_mut.u_tag use mrn_sched_tag_mut;
endconfig
