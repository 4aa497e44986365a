// =============================================================================
// mrn_sched_fv.sv
// Proof harness of the scheduler
// =============================================================================

module mrn_sched_fv
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,

  // configuration, taken while in reset
  input logic [1:0]             prio_in      [NUM_QUEUES],
  input logic [NUM_QUEUES-1:0]  is_decode_in,
  input logic [NUM_QUEUES-1:0]  ring_log2_in,

  // queue side
  input logic [NUM_QUEUES-1:0]  doorbell,
  input logic [NUM_QUEUES-1:0]  cmd_pause,
  input logic [NUM_QUEUES-1:0]  cmd_resume,
  input logic [NUM_QUEUES-1:0]  cmd_abort,
  input logic [NUM_QUEUES-1:0]  base_write,
  input logic [NUM_QUEUES-1:0]  base_in,
  input logic [NUM_QUEUES-1:0]  size_write,
  input logic [NUM_ENGINES-1:0] offline_in,
  input ctx_t                   cap_ctx,
  input logic [GEN_W-1:0]       cap_gen,
  input logic                   cap_ecc_dbl,

  // descriptor reads
  input logic                   req_ready,
  input logic                   dat_valid,
  input logic [AXI_DATA_W-1:0]  dat_data,
  input logic [4:0]             dat_bytes,
  input logic                   dat_err,

  // units
  input logic                   job_ready,
  input logic                   enc_valid,
  input logic [JOB_ID_W-1:0]    enc_id,
  input status_e                enc_status,
  input logic [METRIC_W-1:0]    enc_metric,
  input logic [CYCLE_W-1:0]     enc_cycles,
  input logic                   rrec_valid,
  input logic [JOB_ID_W-1:0]    rrec_id,
  input status_e                rrec_status,
  input logic [NUM_ENGINES-1:0] eng_valid,
  input logic [JOB_ID_W-1:0]    eng_id       [NUM_ENGINES],
  input status_e                eng_status   [NUM_ENGINES],
  input logic [METRIC_W-1:0]    eng_metric   [NUM_ENGINES],
  input logic [CYCLE_W-1:0]     eng_cycles   [NUM_ENGINES],
  input logic [NUM_ENGINES-1:0] rel_valid,
  input logic [NUM_ENGINES-1:0] rel_buf,
  input logic [NUM_ENGINES-1:0] rel_recall,
  input logic [NUM_ENGINES-1:0] eng_busy,

  // lock table
  input logic                   acq_granted,
  input logic                   acq_bad,
  input logic                   rel_valid_after,

  // completions
  input logic                   cpl_ready,
  input logic                   cpl_done,
  input logic                   cpl_done_err
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned NE = NUM_ENGINES;
  localparam int unsigned JE = JOB_ENTRIES;
  localparam int unsigned JW = JOB_ID_W;
  localparam int unsigned QW = QID_W;
  localparam int unsigned NB = 2 ** CBUF_W;

  mrn_qctl_if qctl ();
  mrn_rd_if   desc_rd ();
  mrn_job_if  job ();
  mrn_eng_if  eng [NE] ();
  mrn_rpt_if  rpt_enc ();
  mrn_rpt_if  rpt_rrec ();
  mrn_rpt_if  rpt_eng [NE] ();
  mrn_cpl_if  cpl ();
  mrn_ctl_if  ctl ();
  mrn_lock_if lock ();
  mrn_err_if  err ();

  mrn_sched u_sched (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .qctl     (qctl),
    .desc_rd  (desc_rd),
    .job      (job),
    .eng      (eng),
    .rpt_enc  (rpt_enc),
    .rpt_rrec (rpt_rrec),
    .rpt_eng  (rpt_eng),
    .cpl      (cpl),
    .ctl      (ctl),
    .lock     (lock),
    .err      (err)
  );

  // ===========================================================================
  // Start in reset
  // ===========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // ===========================================================================
  // Rings and contexts
  // ===========================================================================
  // Priorities and queue classes are fixed after reset. Rings of two and
  // four descriptors keep the wrap within the proof depth. SQ_BASE and
  // RING_SIZE change only while the queue is idle with every descriptor
  // consumed, as the register block refuses them otherwise, and a RING_SIZE
  // write clears the indexes.
  logic [1:0]        prio_q      [NQ];
  logic [NQ-1:0]     is_decode_q;
  logic [NQ-1:0]     ring_big_q;
  logic [NQ-1:0]     base_high_q;
  logic [RIDX_W-1:0] sq_prod_q   [NQ];
  logic [RIDX_W-1:0] ring_used   [NQ];
  logic [NQ-1:0]     ring_quiet;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prio_q      <= prio_in;
      is_decode_q <= is_decode_in;
      ring_big_q  <= ring_log2_in;
      base_high_q <= '0;
      for (int unsigned q = 0; q < NQ; q++) sq_prod_q[q] <= '0;
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        if (size_write[q]) begin
          ring_big_q[q] <= ring_log2_in[q];
          sq_prod_q[q]  <= '0;
        end else if (doorbell[q] && (ring_used[q] < (ring_big_q[q] ? RIDX_W'(3) : RIDX_W'(1)))) begin
          sq_prod_q[q] <= sq_prod_q[q] + 1'b1;
        end
        if (base_write[q]) base_high_q[q] <= base_in[q];
      end
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    assign ring_used[q]        = sq_prod_q[q] - qctl.sq_cons[q];
    assign ring_quiet[q]       = qctl.q_idle[q] && !qctl.q_aborting[q] && (ring_used[q] == '0);
    assign qctl.sq_base[q]     = AXI_ADDR_W'(32'h1000 * (q + 1)) | (base_high_q[q] ? 32'h8000 : '0);
    assign qctl.ring_log2[q]   = ring_big_q[q] ? 3'd2 : 3'd1;
    assign qctl.sq_prod[q]     = sq_prod_q[q];
    assign qctl.q_prio[q]      = prio_q[q];
    assign qctl.q_is_decode[q] = is_decode_q[q];
  end

  assume property (@(posedge clk_i) !rst_ni || ((base_write | size_write) & ~ring_quiet) == '0);

  assume property (@(posedge clk_i) !rst_ni || ((base_write | size_write) & doorbell) == '0);

  assign qctl.ring_clear  = size_write & {NQ{rst_ni}};
  assign qctl.age_limit   = 16'd4;
  assign qctl.cap_ctx     = cap_ctx;
  assign qctl.cap_gen     = cap_gen;
  assign qctl.cap_ecc_dbl = cap_ecc_dbl;
  assign qctl.cmd_pause   = cmd_pause;
  assign qctl.cmd_resume  = cmd_resume;
  assign qctl.cmd_abort   = cmd_abort;
  assign qctl.cmd_commit  = '0;

  // ENG_CTRL
  logic [NE-1:0] offline_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) offline_q <= '0;
    else         offline_q <= offline_in;
  end

  assign qctl.eng_offline = offline_q;

  // APB commands are at least two cycles apart.
  logic command;
  logic command_q;

  assign command = (cmd_pause != '0) || (cmd_resume != '0) || (cmd_abort != '0) ||
                   (base_write != '0) || (size_write != '0) || (offline_in != offline_q);

  always_ff @(posedge clk_i) command_q <= command && rst_ni;

  assume property (@(posedge clk_i) !command_q || !command);

  // ===========================================================================
  // Descriptor reads
  // ===========================================================================
  // Data comes back in request order, two beats a descriptor, and the last
  // beat of each request is marked.
  localparam int unsigned RQ = 4;

  logic [3:0]         req_beats  [RQ];
  logic [1:0]         req_head;
  logic [1:0]         req_tail;
  logic [2:0]         req_count;
  logic [3:0]         beat_count;
  logic [3:0]         head_beats;
  logic               req_fire;
  logic               beat_fire;
  logic               beat_last;

  assign req_fire   = desc_rd.req_valid && req_ready;
  assign beat_fire  = dat_valid && rst_ni;
  assign head_beats = req_beats[req_head];
  assign beat_last  = (beat_count + 1'b1 == head_beats);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_head   <= '0;
      req_tail   <= '0;
      req_count  <= '0;
      beat_count <= '0;
    end else begin
      if (req_fire) begin
        req_beats[req_tail] <= 4'(desc_rd.req_len >> 4);
        req_tail            <= req_tail + 1'b1;
      end
      if (beat_fire) begin
        beat_count <= beat_last ? '0 : beat_count + 1'b1;
        if (beat_last) req_head <= req_head + 1'b1;
      end
      req_count <= req_count + 3'(req_fire) - 3'(beat_fire && beat_last);
    end
  end

  assume property (@(posedge clk_i) !rst_ni || (req_count < 3'(RQ)) || !desc_rd.req_valid || !req_ready);

  assume property (@(posedge clk_i) !dat_valid || (req_count != '0));

  assign desc_rd.req_ready = req_ready;
  assign desc_rd.dat_valid = dat_valid;
  assign desc_rd.dat_data  = dat_data;
  assign desc_rd.dat_bytes = dat_bytes;
  assign desc_rd.dat_last  = beat_last;
  assign desc_rd.dat_err   = dat_err;

  // ===========================================================================
  // Units
  // ===========================================================================
  // Reports come only for dispatched jobs, once from the unit that ends the
  // job and at most once from rate recovery. Rate recovery reports a
  // combining job before its engine reports it, or never when construction
  // rejected the job. Engines release only reserved
  // buffers, and release a job's buffer before they report the job, because
  // the scheduler names a released buffer's job by its entry. An offline
  // engine recalls a job whose rate recovery has reported. Any engine, busy
  // or not, may also recall a buffered job whose queue it sees aborting, in
  // this cycle or the one before, also a combining job that rate recovery
  // never reports. A recalled job is owed nothing until it is dispatched
  // again.
  logic [JE-1:0] enc_pend;
  logic [JE-1:0] eng_pend    [NE];
  logic [JE-1:0] rrec_pend;
  logic [JE-1:0] rrec_seen;
  logic [JE-1:0] dec_pend;
  logic [1:0]    resv        [NE];
  logic [JE-1:0] in_buffer;
  logic [JW-1:0] buffer_job  [NE][2];
  logic [QW-1:0] buffer_queue [NE][2];
  logic [NQ-1:0] aborting_q;
  logic          job_fire;
  logic          job_decode;

  assign job_fire   = job.valid && job_ready;
  assign job_decode = op_is_decode(job.job.op);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enc_pend  <= '0;
      rrec_pend <= '0;
      rrec_seen <= '0;
      in_buffer <= '0;
      for (int unsigned e = 0; e < NE; e++) begin
        eng_pend[e] <= '0;
        resv[e]     <= '0;
      end
    end else begin
      if (job_fire) begin
        if (job_decode) begin
          eng_pend[job.job.engine][job.job.job_id] <= 1'b1;
          resv[job.job.engine][job.job.ibuf]       <= 1'b1;
          in_buffer[job.job.job_id]                <= 1'b1;
          rrec_pend[job.job.job_id] <= job.job.ctx.comb_en;
          rrec_seen[job.job.job_id] <= 1'b0;
        end else begin
          enc_pend[job.job.job_id] <= 1'b1;
        end
      end
      if (enc_valid) enc_pend[enc_id] <= 1'b0;
      if (rrec_valid) begin
        rrec_pend[rrec_id] <= 1'b0;
        rrec_seen[rrec_id] <= 1'b1;
      end
      for (int unsigned e = 0; e < NE; e++) begin
        if (eng_valid[e]) eng_pend[e][eng_id[e]] <= 1'b0;
        if (rel_valid[e] && rel_recall[e]) eng_pend[e][buffer_job[e][rel_buf[e]]] <= 1'b0;
        if (rel_valid[e]) begin
          resv[e][rel_buf[e]]                 <= 1'b0;
          in_buffer[buffer_job[e][rel_buf[e]]] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_fire && job_decode) begin
      buffer_job[job.job.engine][job.job.ibuf]   <= job.job.job_id;
      buffer_queue[job.job.engine][job.job.ibuf] <= job.job.queue[QW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) aborting_q <= '0;
    else         aborting_q <= ctl.abort_q;
  end

  always_comb begin
    dec_pend = '0;
    for (int unsigned e = 0; e < NE; e++) dec_pend = dec_pend | eng_pend[e];
  end

  logic enc_ok;
  logic rrec_ok;

  assign enc_ok  = enc_pend[enc_id];
  assign rrec_ok = dec_pend[rrec_id] && !rrec_seen[rrec_id];

  assume property (@(posedge clk_i) !rst_ni || !enc_valid || enc_ok);

  assume property (@(posedge clk_i) !rst_ni || !rrec_valid || rrec_ok);

  logic [NE-1:0] drop_fire;
  logic [NE-1:0] drop_busy;
  logic [NE-1:0] drop_owed;
  logic [NE-1:0] drop_refused;
  logic [JE-1:0] early_sent;
  logic [JE-1:0] dropped_q;

  for (genvar e = 0; e < NE; e++) begin : g_eng
    logic          eng_ok;
    logic          rel_ok;
    logic          recall_ok;
    logic          rel_aborting;
    logic [JW-1:0] rel_job;
    logic [QW-1:0] rel_queue;

    assign eng_ok = eng_pend[e][eng_id[e]] && !in_buffer[eng_id[e]] &&
                    !(rrec_valid && (rrec_id == eng_id[e]));
    assign rel_ok = resv[e][rel_buf[e]];
    assign rel_job = buffer_job[e][rel_buf[e]];
    assign rel_queue = buffer_queue[e][rel_buf[e]];
    assign rel_aborting = ctl.abort_q[rel_queue] || aborting_q[rel_queue];
    assign recall_ok = eng_pend[e][rel_job] && !(eng_valid[e] && (eng_id[e] == rel_job)) &&
                       ((offline_q[e] && !rrec_pend[rel_job]) || rel_aborting);

    assume property (@(posedge clk_i) !rst_ni || !eng_valid[e] || eng_ok);

    assume property (@(posedge clk_i) !rst_ni || !rel_valid[e] || rel_ok);

    assume property (@(posedge clk_i) !rst_ni || !rel_valid[e] || !rel_recall[e] || recall_ok);

    // drops while another job of the engine is decoded, after an early
    // record, and of a combining job that rate recovery never reported
    assign drop_fire[e]    = rel_valid[e] && rel_recall[e] && rel_aborting;
    assign drop_busy[e]    = drop_fire[e] && eng_busy[e] && !offline_q[e] && resv[e][!rel_buf[e]] &&
                             (buffer_queue[e][!rel_buf[e]] != rel_queue);
    assign drop_owed[e]    = drop_fire[e] && early_sent[rel_job];
    assign drop_refused[e] = drop_fire[e] && rrec_pend[rel_job];

    assign eng[e].rel_valid      = rel_valid[e];
    assign eng[e].rel_buf        = rel_buf[e];
    assign eng[e].rel_recall     = rel_recall[e];
    assign eng[e].busy           = eng_busy[e];
    assign rpt_eng[e].valid      = eng_valid[e];
    assign rpt_eng[e].job_id     = eng_id[e];
    assign rpt_eng[e].status     = eng_status[e];
    assign rpt_eng[e].metric     = eng_metric[e];
    assign rpt_eng[e].cycles     = eng_cycles[e];
  end

  assume property (@(posedge clk_i) !(eng_valid[0] && eng_valid[1] && (eng_id[0] == eng_id[1])));

  assign job.ready        = job_ready;
  assign rpt_enc.valid    = enc_valid;
  assign rpt_enc.job_id   = enc_id;
  assign rpt_enc.status   = enc_status;
  assign rpt_enc.metric   = enc_metric;
  assign rpt_enc.cycles   = enc_cycles;
  assign rpt_rrec.valid   = rrec_valid;
  assign rpt_rrec.job_id  = rrec_id;
  assign rpt_rrec.status  = rrec_status;
  assign rpt_rrec.metric  = '0;
  assign rpt_rrec.cycles  = '0;

  // ===========================================================================
  // Lock table
  // ===========================================================================
  // An acquire is answered in the next cycle, and a buffer is granted only
  // while no other job holds it.
  logic              acq_wait_q;
  logic [CBUF_W-1:0] acq_buf_q;
  logic [NB-1:0]     buf_held;
  logic              answer_held;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acq_wait_q <= 1'b0;
      buf_held   <= '0;
    end else begin
      acq_wait_q <= lock.acq_valid;
      if (acq_wait_q && acq_granted) buf_held[acq_buf_q] <= 1'b1;
      if (lock.rel_valid) buf_held[lock.rel_buf] <= 1'b0;
    end
    if (lock.acq_valid) acq_buf_q <= lock.acq_buf;
  end

  assign answer_held = buf_held[acq_buf_q];

  assume property (@(posedge clk_i) !acq_granted || !answer_held);

  assume property (@(posedge clk_i) !(acq_granted && acq_bad));

  assign lock.acq_done        = acq_wait_q;
  assign lock.acq_granted     = acq_granted;
  assign lock.acq_bad         = acq_bad;
  assign lock.rel_valid_after = rel_valid_after;

  // ===========================================================================
  // Completion writes
  // ===========================================================================
  // Results come back in hand-off order, never in the hand-off cycle. Once a
  // write of a queue fails, every later record of that queue fails until the
  // failed one is handed off again.
  logic [JE-1:0][JW:0]       sent_id;
  logic [JE-1:0][QW-1:0]     sent_queue;
  logic [JE-1:0][RIDX_W-1:0] sent_idx;
  logic [NQ-1:0][RIDX_W-1:0] failed_idx;
  logic [RIDX_W-1:0] rec_failed_idx;
  logic [1:0]        sent_head;
  logic [1:0]        sent_tail;
  logic [2:0]        sent_count;
  logic [NQ-1:0]     write_failed;
  logic [JW:0]       head_id;
  logic [QW-1:0]     head_queue;
  logic [QW-1:0]     rec_queue;
  logic              cpl_fire;
  logic              head_failed;

  assign cpl_fire    = cpl.valid && cpl.ready;
  assign rec_queue   = cpl.rec.queue[QW-1:0];
  assign head_id     = sent_id[sent_head];
  assign head_queue  = sent_queue[sent_head];
  assign head_failed = write_failed[head_queue];
  assign rec_failed_idx = failed_idx[rec_queue];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_head    <= '0;
      sent_tail    <= '0;
      sent_count   <= '0;
      write_failed <= '0;
    end else begin
      if (cpl_fire) begin
        sent_id[sent_tail]      <= cpl.job_id;
        sent_queue[sent_tail]   <= rec_queue;
        sent_idx[sent_tail]     <= cpl.rec.ring_idx;
        sent_tail               <= sent_tail + 1'b1;
        if (cpl.rec.ring_idx == rec_failed_idx) write_failed[rec_queue] <= 1'b0;
      end
      if (cpl_done) begin
        sent_head <= sent_head + 1'b1;
        if (cpl_done_err && !head_failed) begin
          write_failed[head_queue] <= 1'b1;
          failed_idx[head_queue]   <= sent_idx[sent_head];
        end
      end
      sent_count <= sent_count + 3'(cpl_fire) - 3'(cpl_done);
    end
  end

  assume property (@(posedge clk_i) !cpl_done || (sent_count != '0));

  assume property (@(posedge clk_i) !cpl_done || !head_failed || cpl_done_err);

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // A job-table record handed off while its engine still holds the job's
  // buffer is the early record of an aborted job. A dropped job is kept
  // until its record is written.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      early_sent <= '0;
      dropped_q  <= '0;
    end else begin
      if (job_fire) early_sent[job.job.job_id] <= 1'b0;
      if (cpl_done && !cpl_done_err && !head_id[JW]) dropped_q[head_id[JW-1:0]] <= 1'b0;
      if (cpl.valid && cpl.ready && !cpl.job_id[JW] && in_buffer[cpl.job_id[JW-1:0]]) begin
        early_sent[cpl.job_id[JW-1:0]] <= 1'b1;
      end
      for (int unsigned e = 0; e < NE; e++) begin
        if (drop_fire[e]) dropped_q[buffer_job[e][rel_buf[e]]] <= 1'b1;
      end
    end
  end

  logic resend;
  logic decode_record;

  assign resend        = cpl_fire && write_failed[rec_queue] && (cpl.rec.ring_idx == rec_failed_idx);
  assign decode_record = cpl_fire && (cpl.rec.status == ST_OK) && (resv[0] != '0) && (resv[1] != '0);

  // A resend is reached at step 20, two steps past the other covers, so it
  // runs alone in its own task to keep both searches short.
  // A failed tag record and the rewind of its queue's tag reads.
  logic [RIDX_W-1:0] cons_q [NQ];
  logic [NQ-1:0]     rewind;
  logic              tag_failed_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NQ; q++) cons_q[q] <= qctl.sq_cons[q];
    if (!rst_ni) tag_failed_q <= 1'b0;
    else if (cpl_done && cpl_done_err && head_id[JW]) tag_failed_q <= 1'b1;
  end

  for (genvar q = 0; q < NQ; q++) begin : g_rewind
    assign rewind[q] = qctl.q_aborting[q] && (qctl.sq_cons[q] != cons_q[q]) &&
                       (qctl.sq_cons[q] != cons_q[q] + 1'b1);
  end

`ifdef MRN_COVER_RESEND
  c_resend : cover property (@(posedge clk_i) rst_ni && resend);

  c_tag_fail : cover property (@(posedge clk_i) rst_ni && cpl_done && cpl_done_err && head_id[JW]);

  c_tag_rewind : cover property (@(posedge clk_i) rst_ni && started_q && (rewind != '0));

  c_tag_fail_rewind : cover property (@(posedge clk_i) rst_ni && tag_failed_q && (rewind != '0));

  // The lock release of a combining job that its engine reported without a
  // rate-recovery report, which stands for a job that construction rejected.
  // It is reached at step 21, past the bound of the other cover task.
  logic [JE-1:0] no_rrec_q;
  logic [JW-1:0] owner_q [NB];
  logic [JW-1:0] acq_job_q;
  logic [JW-1:0] rel_owner;

  // The same for a combining job that its engine dropped without a
  // rate-recovery report, reached at step 20. No lock release of a dropped
  // job comes sooner, so the main proof's bound does not reach
  // a_drop_no_flip, which rests on the unit test.
  logic [JE-1:0] refused_drop_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      no_rrec_q      <= '0;
      refused_drop_q <= '0;
    end else begin
      if (job_fire) begin
        no_rrec_q[job.job.job_id]      <= 1'b0;
        refused_drop_q[job.job.job_id] <= 1'b0;
      end
      for (int unsigned e = 0; e < NE; e++) begin
        if (eng_valid[e] && rrec_pend[eng_id[e]]) no_rrec_q[eng_id[e]] <= 1'b1;
        if (drop_refused[e]) refused_drop_q[buffer_job[e][rel_buf[e]]] <= 1'b1;
      end
    end
    if (lock.acq_valid) acq_job_q <= lock.acq_job_id;
    if (acq_wait_q && acq_granted) owner_q[acq_buf_q] <= acq_job_q;
  end

  assign rel_owner = owner_q[lock.rel_buf];

  c_comb_no_rrec_release : cover property (@(posedge clk_i)
    rst_ni && lock.rel_valid && no_rrec_q[rel_owner]);

  c_drop_refused_release : cover property (@(posedge clk_i)
    rst_ni && lock.rel_valid && refused_drop_q[rel_owner]);
`else
  c_retire : cover property (@(posedge clk_i) rst_ni && cpl_done && !cpl_done_err);

  c_lock_release : cover property (@(posedge clk_i) rst_ni && lock.rel_valid);

  c_abort_record : cover property (@(posedge clk_i) rst_ni && cpl_fire && (cpl.rec.status == ST_ABORTED));

  c_both_engines : cover property (@(posedge clk_i) rst_ni && decode_record);

  c_tag_record : cover property (@(posedge clk_i) rst_ni && cpl_fire && cpl.job_id[JW]);

  logic retired_q;
  logic recalled_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retired_q  <= 1'b0;
      recalled_q <= 1'b0;
    end else begin
      if (cpl_done && !cpl_done_err) retired_q <= 1'b1;
      if ((rel_valid & rel_recall) != '0) recalled_q <= 1'b1;
    end
  end

  c_recall : cover property (@(posedge clk_i) rst_ni && ((rel_valid & rel_recall) != '0));

  c_recall_record : cover property (@(posedge clk_i) rst_ni && recalled_q && cpl_fire && (cpl.rec.status == ST_OK));

  c_drop_busy : cover property (@(posedge clk_i) rst_ni && (drop_busy != '0));

  c_drop_owed : cover property (@(posedge clk_i) rst_ni && (drop_owed != '0));

  c_drop_refused : cover property (@(posedge clk_i) rst_ni && (drop_refused != '0));

  c_drop_record : cover property (@(posedge clk_i)
    rst_ni && cpl_fire && !cpl.job_id[JW] && dropped_q[cpl.job_id[JW-1:0]]);

  c_ring_resize : cover property (@(posedge clk_i) rst_ni && retired_q && (size_write != '0));

`endif

  // the writer holds at most JE records, as mrn_cpl holds its slots
  assign cpl.ready       = cpl_ready && (sent_count != 3'(JE));
  assign cpl.done        = cpl_done && rst_ni;
  assign cpl.done_job_id = head_id;
  assign cpl.done_err    = cpl_done_err;

endmodule
