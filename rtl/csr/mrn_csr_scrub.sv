// =============================================================================
// mrn_csr_scrub.sv
// Background scrubber of the active context words
// =============================================================================

module mrn_csr_scrub
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  localparam int unsigned PERIOD_W = 16,
  localparam int unsigned COUNT_W  = 16
) (
  input logic clk_i,
  input logic rst_ni,

  // SCRUB_PERIOD and SCRUB_COUNT writes
  input logic                period_write_i,
  input logic [PERIOD_W-1:0] period_i,
  input logic                count_clear_i,

  // context store
  input logic [CTX_WORD_W-1:0] active_i      [NUM_QUEUES],
  input logic [NUM_QUEUES-1:0] commit_i,
  input logic                  doorbell_log_i,

  output logic [  PERIOD_W-1:0] period_o,
  output logic [ 2*COUNT_W-1:0] count_o,
  output logic [NUM_QUEUES-1:0] fix_o,
  output logic [CTX_WORD_W-1:0] fix_word_o,
  output logic                  report_o,
  output logic [     QID_W-1:0] report_queue_o,
  output logic                  upset_o
);

  localparam int unsigned NUM_REGS = 11;

  logic [NUM_REGS-1:0] reg_upset;

  // ===========================================================================
  // Walk
  // ===========================================================================
  // The k-th read after a period write in cycle w falls in w + (k + 1) * P.
  // The timer is loaded with P - 1 and the read is taken when it is 0.
  logic [PERIOD_W-1:0] scrub_period_q;
  logic [PERIOD_W-1:0] scrub_timer_q;
  logic [PERIOD_W-1:0] scrub_timer_d;
  logic [   QID_W-1:0] scrub_queue_q;
  logic [   QID_W-1:0] scrub_queue_d;
  logic                scrub_read;
  logic                timer_en;

  assign scrub_read = (scrub_period_q != '0) && (scrub_timer_q == '0);
  assign timer_en   = period_write_i || (scrub_period_q != '0);

  always_comb begin
    scrub_timer_d = scrub_timer_q - 1'b1;
    scrub_queue_d = scrub_queue_q;
    if (scrub_read) begin
      scrub_timer_d = scrub_period_q - 1'b1;
      scrub_queue_d = (scrub_queue_q == QID_W'(NUM_QUEUES - 1)) ? '0 : scrub_queue_q + 1'b1;
    end
    if (period_write_i) begin
      scrub_timer_d = period_i - 1'b1;
      scrub_queue_d = '0;
    end
  end

  mrn_tmr_reg #(
    .WIDTH(PERIOD_W)
  ) u_scrub_period (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (period_write_i),
    .d_i    (period_i),
    .q_o    (scrub_period_q),
    .upset_o(reg_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH(PERIOD_W)
  ) u_scrub_timer (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (timer_en),
    .d_i    (scrub_timer_d),
    .q_o    (scrub_timer_q),
    .upset_o(reg_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH(QID_W)
  ) u_scrub_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (timer_en),
    .d_i    (scrub_queue_d),
    .q_o    (scrub_queue_q),
    .upset_o(reg_upset[2])
  );

  // ===========================================================================
  // Read stage
  // ===========================================================================
  logic                  scrub_check_q;
  logic [CTX_WORD_W-1:0] scrub_word_q;
  logic [     QID_W-1:0] scrub_check_queue_q;
  logic                  scrub_commit_q;

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_scrub_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (scrub_read),
    .q_o    (scrub_check_q),
    .upset_o(reg_upset[3])
  );

  mrn_tmr_reg #(
    .WIDTH    (CTX_WORD_W),
    .HAS_RESET(1'b0)
  ) u_scrub_word (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (scrub_read),
    .d_i    (active_i[scrub_queue_q]),
    .q_o    (scrub_word_q),
    .upset_o(reg_upset[4])
  );

  mrn_tmr_reg #(
    .WIDTH    (QID_W),
    .HAS_RESET(1'b0)
  ) u_scrub_check_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (scrub_read),
    .d_i    (scrub_queue_q),
    .q_o    (scrub_check_queue_q),
    .upset_o(reg_upset[5])
  );

  // a commit of the queue in the read cycle
  mrn_tmr_reg #(
    .WIDTH    (1),
    .HAS_RESET(1'b0)
  ) u_scrub_commit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (commit_i[scrub_queue_q]),
    .q_o    (scrub_commit_q),
    .upset_o(reg_upset[6])
  );

  // ===========================================================================
  // Check stage
  // ===========================================================================
  logic [CTX_W-1:0] scrub_data;
  logic             error_single;
  logic             error_double;
  logic             scrub_live;
  logic             scrub_flagged;
  logic             scrub_cancel;
  logic             scrub_clean;
  logic             scrub_single;
  logic             scrub_double;
  logic             scrub_report;
  logic             scrub_held_by_flag;
  logic             scrub_held_by_doorbell;

  mrn_csr_secded_dec u_scrub_dec (
    .word_i  (scrub_word_q),
    .data_o  (scrub_data),
    .single_o(error_single),
    .double_o(error_double)
  );

  mrn_csr_secded_enc u_scrub_enc (
    .data_i(scrub_data),
    .word_o(fix_word_o)
  );

  logic [NUM_QUEUES-1:0] scrub_flag_q;
  logic [NUM_QUEUES-1:0] scrub_flag_d;

  // events, also sampled by the cover module
  assign scrub_cancel = scrub_check_q && (scrub_commit_q || commit_i[scrub_check_queue_q]);
  assign scrub_live = scrub_check_q && !scrub_cancel;
  assign scrub_flagged = scrub_flag_q[scrub_check_queue_q];
  assign scrub_clean = scrub_live && !error_single && !error_double;
  assign scrub_single = scrub_live && error_single;
  assign scrub_double = scrub_live && error_double;
  assign scrub_report = scrub_double && !scrub_flagged && !doorbell_log_i;
  assign scrub_held_by_flag = scrub_double && scrub_flagged;
  assign scrub_held_by_doorbell = scrub_double && !scrub_flagged && doorbell_log_i;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_fix
    assign fix_o[q] = scrub_single && (scrub_check_queue_q == QID_W'(unsigned'(q)));
  end

  assign report_o       = scrub_report;
  assign report_queue_o = scrub_check_queue_q;

  // ===========================================================================
  // Report flags
  // ===========================================================================
  // A commit cancels a report of its own queue in the same cycle, so the
  // clear and the set never meet.
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      scrub_flag_d[q] = scrub_flag_q[q] && !commit_i[q];
      if (scrub_report && scrub_check_queue_q == QID_W'(q)) scrub_flag_d[q] = 1'b1;
    end
  end

  mrn_tmr_reg #(
    .WIDTH(NUM_QUEUES)
  ) u_scrub_flag (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (scrub_flag_d),
    .q_o    (scrub_flag_q),
    .upset_o(reg_upset[7])
  );

  // ===========================================================================
  // SCRUB_COUNT
  // ===========================================================================
  // A clear and a count in one cycle leave a count of one, as for ECC_COUNT.
  // The report waits for the doorbell check of the APB write, so it only loads
  // a pending bit, which the report counter adds in the next cycle. The count
  // is read with the pending bit added, so a read in cycle r + 2 sees it. As
  // the counter's load enable, the report was folded into the carry chain of
  // the increment, behind the APB write data.
  logic [COUNT_W-1:0] scrub_corrected_q;
  logic [COUNT_W-1:0] scrub_corrected_next;
  logic               scrub_pending_q;
  logic [COUNT_W-1:0] scrub_reported_q;
  logic [COUNT_W-1:0] scrub_reported_shown;

  assign scrub_corrected_next = (&scrub_corrected_q) ? scrub_corrected_q : scrub_corrected_q + 1'b1;
  assign scrub_reported_shown = (&scrub_reported_q) ? scrub_reported_q :
                                scrub_reported_q + COUNT_W'(scrub_pending_q);

  mrn_tmr_reg #(
    .WIDTH(COUNT_W)
  ) u_scrub_corrected (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (scrub_single || count_clear_i),
    .d_i    (count_clear_i ? COUNT_W'(scrub_single) : scrub_corrected_next),
    .q_o    (scrub_corrected_q),
    .upset_o(reg_upset[8])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_scrub_pending (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (scrub_report),
    .q_o    (scrub_pending_q),
    .upset_o(reg_upset[10])
  );

  mrn_tmr_reg #(
    .WIDTH(COUNT_W)
  ) u_scrub_reported (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (scrub_pending_q || count_clear_i),
    .d_i    (count_clear_i ? '0 : scrub_reported_shown),
    .q_o    (scrub_reported_q),
    .upset_o(reg_upset[9])
  );

  assign period_o = scrub_period_q;
  assign count_o  = {scrub_reported_shown, scrub_corrected_q};
  assign upset_o  = |reg_upset;

  // ===========================================================================
  // Unused
  // ===========================================================================
  // events kept for the cover module
  logic unused_events;
  assign unused_events = ^{scrub_clean, scrub_held_by_flag, scrub_held_by_doorbell};

endmodule
