// =============================================================================
// mrn_enc.sv
// Shared polar encoder with three overlapped stages
// =============================================================================

module mrn_enc
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mrn_code_if.dst  job,
    mrn_tbl_if.dst   tbl,
    mrn_rd_if.client rd,
    mrn_wr_if.client wr,
    mrn_rpt_if.src   rpt,
    mrn_ctl_if.dst   ctl
);

  localparam int unsigned JOB_DEPTH = 2;
  localparam int unsigned JOB_W = $bits(job_t) + $bits(code_t);

  logic  [CYCLE_W-1:0] now_q;

  logic                fifo_valid;
  logic                fifo_ready;
  logic  [  JOB_W-1:0] fifo_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [        1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t                fifo_job;
  code_t               fifo_code;

  logic                tbl_ready;
  logic  [  MAX_N-1:0] tbl_frozen;
  logic  [  MAX_N-1:0] tbl_pc;
  logic  [        7:0] ilv_index    [4];
  logic  [        7:0] ilv_data     [4];
  logic                tbl_buf;
  logic                tbl_release;

  logic                a_valid;
  logic                a_ready;
  job_t                a_job;
  code_t               a_code;
  logic                a_err;
  logic  [CYCLE_W-1:0] a_start;
  logic  [  MAX_N-1:0] a_u;

  logic                b_valid;
  logic                b_ready;
  job_t                b_job;
  code_t               b_code;
  logic                b_err;
  logic  [CYCLE_W-1:0] b_start;
  logic  [  MAX_N-1:0] b_x;

  // Abort is not acted on yet, every job runs to its report
  /* verilator lint_off UNUSEDSIGNAL */
  logic                abort_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign abort_unused = |ctl.abort_q;

  // ---------------------------------------------------------------------------
  // Cycle counter for the report
  // ---------------------------------------------------------------------------
  // The counter is split in two halves, and the carry into the high half is
  // registered one cycle ahead of the wrap of the low half, to keep a 32-bit
  // increment out of the cycle.
  localparam int unsigned NOW_HALF_W = CYCLE_W / 2;

  logic [NOW_HALF_W-1:0] now_low_q;
  logic [NOW_HALF_W-1:0] now_high_q;
  logic                  now_wrap_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_low_q  <= '0;
      now_high_q <= '0;
      now_wrap_q <= 1'b0;
    end else begin
      now_low_q  <= now_low_q + 1'b1;
      now_high_q <= now_high_q + NOW_HALF_W'(now_wrap_q);
      now_wrap_q <= (now_low_q == {{(NOW_HALF_W - 1) {1'b1}}, 1'b0});
    end
  end

  assign now_q = {now_high_q, now_low_q};

  // ---------------------------------------------------------------------------
  // Job FIFO
  // ---------------------------------------------------------------------------
  mrn_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job.valid),
      .in_ready_o (job.ready),
      .in_data_i  ({job.job, job.code}),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_ready),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  assign {fifo_job, fifo_code} = fifo_data;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  mrn_enc_tbl u_tbl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tbl        (tbl),
      .use_buf_i  (tbl_buf),
      .release_i  (tbl_release),
      .ready_o    (tbl_ready),
      .frozen_o   (tbl_frozen),
      .pc_o       (tbl_pc),
      .ilv_index_i(ilv_index),
      .ilv_data_o (ilv_data)
  );

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  mrn_enc_in u_in (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .now_i        (now_q),
      .job_valid_i  (fifo_valid),
      .job_ready_o  (fifo_ready),
      .job_i        (fifo_job),
      .code_i       (fifo_code),
      .rd           (rd),
      .tbl_ready_i  (tbl_ready),
      .frozen_i     (tbl_frozen),
      .pc_i         (tbl_pc),
      .ilv_index_o  (ilv_index),
      .ilv_data_i   (ilv_data),
      .tbl_buf_o    (tbl_buf),
      .tbl_release_o(tbl_release),
      .out_valid_o  (a_valid),
      .out_ready_i  (a_ready),
      .out_job_o    (a_job),
      .out_code_o   (a_code),
      .out_err_o    (a_err),
      .out_start_o  (a_start),
      .out_u_o      (a_u)
  );

  mrn_enc_xform u_xform (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (a_valid),
      .in_ready_o (a_ready),
      .in_job_i   (a_job),
      .in_code_i  (a_code),
      .in_err_i   (a_err),
      .in_start_i (a_start),
      .in_u_i     (a_u),
      .out_valid_o(b_valid),
      .out_ready_i(b_ready),
      .out_job_o  (b_job),
      .out_code_o (b_code),
      .out_err_o  (b_err),
      .out_start_o(b_start),
      .out_x_o    (b_x)
  );

  mrn_enc_out u_out (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .now_i     (now_q),
      .in_valid_i(b_valid),
      .in_ready_o(b_ready),
      .in_job_i  (b_job),
      .in_code_i (b_code),
      .in_err_i  (b_err),
      .in_start_i(b_start),
      .in_x_i    (b_x),
      .wr        (wr),
      .rpt       (rpt)
  );

endmodule
