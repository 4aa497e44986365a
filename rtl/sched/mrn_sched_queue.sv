// =============================================================================
// mrn_sched_queue.sv
// Consumer index, pause, abort and stopped stream per queue
// =============================================================================

module mrn_sched_queue
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned NQ     = NUM_QUEUES,
  parameter  int unsigned JE     = JOB_ENTRIES,
  localparam int unsigned QW     = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned PEND_W = $clog2(JE + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // register block
  input  logic [NQ-1:0]     ring_clear_i,
  input  logic [RIDX_W-1:0] sq_prod_i       [NQ],
  input  logic [NQ-1:0]     cmd_pause_i,
  input  logic [NQ-1:0]     cmd_resume_i,
  input  logic [NQ-1:0]     cmd_abort_i,

  // registered grant of the arbiter
  input  logic              table_grant_i,
  input  logic              tag_grant_i,
  input  logic [NQ-1:0]     grant_oh_i,

  // pause of a capture
  input  logic              cap_pause_i,
  input  logic [QW-1:0]     cap_pause_queue_i,

  // retire point and job table
  input  logic [NQ-1:0]     stop_i,
  input  logic [NQ-1:0]     flight_i,
  input  logic              tag_ok_i,
  input  logic [QW-1:0]     tag_ok_queue_i,
  input  logic [PEND_W-1:0] inflight_i      [NQ],
  input  logic [NQ-1:0]     owed_i,

  // queue state
  output logic [RIDX_W-1:0] sq_cons_o       [NQ],
  output logic [RIDX_W-1:0] sq_cons_next_o  [NQ],
  output logic [NQ-1:0]     paused_o,
  output logic [NQ-1:0]     cpl_stopped_o,
  output logic [NQ-1:0]     aborting_o,
  output logic [NQ-1:0]     tag_hold_o,
  output logic [NQ-1:0]     tag_idle_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  logic [RIDX_W-1:0] sq_cons_q    [NQ];
  logic [RIDX_W-1:0] sq_cons_next [NQ];
  logic [NQ-1:0]     paused_q;
  logic [NQ-1:0]     cpl_stopped_q;
  logic [NQ-1:0]     aborting_q;
  logic [NQ-1:0]     abort_end;
  logic [RIDX_W-1:0] tag_base_q   [NQ];
  logic [NQ-1:0]     tag_hold_q;
  logic [NQ-1:0]     tag_idle;

  // ===========================================================================
  // Consumer index
  // ===========================================================================
  // Tag jobs run from SQ_CONS back to tag_base_q, the oldest tag job whose
  // record has not completed. Outside an abort the base follows SQ_CONS.
  //
  // A job-table grant can still arrive in the first cycle of an abort, from
  // a pick made before the command. It steps SQ_CONS and the base together,
  // also past a stopped completion stream, because the job is in the table
  // and must not be read again for its tag.
  logic [NQ-1:0] table_step;
  logic [NQ-1:0] tag_step;
  logic [NQ-1:0] rewind;

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      table_step[q]   = table_grant_i && grant_oh_i[q];
      tag_step[q]     = tag_grant_i && grant_oh_i[q];
      rewind[q]       = aborting_q[q] && (cpl_stopped_q[q] || tag_hold_q[q]);
      sq_cons_next[q] = sq_cons_q[q];
      if (ring_clear_i[q]) sq_cons_next[q] = '0;
      else if (table_step[q]) sq_cons_next[q] = sq_cons_q[q] + 1'b1;
      else if (rewind[q]) sq_cons_next[q] = tag_base_q[q];
      else if (tag_step[q]) sq_cons_next[q] = sq_cons_q[q] + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      tag_idle[q]  = (tag_base_q[q] == sq_cons_q[q]);
      abort_end[q] = aborting_q[q] && !cmd_abort_i[q] && (inflight_i[q] == '0) && !owed_i[q] &&
                     tag_idle[q] && (sq_prod_i[q] == sq_cons_q[q]);
    end
  end

  // ===========================================================================
  // Tag base and hold
  // ===========================================================================
  // After a stop the tag reads wait for the resume and for every record of
  // the queue in flight to come back. Meanwhile SQ_CONS is held at the base,
  // so the descriptors of failed and dropped tag records are read again.
  logic [NQ-1:0]     tag_hold_d;
  logic [RIDX_W-1:0] tag_base_d [NQ];
  logic              tag_hold_upset;
  logic [NQ-1:0]     tag_base_upset;

  always_comb begin
    tag_hold_d = tag_hold_q;
    tag_base_d = tag_base_q;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (stop_i[q]) tag_hold_d[q] = 1'b1;
      else if (!cpl_stopped_q[q] && !flight_i[q]) tag_hold_d[q] = 1'b0;

      if (ring_clear_i[q]) tag_base_d[q] = '0;
      else if (!aborting_q[q] || table_step[q]) tag_base_d[q] = sq_cons_next[q];
      else if (tag_ok_i && (tag_ok_queue_i == QW'(q))) tag_base_d[q] = tag_base_q[q] + 1'b1;
    end
  end

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_tag_hold (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (tag_hold_d),
    .q_o    (tag_hold_q),
    .upset_o(tag_hold_upset)
  );

  for (genvar q = 0; q < NQ; q++) begin : g_tag_base
    mrn_tmr_reg #(
      .WIDTH (RIDX_W)
    ) u_tag_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (tag_base_d[q]),
      .q_o    (tag_base_q[q]),
      .upset_o(tag_base_upset[q])
    );
  end

  // ===========================================================================
  // Pause, abort and stopped completion stream
  // ===========================================================================
  // Pause and resume of one queue in the same cycle leave it paused. A resume
  // during an abort restarts a stopped completion stream but leaves the queue
  // paused, because an abort always ends paused.
  logic [NQ-1:0] paused_d;
  logic [NQ-1:0] cpl_stopped_d;
  logic [NQ-1:0] aborting_d;
  logic          paused_upset;
  logic          cpl_stopped_upset;
  logic          aborting_upset;
  logic [NQ-1:0] sq_cons_upset;

  always_comb begin
    paused_d      = paused_q;
    cpl_stopped_d = cpl_stopped_q;
    aborting_d    = aborting_q;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (cmd_abort_i[q]) aborting_d[q] = 1'b1;
      else if (abort_end[q]) aborting_d[q] = 1'b0;

      if (cmd_pause_i[q] || cmd_abort_i[q] || stop_i[q] ||
          (cap_pause_i && (cap_pause_queue_i == QW'(q)))) begin
        paused_d[q] = 1'b1;
      end else if (cmd_resume_i[q] && !aborting_q[q]) begin
        paused_d[q] = 1'b0;
      end

      if (stop_i[q]) cpl_stopped_d[q] = 1'b1;
      else if (cmd_resume_i[q]) cpl_stopped_d[q] = 1'b0;
    end
  end

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_paused (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (paused_d),
    .q_o    (paused_q),
    .upset_o(paused_upset)
  );

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_cpl_stopped (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (cpl_stopped_d),
    .q_o    (cpl_stopped_q),
    .upset_o(cpl_stopped_upset)
  );

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_aborting (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (aborting_d),
    .q_o    (aborting_q),
    .upset_o(aborting_upset)
  );

  for (genvar q = 0; q < NQ; q++) begin : g_sq_cons
    mrn_tmr_reg #(
      .WIDTH (RIDX_W)
    ) u_sq_cons (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (sq_cons_next[q]),
      .q_o    (sq_cons_q[q]),
      .upset_o(sq_cons_upset[q])
    );
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign sq_cons_o      = sq_cons_q;
  assign sq_cons_next_o = sq_cons_next;
  assign paused_o       = paused_q;
  assign cpl_stopped_o  = cpl_stopped_q;
  assign aborting_o     = aborting_q;
  assign tag_hold_o     = tag_hold_q;
  assign tag_idle_o     = tag_idle;

  assign upset_o = tag_hold_upset || (tag_base_upset != '0) || paused_upset || cpl_stopped_upset ||
                   aborting_upset || (sq_cons_upset != '0);

endmodule
