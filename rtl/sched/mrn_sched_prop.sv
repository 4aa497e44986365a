// =============================================================================
// mrn_sched_prop.sv
// Scheduler ownership, order and lock properties
// =============================================================================

// Every property is one clocked expression, so the proof and simulation read
// the same text. Array reads go through wires first because the proof front
// end takes no memory read inside a property.
module mrn_sched_prop
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,

  // allocation and capture
  input logic                   pick,
  input logic                   pick_tag,
  input logic [QID_W-1:0]       pick_queue,
  input logic [JOB_ID_W-1:0]    pick_entry,
  input logic [RIDX_W-1:0]      sq_cons     [NUM_QUEUES],
  input logic [NUM_QUEUES-1:0]  ring_clear,
  input logic [NUM_QUEUES-1:0]  q_idle,
  input logic                   cap_fire,
  input logic [JOB_ID_W-1:0]    cap_entry,

  // dispatch and engines
  input logic                   job_valid,
  input logic                   job_ready,
  input job_t                   job,
  input logic [NUM_ENGINES-1:0] rel_valid,
  input logic [NUM_ENGINES-1:0] rel_buf,
  input logic [NUM_ENGINES-1:0] rel_recall,
  input logic [NUM_QUEUES-1:0]  q_aborting,

  // reports
  input logic                   enc_valid,
  input logic [JOB_ID_W-1:0]    enc_id,
  input logic                   rrec_valid,
  input logic [JOB_ID_W-1:0]    rrec_id,
  input logic [NUM_ENGINES-1:0] eng_valid,
  input logic [JOB_ID_W-1:0]    eng_id      [NUM_ENGINES],

  // completion hand-off
  input logic                   send,
  input logic [JOB_ID_W-1:0]    send_entry,
  input logic                   cpl_valid,
  input logic                   cpl_ready,
  input logic [JOB_ID_W:0]      cpl_job_id,
  input cpl_rec_t               cpl_rec,
  input logic                   cpl_done,
  input logic [JOB_ID_W:0]      cpl_done_id,
  input logic                   cpl_done_err,

  // combining locks
  input logic                   acq_valid,
  input logic [JOB_ID_W-1:0]    acq_job_id,
  input logic [CBUF_W-1:0]      acq_buf,
  input logic                   acq_done,
  input logic                   acq_granted,
  input logic                   lock_rel,
  input logic [CBUF_W-1:0]      lock_rel_buf,
  input logic                   lock_flip
);

  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned NE = NUM_ENGINES;
  localparam int unsigned JE = JOB_ENTRIES;
  localparam int unsigned JW = JOB_ID_W;
  localparam int unsigned QW = QID_W;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  logic [JE-1:0]     in_use;
  logic [JE-1:0]     eng_owe;
  logic [JE-1:0]     rec_done;
  logic [JE-1:0]     eng_clear;
  logic [QW-1:0]     entry_queue  [JE];
  logic [RIDX_W-1:0] entry_idx    [JE];
  logic [JE-1:0]     sent;
  logic [JE-1:0]     holds;
  logic [CBUF_W-1:0] hold_buf     [JE];
  logic [JW-1:0]     buf_job      [NE][2];
  logic [NQ-1:0]     failed;
  logic [NQ-1:0]     late;
  logic [RIDX_W-1:0] late_next    [NQ];
  logic [RIDX_W-1:0] send_next    [NQ];
  logic [RIDX_W-1:0] retire_next  [NQ];
  logic              acq_wait;
  logic [JW-1:0]     acq_id_q;
  logic [CBUF_W-1:0] acq_buf_q;
  logic              cpl_hold;
  logic [JW:0]       cpl_id_q;
  cpl_rec_t          cpl_rec_q;
  logic              job_hold;
  job_t              job_q;

  logic              job_fire;
  logic              table_pick;
  logic              cpl_fire;
  logic              done_ok;
  logic [QW-1:0]     rec_queue;
  logic [QW-1:0]     done_queue;

  // A record from the tag buffer has the top id bit set and its queue in
  // the lower bits. A job is accepted when its read is issued, and a tag job
  // whose record failed is read again from SQ_CONS, so SQ_CONS itself is the
  // acceptance count of each queue.
  logic              cpl_tag;
  logic              done_tag;
  logic [JW-1:0]     cpl_entry;
  logic [JW-1:0]     done_entry;
  logic [RIDX_W-1:0] accept_next  [NQ];

  // Records of a queue in flight, from the table or the tag buffer: their
  // count and the index of the oldest. They always hold consecutive indexes,
  // because a failed record is sent again only with none of its queue in
  // flight.
  logic [RIDX_W-1:0] flight_base  [NQ];
  logic [5:0]        flight_count [NQ];

  assign cpl_tag    = cpl_job_id[JW];
  assign done_tag   = cpl_done_id[JW];
  assign cpl_entry  = cpl_job_id[JW-1:0];
  assign done_entry = cpl_done_id[JW-1:0];
  assign job_fire   = job_valid && job_ready;
  assign table_pick = pick && !pick_tag;
  assign cpl_fire   = cpl_valid && cpl_ready;
  assign done_ok    = cpl_done && !cpl_done_err;
  assign rec_queue  = cpl_rec.queue[QW-1:0];
  assign done_queue = done_tag ? done_entry[QW-1:0] : entry_queue[done_entry];

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) accept_next[q] = sq_cons[q];
  end

  // ===========================================================================
  // Array reads
  // ===========================================================================
  logic              pick_busy;
  logic              cap_owned;
  logic              job_owned;
  logic [QW-1:0]     job_entry_queue;
  logic [RIDX_W-1:0] job_entry_idx;
  logic              job_holds;
  logic [CBUF_W-1:0] job_hold_buf;
  logic              enc_owned;
  logic              rrec_owned;
  logic              cpl_owned;
  logic              cpl_sent;
  logic              cpl_holds;
  logic [QW-1:0]     cpl_entry_queue;
  logic [RIDX_W-1:0] cpl_entry_idx;
  logic [RIDX_W-1:0] rec_send_next;
  logic              rec_late;
  logic [RIDX_W-1:0] rec_late_next;
  logic              done_send_late;
  logic              done_offer_late;
  logic [RIDX_W-1:0] rec_retire_next;
  logic [RIDX_W-1:0] rec_accept_next;
  logic [RIDX_W-1:0] rec_dist;
  logic [RIDX_W-1:0] rec_span;
  logic              done_sent;
  logic [RIDX_W-1:0] done_idx;
  logic [RIDX_W-1:0] done_retire_next;
  logic [RIDX_W-1:0] done_span;
  logic              acq_owned;
  logic              acq_holds;
  logic              rel_holds;
  logic [CBUF_W-1:0] rel_hold_buf;
  logic              comb_dispatch;
  logic [RIDX_W-1:0] rec_flight_base;
  logic [5:0]        rec_flight_count;
  logic [RIDX_W-1:0] done_flight_base;
  logic [5:0]        done_flight_count;

  assign pick_busy        = in_use[pick_entry];
  assign cap_owned        = in_use[cap_entry];
  assign job_owned        = in_use[job.job_id];
  assign job_entry_queue  = entry_queue[job.job_id];
  assign job_entry_idx    = entry_idx[job.job_id];
  assign job_holds        = holds[job.job_id];
  assign job_hold_buf     = hold_buf[job.job_id];
  assign enc_owned        = in_use[enc_id];
  assign rrec_owned       = in_use[rrec_id];
  assign cpl_owned        = cpl_tag || in_use[cpl_entry];
  assign cpl_sent         = !cpl_tag && sent[cpl_entry];
  assign cpl_holds        = !cpl_tag && holds[cpl_entry];
  assign cpl_entry_queue  = entry_queue[cpl_entry];
  assign cpl_entry_idx    = entry_idx[cpl_entry];
  assign rec_send_next    = send_next[rec_queue];
  assign rec_late         = late[rec_queue];
  assign rec_late_next    = late_next[rec_queue];
  assign rec_retire_next  = retire_next[rec_queue];
  assign rec_accept_next  = accept_next[rec_queue];
  assign rec_dist         = cpl_rec.ring_idx - rec_retire_next;
  assign rec_span         = rec_accept_next - rec_retire_next;
  assign done_sent        = done_tag || sent[done_entry];
  assign done_idx         = entry_idx[done_entry];
  assign done_retire_next = retire_next[done_queue];
  assign done_span        = accept_next[done_queue] - retire_next[done_queue];
  assign acq_owned        = in_use[acq_job_id];
  assign acq_holds        = holds[acq_job_id];
  assign rel_holds        = holds[send_entry];
  assign rel_hold_buf     = hold_buf[send_entry];
  assign comb_dispatch    = job_fire && op_is_decode(job.op) && job.ctx.comb_en;
  assign rec_flight_base  = flight_base[rec_queue];
  assign rec_flight_count = flight_count[rec_queue];
  assign done_flight_base = flight_base[done_queue];
  assign done_flight_count = flight_count[done_queue];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NQ; q++) flight_count[q] <= '0;
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        logic fire_q;
        logic done_q;
        fire_q = cpl_fire && (rec_queue == QW'(q));
        done_q = cpl_done && (done_queue == QW'(q));
        flight_count[q] <= flight_count[q] + 6'(fire_q) - 6'(done_q);
        if (done_q) flight_base[q] <= flight_base[q] + 1'b1;
        else if (fire_q && (flight_count[q] == '0)) flight_base[q] <= cpl_rec.ring_idx;
      end
    end
  end

  // An aborted job may leave its record before its engine report, so its id
  // stays in use until both are done.
  always_comb begin
    eng_clear = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      if (eng_valid[e]) eng_clear[eng_id[e]] = 1'b1;
      if (rel_valid[e] && rel_recall[e]) eng_clear[buf_job[e][rel_buf[e]]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      eng_owe  <= '0;
      rec_done <= '0;
    end else begin
      for (int unsigned i = 0; i < JE; i++) begin
        if (eng_clear[i]) begin
          eng_owe[i]  <= 1'b0;
          rec_done[i] <= 1'b0;
        end
      end
      if (job_fire && op_is_decode(job.op)) eng_owe[job.job_id] <= 1'b1;
      if (done_ok && !done_tag && eng_owe[done_entry] && !eng_clear[done_entry]) begin
        rec_done[done_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_use   <= '0;
      sent     <= '0;
      holds    <= '0;
      failed   <= '0;
      late     <= '0;
      acq_wait <= 1'b0;
      cpl_hold <= 1'b0;
      job_hold <= 1'b0;
      for (int unsigned q = 0; q < NQ; q++) begin
        send_next[q]   <= '0;
        retire_next[q] <= '0;
      end
    end else begin
      acq_wait <= acq_valid;
      cpl_hold <= cpl_valid && !cpl_ready;
      job_hold <= job_valid && !job_ready;

      // acceptance
      for (int unsigned q = 0; q < NQ; q++) begin
        if (ring_clear[q]) begin
          send_next[q]   <= '0;
          retire_next[q] <= '0;
        end
      end
      if (table_pick) in_use[pick_entry] <= 1'b1;

      for (int unsigned i = 0; i < JE; i++) begin
        if (rec_done[i] && eng_clear[i]) in_use[i] <= 1'b0;
      end

      // locks
      if (acq_wait && acq_done && acq_granted) holds[acq_id_q] <= 1'b1;
      if (lock_rel) holds[send_entry] <= 1'b0;

      // records
      // A failure rewinds the send order to the oldest record still owed.
      // Records already chosen then may still leave after it, each following
      // the one before, until the rewound record leaves.
      if (cpl_fire) begin
        if (!cpl_tag) sent[cpl_entry] <= 1'b1;
        late_next[rec_queue] <= cpl_rec.ring_idx + 1'b1;
        if (!failed[rec_queue] || (cpl_rec.ring_idx == rec_send_next)) begin
          send_next[rec_queue] <= cpl_rec.ring_idx + 1'b1;
          failed[rec_queue]    <= 1'b0;
          late[rec_queue]      <= 1'b0;
        end
      end
      if (cpl_done) begin
        if (!done_tag) sent[done_entry] <= 1'b0;
        if (cpl_done_err && !failed[done_queue]) begin
          failed[done_queue]    <= 1'b1;
          send_next[done_queue] <= retire_next[done_queue];
          late[done_queue]      <= 1'b1;
        end
        if (!cpl_done_err) begin
          if (!done_tag && (!eng_owe[done_entry] || eng_clear[done_entry])) begin
            in_use[done_entry] <= 1'b0;
          end
          retire_next[done_queue] <= retire_next[done_queue] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_pick) begin
      entry_queue[pick_entry] <= pick_queue;
      entry_idx[pick_entry]   <= sq_cons[pick_queue];
    end
    if (job_fire && op_is_decode(job.op)) buf_job[job.engine][job.ibuf] <= job.job_id;
    if (acq_valid) begin
      acq_id_q  <= acq_job_id;
      acq_buf_q <= acq_buf;
    end
    if (acq_wait && acq_done && acq_granted) hold_buf[acq_id_q] <= acq_buf_q;
    cpl_id_q  <= cpl_job_id;
    cpl_rec_q <= cpl_rec;
    job_q     <= job;
  end

  // ===========================================================================
  // Exclusive ownership of job ids
  // ===========================================================================
  a_own_alloc : assert property (@(posedge clk_i) !rst_ni || !table_pick || !pick_busy);

  a_own_capture : assert property (@(posedge clk_i) !rst_ni || !cap_fire || cap_owned);

  a_own_dispatch : assert property (@(posedge clk_i)
    !rst_ni || !job_fire ||
    (job_owned && (job_entry_queue == job.queue) && (job_entry_idx == job.ring_idx)));

  a_own_enc_report : assert property (@(posedge clk_i) !rst_ni || !enc_valid || enc_owned);

  a_own_rrec_report : assert property (@(posedge clk_i) !rst_ni || !rrec_valid || rrec_owned);

  for (genvar e = 0; e < NE; e++) begin : g_eng
    logic          report_owned;
    logic [JW-1:0] rel_job;
    logic          rel_owned;

    assign report_owned = in_use[eng_id[e]];
    assign rel_job      = buf_job[e][rel_buf[e]];
    assign rel_owned    = in_use[rel_job];

    a_own_eng_report : assert property (@(posedge clk_i) !rst_ni || !eng_valid[e] || report_owned);

    a_own_eng_release : assert property (@(posedge clk_i) !rst_ni || !rel_valid[e] || rel_owned);
  end

  a_own_record : assert property (@(posedge clk_i) !rst_ni || !cpl_valid || cpl_owned);

  a_own_done : assert property (@(posedge clk_i) !rst_ni || !cpl_done || done_sent);

  // ===========================================================================
  // Records, once and in index order per queue
  // ===========================================================================
  a_rec_job : assert property (@(posedge clk_i)
    !rst_ni || !cpl_fire ||
    (cpl_tag ? (cpl_entry[QW-1:0] == rec_queue) :
               ((cpl_entry_queue == rec_queue) && (cpl_entry_idx == cpl_rec.ring_idx))));

  // A record that follows a failed one may belong to descriptors that the
  // failure rewound, so it is outside the window until the resend.
  a_rec_window : assert property (@(posedge clk_i)
    !rst_ni || !cpl_fire || rec_late || (rec_dist < rec_span));

  // A failed write rewinds the queue, so the same index is sent again. A
  // record already chosen when the failure arrives may still leave first.
  a_rec_order : assert property (@(posedge clk_i)
    !rst_ni || !cpl_fire || (cpl_rec.ring_idx == rec_send_next) ||
    (rec_late && (cpl_rec.ring_idx == rec_late_next)));

  a_rec_once : assert property (@(posedge clk_i) !rst_ni || !cpl_fire || !cpl_sent);

  a_rec_retire_order : assert property (@(posedge clk_i)
    !rst_ni || !done_ok || done_tag || (done_idx == done_retire_next));

  // ===========================================================================
  // One record per accepted job
  // ===========================================================================
  // Abort and recall included, a retire takes the oldest accepted job still
  // owed, and an idle queue owes none. An entry is freed only by its own
  // retire, so a job that posts no record holds its entry and its queue.
  a_rec_one_per_job : assert property (@(posedge clk_i)
    !rst_ni || !done_ok ||
    (done_sent && (done_tag || (done_idx == done_retire_next)) && (done_span != '0)));

  // A record handed off while others of its queue are in flight follows
  // them, and every write result, from the table or the tag buffer, belongs
  // to the oldest record of its queue in flight. A result without error
  // retires exactly the oldest accepted job still owed a record, so no job
  // gets two records and none is skipped.
  a_rec_flight_next : assert property (@(posedge clk_i)
    !rst_ni || !cpl_fire || (rec_flight_count == '0) ||
    (cpl_rec.ring_idx == rec_flight_base + RIDX_W'(rec_flight_count)));

  a_rec_exactly_once : assert property (@(posedge clk_i)
    !rst_ni || !cpl_done ||
    ((done_flight_count != '0) &&
     (cpl_done_err || ((done_flight_base == done_retire_next) && (done_span != '0)))));

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    logic owed;

    assign owed = accept_next[q] != retire_next[q];

    a_rec_none_lost : assert property (@(posedge clk_i) !rst_ni || !q_idle[q] || !owed);
  end

  // ===========================================================================
  // Combining locks
  // ===========================================================================
  a_lock_acq_once : assert property (@(posedge clk_i)
    !rst_ni || !acq_valid || (acq_owned && !acq_holds));

  a_lock_dispatch : assert property (@(posedge clk_i)
    !rst_ni || !comb_dispatch || (job_holds && (job_hold_buf == job.comb_buf)));

  a_lock_release : assert property (@(posedge clk_i)
    !rst_ni || !lock_rel || (send && rel_holds && (rel_hold_buf == lock_rel_buf)));

  a_lock_released : assert property (@(posedge clk_i) !rst_ni || !cpl_valid || !cpl_holds);

  // ===========================================================================
  // Recall of a job of an aborting queue
  // ===========================================================================
  // The abort command marks the queue's jobs ABORTED at the edge that raises
  // ABORTING, so such a recall ends the job. It is not dispatched again, its
  // records are ABORTED and its lock is released with no flip.
  logic [JE-1:0] dropped;
  logic          job_dropped;
  logic          cpl_dropped;
  logic          rel_dropped;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dropped <= '0;
    end else begin
      if (table_pick) dropped[pick_entry] <= 1'b0;
      for (int unsigned e = 0; e < NE; e++) begin
        if (rel_valid[e] && rel_recall[e] && q_aborting[entry_queue[buf_job[e][rel_buf[e]]]]) begin
          dropped[buf_job[e][rel_buf[e]]] <= 1'b1;
        end
      end
    end
  end

  assign job_dropped = dropped[job.job_id];
  assign cpl_dropped = !cpl_tag && dropped[cpl_entry];
  assign rel_dropped = dropped[send_entry];

  a_drop_no_dispatch : assert property (@(posedge clk_i) !rst_ni || !job_fire || !job_dropped);

  a_drop_record : assert property (@(posedge clk_i)
    !rst_ni || !cpl_fire || !cpl_dropped || (cpl_rec.status == ST_ABORTED));

  a_drop_no_flip : assert property (@(posedge clk_i)
    !rst_ni || !lock_rel || !rel_dropped || !lock_flip);

  // ===========================================================================
  // Offers are held
  // ===========================================================================
  a_hold_record : assert property (@(posedge clk_i)
    !rst_ni || !cpl_hold || (cpl_valid && (cpl_job_id == cpl_id_q) && (cpl_rec == cpl_rec_q)));

  a_hold_job : assert property (@(posedge clk_i)
    !rst_ni || !job_hold || (job_valid && (job == job_q)));

endmodule
