// =============================================================================
// mrn_sched_chk.sv
// Bound assertions of the scheduler and retire point
// =============================================================================

module mrn_sched_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // descriptor read and capture
  input  logic                  req_valid,
  input  logic                  req_ready,
  input  logic [AXI_ADDR_W-1:0] req_addr,
  input  logic [15:0]           req_len,
  input  logic                  dat_valid,
  input  logic                  dat_ready,
  input  logic                  dat_last,
  input  logic                  cap_valid,
  input  logic [QID_W-1:0]      cap_queue,
  input  logic [NUM_QUEUES-1:0] cmd_commit,
  input  logic [NUM_QUEUES-1:0] ring_clear,
  input  logic [RIDX_W-1:0]     sq_cons [NUM_QUEUES],

  // dispatch and engines
  input  logic                  job_valid,
  input  logic                  job_ready,
  input  job_t                  job,
  input  logic [NUM_ENGINES-1:0] eng_offline,
  input  logic [NUM_ENGINES-1:0] rel_valid,
  input  logic [NUM_ENGINES-1:0] rel_buf,
  input  logic [NUM_ENGINES-1:0] rel_recall,
  input  logic [NUM_ENGINES-1:0] eng_busy,

  // reports
  input  logic                  enc_valid,
  input  logic [JOB_ID_W-1:0]   enc_id,
  input  logic                  rrec_valid,
  input  logic [JOB_ID_W-1:0]   rrec_id,
  input  logic [NUM_ENGINES-1:0] eng_valid,
  input  logic [JOB_ID_W-1:0]   eng_id [NUM_ENGINES],

  // completion hand-off
  input  logic                  cpl_valid,
  input  logic                  cpl_ready,
  input  logic [JOB_ID_W:0]     cpl_job_id,
  input  cpl_rec_t              cpl_rec,
  input  logic                  cpl_joined,
  input  logic                  cpl_done,
  input  logic [JOB_ID_W:0]     cpl_done_id,
  input  logic                  cpl_done_err,
  input  logic                  table_done_ok,
  input  logic                  table_done_err,
  input  logic [JOB_ID_W-1:0]   table_done_id,

  // abort and combining locks
  input  logic [NUM_QUEUES-1:0] q_aborting,
  input  logic [NUM_QUEUES-1:0] cmd_abort,
  input  logic [NUM_QUEUES-1:0] q_paused,
  input  logic                  acq_valid,
  input  logic [JOB_ID_W-1:0]   acq_job_id,
  input  logic [CBUF_W-1:0]     acq_buf,
  input  logic                  acq_done,
  input  logic                  acq_granted,
  input  logic                  lock_rel,
  input  logic [CBUF_W-1:0]     lock_rel_buf,
  input  logic                  lock_inv,

  // error log
  input  logic                  bad_log,
  input  logic                  rule8_valid,
  input  logic                  fetch_err_valid
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned NE = NUM_ENGINES;
  localparam int unsigned JE = JOB_ENTRIES;
  localparam int unsigned COMMIT_STALL_MAX = 16;
  localparam int unsigned FLIGHT_MAX       = 32;
  localparam int unsigned FLIGHT_W         = $clog2(FLIGHT_MAX);

  logic                  job_fire;
  logic                  cpl_fire;
  logic                  job_new;
  logic                  job_taken_q;
  logic [NUM_ENGINES-1:0] offline_q;
  logic [QID_W-1:0]      rec_queue;

  logic [RIDX_W-1:0]     issue_next  [NQ];
  logic [RIDX_W-1:0]     retire_next [NQ];
  logic [RIDX_W-1:0]     send_next   [NQ];
  logic [RIDX_W-1:0]     done_next   [NQ];
  logic [RIDX_W:0]       rec_flight  [NQ];
  logic [NQ-1:0]         failed;
  logic [RIDX_W-1:0]     rec_dist;
  logic [RIDX_W-1:0]     rec_span;
  logic [RIDX_W-1:0]     fail_idx    [NQ];
  logic [JE-1:0]         sent;
  logic [JE-1:0]         main_pend;
  logic [JE-1:0]         rrec_pend;
  logic [JE-1:0]         dispatched;
  logic [1:0]            resv        [NE];
  logic [NQ-1:0]         disp_seen;
  logic [RIDX_W-1:0]     disp_last   [NQ];
  logic [RIDX_W-1:0]     span;
  logic [RIDX_W-1:0]     dist_new;
  logic [RIDX_W-1:0]     dist_last;
  logic [5:0]            stall_count;
  logic                  commit_stall;
  logic [2**CBUF_W-1:0]  held;
  logic [JOB_ID_W-1:0]   owner       [2**CBUF_W];
  logic [CBUF_W-1:0]     acq_buf_q;
  logic [NUM_QUEUES-1:0] aborting_prev;
  logic [JOB_ID_W-1:0]   acq_id_q;
  logic [JOB_ID_W-1:0]   buf_job     [NE][2];
  logic [NE-1:0]         first_buf;
  logic [JE-1:0]         decoding;
  logic [JE-1:0]         started;
  logic [JE-1:0]         recalled;
  logic [JE-1:0]         abort_recall;
  logic [QID_W-1:0]      job_queue   [JE];
  logic                  beat_odd;

  assign job_fire  = job_valid && job_ready;
  assign cpl_fire  = cpl_valid && cpl_ready;
  assign job_new   = job_valid && job_taken_q;
  assign rec_queue = cpl_rec.queue[QID_W-1:0];

  // Records in flight, in the order mrn_cpl answers them. A tag record has
  // the top id bit set and no job-table entry.
  logic                  cpl_tag;
  logic [JOB_ID_W-1:0]   cpl_entry;
  logic                  done_tag;
  logic [JOB_ID_W-1:0]   done_entry;
  logic [JOB_ID_W:0]     fl_id       [FLIGHT_MAX];
  logic [QID_W-1:0]      fl_queue    [FLIGHT_MAX];
  logic [RIDX_W-1:0]     fl_idx      [FLIGHT_MAX];
  logic [FLIGHT_W:0]     fl_wr;
  logic [FLIGHT_W:0]     fl_rd;
  logic [QID_W-1:0]      done_queue;
  logic [RIDX_W-1:0]     done_idx;
  logic [JOB_ID_W:0]     done_id_exp;

  assign cpl_tag     = cpl_job_id[JOB_ID_W];
  assign cpl_entry   = cpl_job_id[JOB_ID_W-1:0];
  assign done_tag    = cpl_done_id[JOB_ID_W];
  assign done_entry  = cpl_done_id[JOB_ID_W-1:0];
  assign done_queue  = fl_queue[fl_rd[FLIGHT_W-1:0]];
  assign done_idx    = fl_idx[fl_rd[FLIGHT_W-1:0]];
  assign done_id_exp = fl_id[fl_rd[FLIGHT_W-1:0]];

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_req_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid && !req_ready |=> req_valid && $stable(req_addr) && $stable(req_len));

  a_req_len : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid |-> (req_len != '0) && (req_len % 16'(DESC_BYTES) == '0) &&
                  (req_len <= 16'(4 * DESC_BYTES)));

  // Reset may end on a clock edge, so the sampled reset gates the check.
  a_dat_ready : assert property (@(posedge clk_i) rst_ni |-> dat_ready);

  a_capture_now : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_valid == (dat_valid && beat_odd));

  a_desc_whole : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_valid && dat_last |-> beat_odd);

  a_job_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_valid && !job_ready |=> job_valid && $stable(job));

  a_cpl_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid && !cpl_ready |=>
      cpl_valid && $stable(cpl_rec) && $stable(cpl_job_id) && $stable(cpl_joined));

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // the engine is chosen in the cycle before the job is presented
  a_disp_online : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_new && op_is_decode(job.op) |-> !offline_q[job.engine]);

  a_disp_buffer_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_fire && op_is_decode(job.op) |-> !resv[job.engine][job.ibuf]);

  a_disp_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_fire |-> !dispatched[job.job_id]);

  // distances from the oldest job of the queue that has not retired
  assign span      = issue_next[job.queue] - retire_next[job.queue];
  assign dist_new  = job.ring_idx - retire_next[job.queue];
  assign dist_last = disp_last[job.queue] - retire_next[job.queue];

  a_disp_window : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_fire |-> dist_new < span);

  // A recalled job is dispatched again behind younger jobs of its queue.
  a_disp_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_fire && !recalled[job.job_id] && disp_seen[job.queue] && (dist_last < span) |->
      dist_new > dist_last);

  for (genvar e = 0; e < NE; e++) begin : g_eng
    logic [JOB_ID_W-1:0] rel_job;
    logic                rel_aborting;

    assign rel_job      = buf_job[e][rel_buf[e]];
    assign rel_aborting = q_aborting[job_queue[rel_job]] || aborting_prev[job_queue[rel_job]];

    a_rel_reserved : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid[e] |-> resv[e][rel_buf[e]]);

    a_eng_report : assert property (@(posedge clk_i) disable iff (!rst_ni)
      eng_valid[e] |-> main_pend[eng_id[e]]);

    // An idle offline engine recalls a job whose rate-recovery report has
    // arrived, so no report of the recalled run can reach the job after it
    // waits again. Any engine may also drop a buffered job of an aborting
    // queue, also one that rate recovery never reports, because the
    // scheduler then ends the job. A busy engine drops only the buffer
    // behind its decode.
    a_recall_offline : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid[e] && rel_recall[e] |-> eng_offline[e] || offline_q[e] || rel_aborting);

    a_recall_reports : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid[e] && rel_recall[e] |-> main_pend[rel_job] && (!rrec_pend[rel_job] || rel_aborting));

    a_recall_not_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid[e] && rel_recall[e] |-> !eng_busy[e] || rel_aborting);

    a_drop_behind : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid[e] && rel_recall[e] && eng_busy[e] |-> rel_buf[e] != first_buf[e]);
  end

  // ===========================================================================
  // Reports
  // ===========================================================================
  a_enc_report : assert property (@(posedge clk_i) disable iff (!rst_ni)
    enc_valid |-> main_pend[enc_id]);

  // Rate recovery reports every combining job and every job it fails, ahead
  // of the engine. A job that construction rejects never reaches it, so the
  // engine report or a drop ends the wait.
  a_rrec_report : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rrec_valid |-> rrec_pend[rrec_id] || main_pend[rrec_id]);

  // ===========================================================================
  // Retirement, once and in index order per queue
  // ===========================================================================
  // Several records of a queue may be in flight. A failed write rewinds the
  // queue to that record, which is sent again only after all the others
  // have their results.
  a_rec_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && !failed[rec_queue] |-> cpl_rec.ring_idx == send_next[rec_queue]);

  assign rec_dist  = cpl_rec.ring_idx - retire_next[rec_queue];
  assign rec_span  = issue_next[rec_queue] - retire_next[rec_queue];

  a_rec_accepted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && !failed[rec_queue] |-> rec_dist < rec_span);

  a_rec_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && !cpl_tag |-> !sent[cpl_entry]);

  a_rec_tag_queue : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && cpl_tag |-> (cpl_entry == JOB_ID_W'(rec_queue)) &&
                            (cpl_rec.status == 3'(ST_ABORTED)));

  a_rec_resend_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && failed[rec_queue] && (cpl_rec.ring_idx == fail_idx[rec_queue]) |->
      rec_flight[rec_queue] == '0);

  // results of a queue come in order, and every record in flight behind a
  // failed one fails too
  a_done_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_done |-> (fl_rd != fl_wr) && (cpl_done_id == done_id_exp) &&
                 (done_idx == done_next[done_queue]));

  a_done_after_fail : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_done && failed[done_queue] |-> cpl_done_err);

  // The records of one tag read are handed off in consecutive cycles, with
  // joined set on every record but the last, so mrn_cpl keeps them in one
  // burst.
  logic              joined_q;
  logic [QID_W-1:0]  joined_queue_q;
  logic [RIDX_W-1:0] joined_idx_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      joined_q <= 1'b0;
    end else if (cpl_fire) begin
      joined_q       <= cpl_joined;
      joined_queue_q <= rec_queue;
      joined_idx_q   <= cpl_rec.ring_idx + 1'b1;
    end
  end

  a_joined_tag : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_valid && cpl_joined |-> cpl_tag);

  a_joined_next : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && joined_q |-> cpl_tag && (rec_queue == joined_queue_q) &&
                             (cpl_rec.ring_idx == joined_idx_q));

  a_joined_back_to_back : assert property (@(posedge clk_i) disable iff (!rst_ni)
    joined_q |-> cpl_valid);

  // An aborted decode job waiting in an engine input buffer may leave its
  // record before the engine skips and reports it, or drops it.
  a_rec_after_reports : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && !cpl_tag |-> !rrec_pend[cpl_entry] &&
                             (!main_pend[cpl_entry] || (cpl_rec.status == ST_ABORTED)));

  // The early record is only for a job that its engine will skip. A job
  // whose buffer the engine has decoded from waits for the engine report.
  a_early_not_started : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && !cpl_tag && main_pend[cpl_entry] |-> !started[cpl_entry] && !decoding[cpl_entry]);

  a_done_sent : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_done |-> done_tag || sent[done_entry]);

  // ===========================================================================
  // Abort
  // ===========================================================================
  // A job chosen in the cycle of the abort command is presented one cycle
  // later, so the check looks at the queue state of the choice cycle.
  a_abort_no_dispatch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_new |-> !aborting_prev[job.queue]);

  // An abort command and the recall of a job of its queue in one cycle: the
  // abort wins, so the job is not dispatched again and retires ABORTED.
  a_abort_recall_no_dispatch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_fire |-> !abort_recall[job.job_id]);

  a_abort_recall_status : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl_fire && !cpl_tag && abort_recall[cpl_entry] |-> cpl_rec.status == ST_ABORTED);

  for (genvar q = 0; q < NQ; q++) begin : g_abort
    a_abort_paused : assert property (@(posedge clk_i) disable iff (!rst_ni)
      $fell(q_aborting[q]) |-> q_paused[q]);
  end

  // ===========================================================================
  // Combining locks
  // ===========================================================================
  a_acq_single : assert property (@(posedge clk_i) disable iff (!rst_ni)
    acq_valid |=> !acq_valid);

  a_rel_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lock_rel |-> held[lock_rel_buf]);

  a_inv_not_rel : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(lock_inv && lock_rel));

  // ===========================================================================
  // Error log
  // ===========================================================================
  a_rule8_log_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    bad_log |-> !(rule8_valid && fetch_err_valid));

  a_disp_locked : assert property (@(posedge clk_i) disable iff (!rst_ni)
    job_fire && op_is_decode(job.op) && job.ctx.comb_en |->
      held[job.comb_buf] && (owner[job.comb_buf] == job.job_id));

  // ===========================================================================
  // Commit isolation
  // ===========================================================================
  // A capture that is asked for while another queue commits and is not served
  // counts as a stall. The count must stay within the isolation target.
  assign commit_stall = dat_valid && beat_odd && !cap_valid &&
                        ((cmd_commit & ~(NQ'(1'b1) << cap_queue)) != '0);

  a_commit_stall : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stall_count <= 6'(COMMIT_STALL_MAX));

  // ===========================================================================
  // Shadow state
  // ===========================================================================
  // decode in progress, oldest held buffer first
  always_comb begin
    decoding = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      if (eng_busy[e]) decoding[buf_job[e][first_buf[e]]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_buf <= '0;
      started   <= '0;
    end else begin
      for (int unsigned e = 0; e < NE; e++) begin
        if (rel_valid[e]) begin
          first_buf[e] <= !rel_buf[e];
        end else if (job_fire && op_is_decode(job.op) && (32'(job.engine) == e) &&
                     (resv[e] == 2'b00)) begin
          first_buf[e] <= job.ibuf;
        end
      end
      started <= started | decoding;
      if (job_fire) started[job.job_id] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held          <= '0;
      aborting_prev <= '0;
      beat_odd      <= 1'b0;
    end else begin
      aborting_prev <= q_aborting;
      if (dat_valid && dat_ready) beat_odd <= !beat_odd && !dat_last;
      if (acq_done && acq_granted) held[acq_buf_q] <= 1'b1;
      if (lock_rel) held[lock_rel_buf] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acq_valid) begin
      acq_buf_q <= acq_buf;
      acq_id_q  <= acq_job_id;
    end
    if (acq_done && acq_granted) owner[acq_buf_q] <= acq_id_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      failed      <= '0;
      sent        <= '0;
      main_pend   <= '0;
      rrec_pend   <= '0;
      dispatched  <= '0;
      recalled    <= '0;
      abort_recall <= '0;
      disp_seen   <= '0;
      fl_wr       <= '0;
      fl_rd       <= '0;
      stall_count <= '0;
      job_taken_q <= 1'b1;
      offline_q   <= '0;
      for (int unsigned q = 0; q < NQ; q++) begin
        issue_next[q]  <= '0;
        retire_next[q] <= '0;
        send_next[q]   <= '0;
        done_next[q]   <= '0;
        rec_flight[q]  <= '0;
        disp_last[q]   <= '0;
      end
      for (int unsigned e = 0; e < NE; e++) resv[e] <= 2'b00;
    end else begin
      if (commit_stall) stall_count <= stall_count + 1'b1;
      else stall_count <= '0;

      for (int unsigned q = 0; q < NQ; q++) begin
        if (ring_clear[q]) begin
          issue_next[q]  <= '0;
          retire_next[q] <= '0;
          send_next[q]   <= '0;
          done_next[q]   <= '0;
          disp_seen[q]   <= 1'b0;
        end else begin
          issue_next[q] <= sq_cons[q];
        end
      end

      // dispatch
      job_taken_q <= !job_valid || job_ready;
      offline_q   <= eng_offline;
      if (job_fire) begin
        dispatched[job.job_id] <= 1'b1;
        job_queue[job.job_id]  <= job.queue;
        if (op_is_decode(job.op)) buf_job[job.engine][job.ibuf] <= job.job_id;
        main_pend[job.job_id]  <= 1'b1;
        rrec_pend[job.job_id]  <= op_is_decode(job.op) && job.ctx.comb_en;
        disp_seen[job.queue]   <= 1'b1;
        disp_last[job.queue]   <= job.ring_idx;
        if (op_is_decode(job.op)) resv[job.engine][job.ibuf] <= 1'b1;
      end
      for (int unsigned e = 0; e < NE; e++) begin
        if (rel_valid[e]) resv[e][rel_buf[e]] <= 1'b0;
        if (rel_valid[e] && rel_recall[e]) begin
          dispatched[buf_job[e][rel_buf[e]]] <= 1'b0;
          main_pend[buf_job[e][rel_buf[e]]]  <= 1'b0;
          rrec_pend[buf_job[e][rel_buf[e]]]  <= 1'b0;
          recalled[buf_job[e][rel_buf[e]]]   <= 1'b1;
          if (cmd_abort[job_queue[buf_job[e][rel_buf[e]]]]) abort_recall[buf_job[e][rel_buf[e]]] <= 1'b1;
        end
        if (eng_valid[e]) begin
          main_pend[eng_id[e]] <= 1'b0;
          rrec_pend[eng_id[e]] <= 1'b0;
        end
      end
      if (enc_valid) main_pend[enc_id] <= 1'b0;
      if (rrec_valid) rrec_pend[rrec_id] <= 1'b0;

      // records
      for (int unsigned q = 0; q < NQ; q++) begin
        rec_flight[q] <= rec_flight[q]
                       + (RIDX_W + 1)'(cpl_fire && (rec_queue == QID_W'(q)))
                       - (RIDX_W + 1)'(cpl_done && (done_queue == QID_W'(q)));
      end
      if (cpl_fire) fl_wr <= fl_wr + 1'b1;
      if (cpl_done) fl_rd <= fl_rd + 1'b1;
      if (cpl_fire) begin
        if (!cpl_tag) sent[cpl_entry] <= 1'b1;
        send_next[rec_queue]   <= cpl_rec.ring_idx + 1'b1;
        if (failed[rec_queue] && (cpl_rec.ring_idx == fail_idx[rec_queue])) begin
          failed[rec_queue]    <= 1'b0;
          done_next[rec_queue] <= cpl_rec.ring_idx;
        end
      end
      if (cpl_done) begin
        if (!done_tag) sent[done_entry] <= 1'b0;
        done_next[done_queue] <= done_idx + 1'b1;
        if (cpl_done_err && !failed[done_queue]) begin
          failed[done_queue]    <= 1'b1;
          fail_idx[done_queue]  <= done_idx;
          send_next[done_queue] <= done_idx;
        end
        if (!cpl_done_err) begin
          if (!done_tag) begin
            dispatched[done_entry]   <= 1'b0;
            recalled[done_entry]     <= 1'b0;
            abort_recall[done_entry] <= 1'b0;
          end
          retire_next[done_queue] <= retire_next[done_queue] + 1'b1;

          // Once the last dispatched job has retired, its index says nothing
          // about the next dispatch, and after a lap of tag records it
          // would look current again.
          if ((done_idx == disp_last[done_queue]) && !(job_fire && (job.queue == done_queue)))
            disp_seen[done_queue] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Write results into the job table
  // ===========================================================================
  // The retire point passes each record write result to the job table one
  // cycle late, and nothing else, also in the first cycle after reset.
  a_table_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (table_done_ok || table_done_err) |->
      ($past(cpl_done) && !$past(done_tag) && (table_done_err == $past(cpl_done_err)) &&
       (table_done_id == $past(done_entry))));

  a_table_done_seen : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(cpl_done) && !$past(done_tag) && $past(rst_ni) |-> (table_done_ok || table_done_err));

  // The flight FIFO is written in acceptance order, which is the order of
  // the results.
  always_ff @(posedge clk_i) begin
    if (cpl_fire) begin
      fl_id[fl_wr[FLIGHT_W-1:0]]    <= cpl_job_id;
      fl_queue[fl_wr[FLIGHT_W-1:0]] <= rec_queue;
      fl_idx[fl_wr[FLIGHT_W-1:0]]   <= cpl_rec.ring_idx;
    end
  end

  a_flight_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (fl_wr - fl_rd) <= (FLIGHT_W + 1)'(FLIGHT_MAX));

endmodule

bind mrn_sched mrn_sched_chk u_sched_chk (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .req_valid    (desc_rd.req_valid),
  .req_ready    (desc_rd.req_ready),
  .req_addr     (desc_rd.req_addr),
  .req_len      (desc_rd.req_len),
  .dat_valid    (desc_rd.dat_valid),
  .dat_ready    (desc_rd.dat_ready),
  .dat_last     (desc_rd.dat_last),
  .cap_valid    (qctl.cap_valid),
  .cap_queue    (cap_queue),
  .cmd_commit   (qctl.cmd_commit),
  .ring_clear   (qctl.ring_clear),
  .sq_cons      (sq_cons_q),
  .job_valid    (job.valid),
  .job_ready    (job.ready),
  .job          (job.job),
  .eng_offline  (qctl.eng_offline),
  .rel_valid    (rel_valid),
  .rel_buf      (rel_buf),
  .rel_recall   (rel_recall),
  .eng_busy     (eng_busy),
  .enc_valid    (rpt_enc.valid),
  .enc_id       (rpt_enc.job_id),
  .rrec_valid   (rpt_rrec.valid),
  .rrec_id      (rpt_rrec.job_id),
  .eng_valid    (eng_rpt_valid),
  .eng_id       (eng_rpt_id),
  .cpl_valid    (cpl.valid),
  .cpl_ready    (cpl.ready),
  .cpl_job_id   (cpl.job_id),
  .cpl_rec      (cpl.rec),
  .cpl_joined   (cpl.joined),
  .cpl_done     (cpl.done),
  .cpl_done_id  (cpl.done_job_id),
  .cpl_done_err (cpl.done_err),
  .table_done_ok  (done_ok),
  .table_done_err (done_err),
  .table_done_id  (done_entry),
  .q_aborting   (qctl.q_aborting),
  .cmd_abort    (qctl.cmd_abort),
  .q_paused     (qctl.q_paused),
  .acq_valid    (lock.acq_valid),
  .acq_job_id   (lock.acq_job_id),
  .acq_buf      (lock.acq_buf),
  .acq_done     (lock.acq_done),
  .acq_granted  (lock.acq_granted),
  .lock_rel     (lock.rel_valid),
  .lock_rel_buf (lock.rel_buf),
  .lock_inv     (lock.inv_valid),
  .bad_log         (bad_log),
  .rule8_valid     (rule8_valid),
  .fetch_err_valid (fetch_err_valid)
);
