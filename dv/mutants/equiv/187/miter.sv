// =============================================================================
// miter.sv
// mrn_csr_scrub against its mutated copy
// =============================================================================

module miter
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  localparam int unsigned PERIOD_W = 16,
  localparam int unsigned COUNT_W  = 16
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  period_write_i,
  input logic [  PERIOD_W-1:0] period_i,
  input logic                  count_clear_i,
  input logic [CTX_WORD_W-1:0] active_i       [NUM_QUEUES],
  input logic [NUM_QUEUES-1:0] commit_i,
  input logic                  doorbell_log_i
);

  // ===========================================================================
  // Both copies
  // ===========================================================================
  logic [  PERIOD_W-1:0] period       [2];
  logic [ 2*COUNT_W-1:0] count        [2];
  logic [NUM_QUEUES-1:0] fix          [2];
  logic [CTX_WORD_W-1:0] fix_word     [2];
  logic                  report       [2];
  logic [     QID_W-1:0] report_queue [2];
  logic                  upset        [2];

  mrn_csr_scrub u_gold (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .period_write_i(period_write_i),
    .period_i      (period_i),
    .count_clear_i (count_clear_i),
    .active_i      (active_i),
    .commit_i      (commit_i),
    .doorbell_log_i(doorbell_log_i),
    .period_o      (period[0]),
    .count_o       (count[0]),
    .fix_o         (fix[0]),
    .fix_word_o    (fix_word[0]),
    .report_o      (report[0]),
    .report_queue_o(report_queue[0]),
    .upset_o       (upset[0])
  );

  mrn_csr_scrub_mut u_mut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .period_write_i(period_write_i),
    .period_i      (period_i),
    .count_clear_i (count_clear_i),
    .active_i      (active_i),
    .commit_i      (commit_i),
    .doorbell_log_i(doorbell_log_i),
    .period_o      (period[1]),
    .count_o       (count[1]),
    .fix_o         (fix[1]),
    .fix_word_o    (fix_word[1]),
    .report_o      (report[1]),
    .report_queue_o(report_queue[1]),
    .upset_o       (upset[1])
  );

  // ===========================================================================
  // Start from reset
  // ===========================================================================
  // Later resets are free, so the word register of the copy without a reset
  // may keep a value across one.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // ===========================================================================
  // Every output equal
  // ===========================================================================
  // The register block loads fix_word_o only into the active word of a queue
  // whose fix_o bit is set, so the word is compared in those cycles.
  always_comb begin
    if (!init_q) begin
      assert (period[0] == period[1]);
      assert (count[0] == count[1]);
      assert (fix[0] == fix[1]);
      assert ((fix[0] == '0) || (fix_word[0] == fix_word[1]));
      assert (report[0] == report[1]);
      assert (report_queue[0] == report_queue[1]);
      assert (upset[0] == upset[1]);
    end
  end

  // ===========================================================================
  // Register correspondence
  // ===========================================================================
  // Every register is equal in both copies, except the word under check,
  // which may differ after a reset until the next scrub read loads both.
  always_comb begin
    if (!init_q) begin
      assert (u_gold.scrub_period_q == u_mut.scrub_period_q);
      assert (u_gold.scrub_timer_q == u_mut.scrub_timer_q);
      assert (u_gold.scrub_queue_q == u_mut.scrub_queue_q);
      assert (u_gold.scrub_check_q == u_mut.scrub_check_q);
      assert (u_gold.scrub_check_queue_q == u_mut.scrub_check_queue_q);
      assert (u_gold.scrub_commit_q == u_mut.scrub_commit_q);
      assert (u_gold.scrub_flag_q == u_mut.scrub_flag_q);
      assert (u_gold.scrub_corrected_q == u_mut.scrub_corrected_q);
      assert (u_gold.scrub_pending_q == u_mut.scrub_pending_q);
      assert (u_gold.scrub_reported_q == u_mut.scrub_reported_q);
      assert (!u_gold.scrub_check_q || (u_gold.scrub_word_q == u_mut.scrub_word_q));
    end
  end

endmodule
