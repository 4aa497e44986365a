// =============================================================================
// mrn_ctx_scrub_chk.sv
// Scrubber and upset status assertions for the context proof
// =============================================================================

// The register block's checker states these properties with implications,
// which the proof's front end does not read. Each one is restated here as a
// single clocked expression under the same name, and the two files must be
// changed together.
module mrn_ctx_scrub_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  psel_i,
  input logic                  penable_i,
  input logic                  pwrite_i,
  input logic [APB_ADDR_W-1:0] paddr_i,
  input logic [APB_DATA_W-1:0] pwdata_i,
  input logic                  pready_o,
  input logic [CTX_WORD_W-1:0] active_q [NUM_QUEUES],
  input logic [NUM_QUEUES-1:0] scrub_fix,
  input logic [CTX_WORD_W-1:0] scrub_fix_word,
  input logic                  scrub_report,
  input logic [QID_W-1:0]      scrub_report_queue,
  input logic                  upset_status_q,
  input logic [NUM_QUEUES-1:0] cmd_commit,
  input logic                  sched_upset,
  input logic                  cpl_upset,
  input logic                  err_valid,
  input err_entry_t            err_entry
);

  localparam logic [9:0] SCRUB_PERIOD_WORD = 10'h018;
  localparam logic [9:0] UPSET_STATUS_WORD = 10'h01A;

  logic write_done;
  logic err_doorbell;

  assign write_done   = psel_i && penable_i && pwrite_i && pready_o;
  assign err_doorbell = err_valid && (err_entry.code == ERR_DOORBELL);

  // ===========================================================================
  // Read schedule
  // ===========================================================================
  logic [31:0]      cycle_q;
  logic [15:0]      period_ref_q;
  logic [31:0]      next_read_q;
  logic [QID_W-1:0] read_queue_ref_q;
  logic             read_ref;
  logic             period_write;

  assign period_write = write_done && (paddr_i[11:2] == SCRUB_PERIOD_WORD);
  assign read_ref     = SCRUB_CONTEXT && (period_ref_q != '0) && (cycle_q == next_read_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_q          <= '0;
      period_ref_q     <= '0;
      next_read_q      <= '0;
      read_queue_ref_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (read_ref) begin
        next_read_q      <= next_read_q + 32'(period_ref_q);
        read_queue_ref_q <= (32'(read_queue_ref_q) == NUM_QUEUES - 1) ? '0 : read_queue_ref_q + 1'b1;
      end
      if (period_write) begin
        period_ref_q     <= pwdata_i[15:0];
        next_read_q      <= cycle_q + 32'(pwdata_i[15:0]);
        read_queue_ref_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Check stage
  // ===========================================================================
  logic                  check_ref_q;
  logic [QID_W-1:0]      check_queue_ref_q;
  logic [CTX_WORD_W-1:0] check_word_q;
  logic                  commit_at_read_q;
  logic                  check_cancel;
  logic                  check_live;
  logic [CTX_W-1:0]      ref_data;
  logic                  ref_single;
  logic                  ref_double;
  logic [CTX_W-1:0]      fix_data;
  logic                  fix_single;
  logic                  fix_double;
  logic                  fix_any;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) check_ref_q <= 1'b0;
    else check_ref_q <= read_ref;
  end

  always_ff @(posedge clk_i) begin
    check_queue_ref_q <= read_queue_ref_q;
    check_word_q      <= active_q[read_queue_ref_q];
    commit_at_read_q  <= cmd_commit[read_queue_ref_q];
  end

  mrn_csr_secded_dec u_ref_dec (
    .word_i  (check_word_q),
    .data_o  (ref_data),
    .single_o(ref_single),
    .double_o(ref_double)
  );

  mrn_csr_secded_dec u_fix_dec (
    .word_i  (scrub_fix_word),
    .data_o  (fix_data),
    .single_o(fix_single),
    .double_o(fix_double)
  );

  assign check_cancel = commit_at_read_q || cmd_commit[check_queue_ref_q];
  assign check_live   = check_ref_q && !check_cancel;
  assign fix_any      = |scrub_fix;

  // ===========================================================================
  // Reports
  // ===========================================================================
  logic [NUM_QUEUES-1:0] report_flag_q;
  logic [QID_W-1:0]      report_queue_q;
  logic                  report_due;
  logic                  report_due_q;
  logic                  report_q;

  assign report_due = check_live && ref_double && !report_flag_q[check_queue_ref_q] && !scrub_report;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_flag_q <= '0;
    end else begin
      report_flag_q <= report_flag_q & ~cmd_commit;
      if (scrub_report) report_flag_q[scrub_report_queue] <= 1'b1;
    end
  end

  // Each |=> of the register block's checker becomes a flag of the cycle
  // before, taken only out of reset.
  always_ff @(posedge clk_i) begin
    report_queue_q <= scrub_report_queue;
    if (!rst_ni) begin
      report_due_q <= 1'b0;
      report_q     <= 1'b0;
    end else begin
      report_due_q <= report_due;
      report_q     <= scrub_report;
    end
  end

  // ===========================================================================
  // Upset status
  // ===========================================================================
  logic upset_ack_q;
  logic upset_status_ref_q;
  logic sched_upset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      upset_ack_q        <= 1'b0;
      upset_status_ref_q <= 1'b0;
      sched_upset_q      <= 1'b0;
    end else begin
      upset_ack_q        <= write_done && (paddr_i[11:2] == UPSET_STATUS_WORD) && pwdata_i[0];
      upset_status_ref_q <= cpl_upset || (upset_status_ref_q && !upset_ack_q);
      sched_upset_q      <= sched_upset;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_scrub_fix_read : assert property (@(posedge clk_i)
    !rst_ni || !fix_any || (check_live && (scrub_fix == (NUM_QUEUES'(1) << check_queue_ref_q))));

  a_scrub_fix_single : assert property (@(posedge clk_i)
    !rst_ni || (fix_any == (check_live && ref_single)));

  a_scrub_cancel : assert property (@(posedge clk_i)
    !rst_ni || !(check_ref_q && check_cancel) || (!fix_any && !scrub_report));

  a_scrub_fix_clean : assert property (@(posedge clk_i)
    !rst_ni || !fix_any || (!fix_single && !fix_double && (fix_data == ref_data)));

  a_scrub_report_read : assert property (@(posedge clk_i)
    !rst_ni || !scrub_report ||
      (check_live && ref_double && (scrub_report_queue == check_queue_ref_q)));

  a_scrub_report_once : assert property (@(posedge clk_i)
    !rst_ni || !scrub_report || !report_flag_q[scrub_report_queue]);

  a_scrub_report_held : assert property (@(posedge clk_i) !rst_ni || !report_due_q || err_doorbell);

  a_scrub_entry : assert property (@(posedge clk_i)
    !rst_ni || !report_q ||
      (err_valid && (err_entry.code == ERR_SCRUB) && (err_entry.queue == 4'(report_queue_q)) &&
       (err_entry.info == '0) && (err_entry.addr == '0)));

  a_scrub_stopped : assert property (@(posedge clk_i)
    !rst_ni || !((period_ref_q == '0) && !check_ref_q) || (!fix_any && !scrub_report));

  a_upset_status : assert property (@(posedge clk_i) !rst_ni || (upset_status_q == upset_status_ref_q));

  a_upset_sched : assert property (@(posedge clk_i) !rst_ni || !sched_upset_q || cpl_upset);

  a_upset_one_copy : assert property (@(posedge clk_i)
    !rst_ni || TRIPLE_STATE || (cpl_upset == sched_upset_q));

  // ===========================================================================
  // Reachability
  // ===========================================================================
  c_scrub_read : cover property (@(posedge clk_i) rst_ni && check_live);

  c_scrub_fix : cover property (@(posedge clk_i) rst_ni && fix_any);

  c_scrub_report : cover property (@(posedge clk_i) rst_ni && scrub_report);

endmodule

bind mrn_csr mrn_ctx_scrub_chk u_scrub_chk (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .psel_i            (psel_i),
  .penable_i         (penable_i),
  .pwrite_i          (pwrite_i),
  .paddr_i           (paddr_i),
  .pwdata_i          (pwdata_i),
  .pready_o          (pready_o),
  .active_q          (active_q),
  .scrub_fix         (scrub_fix),
  .scrub_fix_word    (scrub_fix_word),
  .scrub_report      (scrub_report),
  .scrub_report_queue(scrub_report_queue),
  .upset_status_q    (upset_status_q),
  .cmd_commit        (qctl.cmd_commit),
  .sched_upset       (qctl.upset),
  .cpl_upset         (cq.upset),
  .err_valid         (err.valid),
  .err_entry         (err.entry)
);
