// =============================================================================
// mrn_sched_table_report.sv
// Job table report merge, recall and early record
// =============================================================================

module mrn_sched_table_report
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

  // entry view
  input  ent_state_e          state_i              [JE],
  input  status_e             status_i             [JE],
  input  logic [QW-1:0]       queue_i              [JE],
  input  logic                cnt_dec_i            [JE],
  input  logic                op_dec_i             [JE],
  input  logic                need_main_i          [JE],
  input  logic                need_rrec_i          [JE],
  input  logic [JE-1:0]       aborted_i,

  // dispatch and hand-off
  input  logic                disp_fire_i,
  input  logic [JW-1:0]       disp_entry_i,
  input  logic [EW-1:0]       pick_engine_i,
  input  logic                pick_ibuf_i,
  input  logic                job_valid_i,
  input  logic                job_ready_i,
  input  logic [JOB_ID_W-1:0] job_id_i,

  // engine input buffers
  input  logic [1:0]          resv_i               [NE],
  input  logic [JW-1:0]       buf_entry_i          [NE][2],
  input  logic [NE-1:0]       rel_valid_i,
  input  logic [NE-1:0]       rel_buf_i,
  input  logic [NE-1:0]       rel_recall_i,
  input  logic [NE-1:0]       eng_busy_i,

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
  input  logic [JW-1:0]       eng_id_i             [NE],
  input  status_e             eng_status_i         [NE],
  input  logic [METRIC_W-1:0] eng_metric_i         [NE],
  input  logic [CYCLE_W-1:0]  eng_cycles_i         [NE],

  // merged reports
  output logic                main_hit_o           [JE],
  output logic                rrec_hit_o           [JE],
  output status_e             merged_o             [JE],
  output logic [METRIC_W-1:0] main_metric_o        [JE],
  output logic [CYCLE_W-1:0]  main_cycles_o        [JE],

  // recalls
  output logic [JE-1:0]       recall_hit_o,
  output logic [JE-1:0]       recall_end_o,
  output logic [PEND_W-1:0]   recall_queue_count_o [NQ],
  output logic [PEND_W-1:0]   recall_dec_count_o,
  output logic [PEND_W-1:0]   recall_enc_count_o,

  // early records and owed engine reports
  output logic [JE-1:0]       early_o,
  output logic [JE-1:0]       owe_o,
  output logic [JE-1:0]       owe_clear_o,
  output logic [NQ-1:0]       owed_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  // ===========================================================================
  // Report merge
  // ===========================================================================
  logic                main_hit    [JE];
  status_e             main_status [JE];
  logic [METRIC_W-1:0] main_metric [JE];
  logic [CYCLE_W-1:0]  main_cycles [JE];
  logic                rrec_hit    [JE];
  status_e             merged      [JE];

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      main_hit[i]    = enc_valid_i && (enc_id_i == JW'(i));
      main_status[i] = enc_status_i;
      main_metric[i] = enc_metric_i;
      main_cycles[i] = enc_cycles_i;
      for (int unsigned e = 0; e < NE; e++) begin
        if (eng_valid_i[e] && (eng_id_i[e] == JW'(i))) begin
          main_hit[i]    = 1'b1;
          main_status[i] = eng_status_i[e];
          main_metric[i] = eng_metric_i[e];
          main_cycles[i] = eng_cycles_i[e];
        end
      end
      rrec_hit[i] = rrec_valid_i && (rrec_id_i == JW'(i));
      merged[i]   = status_i[i];
      if (main_hit[i]) merged[i] = status_merge(merged[i], main_status[i]);
      if (rrec_hit[i]) merged[i] = status_merge(merged[i], rrec_status_i);
    end
  end

  // ===========================================================================
  // Recall and drop
  // ===========================================================================
  // The engine names a recalled job by its input buffer. The job keeps its
  // entry, age, generation and lock, and waits again (recall_hit). A job
  // whose status is no longer OK at the recall, because rate recovery
  // reported an error for it or its queue was aborted, is not run again: it
  // is done with that status (recall_end) and releases its lock with no
  // flip. Rate recovery reports a combining job before its buffer completes,
  // so the report is in the status when the recall comes. An abort command
  // in the recall cycle marks the job after the recall has returned it to
  // waiting, and the abort drop then moves it to DONE. An engine also
  // releases a buffered job of an aborting queue as a recall while it
  // decodes another job, and such a job ends here with ABORTED.
  logic [JE-1:0]     recall_hit;
  logic [JE-1:0]     recall_end;
  logic [JE-1:0]     rel_hit;
  logic [NE-1:0]     recall_fire;
  logic [PEND_W-1:0] recall_queue_count [NQ];
  logic [PEND_W-1:0] recall_dec_count;
  logic [PEND_W-1:0] recall_enc_count;

  // Each engine buffer's entry is looked up from registers, and the engine's
  // buffer select only picks between the two answers, which keeps the select
  // off the occupancy counters.
  logic [NE-1:0][1:0]         buf_ok;
  logic [NE-1:0][1:0]         buf_dec;
  logic [NE-1:0][1:0][NQ-1:0] buf_queue;
  logic [NE-1:0]              recall_ok;

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        buf_ok[e][b]  = (status_i[buf_entry_i[e][b]] == ST_OK);
        buf_dec[e][b] = cnt_dec_i[buf_entry_i[e][b]];
        for (int unsigned q = 0; q < NQ; q++) begin
          buf_queue[e][b][q] = (queue_i[buf_entry_i[e][b]] == QW'(q));
        end
      end
    end
  end

  always_comb begin
    recall_hit       = '0;
    recall_end       = '0;
    rel_hit          = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      if (rel_valid_i[e]) rel_hit[buf_entry_i[e][rel_buf_i[e]]] = 1'b1;
    end
    recall_dec_count = '0;
    recall_enc_count = '0;
    for (int unsigned q = 0; q < NQ; q++) recall_queue_count[q] = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      recall_fire[e] = rel_valid_i[e] && rel_recall_i[e];
      recall_ok[e]   = recall_fire[e] && buf_ok[e][rel_buf_i[e]];
      if (recall_fire[e] && !buf_ok[e][rel_buf_i[e]]) begin
        recall_end[buf_entry_i[e][rel_buf_i[e]]] = 1'b1;
      end else if (recall_fire[e]) begin
        recall_hit[buf_entry_i[e][rel_buf_i[e]]] = 1'b1;
      end
      for (int unsigned q = 0; q < NQ; q++) begin
        recall_queue_count[q] = recall_queue_count[q] +
                                PEND_W'(recall_ok[e] && buf_queue[e][rel_buf_i[e]][q]);
      end
      recall_dec_count = recall_dec_count + PEND_W'(recall_ok[e] && buf_dec[e][rel_buf_i[e]]);
      recall_enc_count = recall_enc_count + PEND_W'(recall_ok[e] && !buf_dec[e][rel_buf_i[e]]);
    end
  end

  // ===========================================================================
  // Early record of an aborted job waiting in an engine input buffer
  // ===========================================================================
  // An aborted decode job whose input buffer the engine has not released yet
  // and whose rate-recovery report has arrived will only be skipped or
  // dropped by the engine: no decode and no payload write follow. Its record
  // does not wait for the engine: the entry moves to DONE with the engine
  // report owed (owe_q), and is freed only once the engine has reported or
  // dropped it, after its record's write result.
  // The queue stays aborting and not idle while such a report is owed.
  //
  // The buffer counts as held from the job's hand-off, not from the dispatch
  // choice, because rate recovery can leave a job in the job register for
  // longer than its record write takes.
  //
  // A job that its engine is decoding gets no early record, because the
  // engine stops it at an operation boundary, reports the cycles it ran and
  // may still write its payload. The engine takes its buffers in hand-off
  // order, so it decodes the older held buffer (first_buf_q) while busy. It
  // sees the abort in the same cycle as the table, so a job taken before the
  // abort cycle is busy by then and one taken later is skipped.
  logic [NE-1:0] first_buf_q;
  logic [NE-1:0] first_buf_d;
  logic [JE-1:0] decoding;
  logic [JE-1:0] early;
  logic [JE-1:0] owe_clear;
  logic [JE-1:0] hold_buf_q;
  logic [JE-1:0] owe_q;
  logic          first_buf_upset;

  always_comb begin
    first_buf_d = first_buf_q;
    for (int unsigned e = 0; e < NE; e++) begin
      if (rel_valid_i[e]) begin
        first_buf_d[e] = !rel_buf_i[e];
      end else if ((resv_i[e] == 2'b00) && disp_fire_i && op_dec_i[disp_entry_i] &&
                   (32'(pick_engine_i) == e)) begin
        first_buf_d[e] = pick_ibuf_i;
      end
    end
  end

  mrn_tmr_reg #(
    .WIDTH (NE)
  ) u_first_buf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (first_buf_d),
    .q_o     (first_buf_q),
    .upset_o (first_buf_upset)
  );

  always_comb begin
    decoding = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      if (eng_busy_i[e]) decoding[buf_entry_i[e][first_buf_q[e]]] = 1'b1;
    end
  end

  always_comb begin
    owed_o = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      early[i]     = (state_i[i] == E_RUN) && aborted_i[i] && op_dec_i[i] && need_main_i[i] &&
                     !need_rrec_i[i] && hold_buf_q[i] && !decoding[i] && !rel_hit[i] &&
                     !main_hit[i] && !rrec_hit[i];
      owe_clear[i] = main_hit[i] || recall_hit[i] || recall_end[i];
      if (owe_q[i]) owed_o[queue_i[i]] = 1'b1;
    end
  end

  logic [JE-1:0] hold_buf_d;
  logic [JE-1:0] owe_d;
  logic [1:0]    owe_upset;

  always_comb begin
    hold_buf_d = hold_buf_q;
    owe_d      = owe_q;
    for (int unsigned i = 0; i < JE; i++) begin
      if (rel_hit[i]) hold_buf_d[i] = 1'b0;
      if (early[i]) owe_d[i] = 1'b1;
      else if (owe_clear[i]) owe_d[i] = 1'b0;
    end
    if (job_valid_i && job_ready_i && op_dec_i[job_id_i]) begin
      hold_buf_d[job_id_i] = 1'b1;
    end
  end

  mrn_tmr_reg #(
    .WIDTH (JE)
  ) u_hold_buf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (hold_buf_d),
    .q_o     (hold_buf_q),
    .upset_o (owe_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (JE)
  ) u_owe (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (owe_d),
    .q_o     (owe_q),
    .upset_o (owe_upset[1])
  );

  assign main_hit_o    = main_hit;
  assign rrec_hit_o    = rrec_hit;
  assign merged_o      = merged;
  assign main_metric_o = main_metric;
  assign main_cycles_o = main_cycles;

  assign recall_hit_o         = recall_hit;
  assign recall_end_o         = recall_end;
  assign recall_queue_count_o = recall_queue_count;
  assign recall_dec_count_o   = recall_dec_count;
  assign recall_enc_count_o   = recall_enc_count;

  assign early_o     = early;
  assign owe_o       = owe_q;
  assign owe_clear_o = owe_clear;

  // ===========================================================================
  // Copy disagreement
  // ===========================================================================
  assign upset_o = |{first_buf_upset, owe_upset};

endmodule
