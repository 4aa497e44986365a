// =============================================================================
// mrn_sel_chk.sv
// Assertions on the payload write and the job report
// =============================================================================

module mrn_sel_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     start,
    input logic                     req_valid,
    input logic                     req_ready,
    input logic    [AXI_ADDR_W-1:0] req_addr,
    input logic    [          10:0] req_beats,
    input logic                     dat_valid,
    input logic                     dat_ready,
    input logic    [AXI_STRB_W-1:0] dat_strb,
    input logic                     dat_last,
    input logic                     rsp_valid,
    input logic                     rpt_valid,
    input logic                     rpt_ready,
    input logic    [  JOB_ID_W-1:0] rpt_job_id,
    input status_e                  rpt_status,
    input logic    [  METRIC_W-1:0] rpt_metric,
    input logic    [   CYCLE_W-1:0] rpt_cycles,
    input logic                     bank_we
);

  logic [ 1:0] jobs_q;
  logic [11:0] beats_left_q;
  logic        wr_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      jobs_q       <= '0;
      beats_left_q <= '0;
      wr_open_q    <= 1'b0;
    end else begin
      jobs_q <= jobs_q + 2'(start) - 2'(rpt_valid && rpt_ready);
      if (req_valid && req_ready) begin
        beats_left_q <= {1'b0, req_beats};
        wr_open_q    <= 1'b1;
      end else if (dat_valid && dat_ready) begin
        beats_left_q <= beats_left_q - 1'b1;
      end
      if (rsp_valid) wr_open_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Payload write
  // ===========================================================================
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid && !req_ready |=> req_valid && $stable(
      {req_addr, req_beats}
  ))
  else $error("write request changed while stalled");

  a_req_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid |-> (req_addr[3:0] == '0) && (req_beats != '0))
  else $error("write request unaligned or empty");

  a_dat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_valid && !dat_ready |=> dat_valid && $stable(
      {dat_strb, dat_last}
  ))
  else $error("write data changed while stalled");

  a_dat_in_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_valid |-> wr_open_q && (beats_left_q != '0))
  else $error("write data outside a request");

  a_dat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_valid |-> (dat_last == (beats_left_q == 12'd1)))
  else $error("last flag on the wrong beat");

  a_strb_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_valid |-> ((dat_strb & (dat_strb + 1'b1)) == '0))
  else $error("strobes not contiguous from byte 0");

  // ===========================================================================
  // Report
  // ===========================================================================
  a_rpt_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rpt_valid && !rpt_ready
    |=> rpt_valid && $stable(
      {rpt_job_id, rpt_status, rpt_metric, rpt_cycles}
  ))
  else $error("report changed while stalled");

  a_rpt_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_valid |-> (jobs_q == 2'd1))
  else $error("report without a job");

  a_rpt_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rpt_valid |-> !wr_open_q)
  else $error("report before the write response");

  a_bank_in_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_we |-> (jobs_q == 2'd1))
  else $error("path bit memory written outside a job");

  a_one_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_q <= 2'd1)
  else $error("second job before the report");

endmodule
