// =============================================================================
// mrn_enc_chk.sv
// Assertions on the encoder handshakes
// =============================================================================

module mrn_enc_chk
  import mrn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  rd_req_valid,
    input logic                  rd_req_ready,
    input logic [AXI_ADDR_W-1:0] rd_req_addr,
    input logic [          15:0] rd_req_len,

    input logic                  wr_req_valid,
    input logic                  wr_req_ready,
    input logic [AXI_ADDR_W-1:0] wr_req_addr,
    input logic [          10:0] wr_req_beats,
    input logic                  wr_dat_valid,
    input logic                  wr_dat_ready,
    input logic [AXI_DATA_W-1:0] wr_dat_data,
    input logic [AXI_STRB_W-1:0] wr_dat_strb,
    input logic                  wr_dat_last,

    input logic                   rpt_valid,
    input logic                   rpt_ready,
    input logic    [JOB_ID_W-1:0] rpt_job_id,
    input logic    [ CYCLE_W-1:0] rpt_cycles,
    input status_e                rpt_status,

    input logic       tbl_valid,
    input logic       tbl_ready,
    input logic       tbl_buf_sel,
    input logic [1:0] complete,

    input logic [CYCLE_W-1:0] now
);

  // The formatter splits $stable() calls over lines, so properties are kept
  // as written
  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Requests held until accepted
  // ---------------------------------------------------------------------------
  a_rd_req_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(rd_req_addr) &&
                                               $stable(rd_req_len));

  a_wr_req_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(wr_req_addr) &&
                                               $stable(wr_req_beats));

  a_wr_dat_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && wr_dat_valid && !wr_dat_ready |=> wr_dat_valid && $stable(wr_dat_data) &&
                                               $stable(wr_dat_strb) && $stable(wr_dat_last));

  a_rpt_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && rpt_valid && !rpt_ready |=> rpt_valid && $stable(rpt_job_id) && $stable(rpt_status) &&
                                               $stable(rpt_cycles));

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  a_rd_len: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid |-> (rd_req_len != 0) && (rd_req_len <= 16'd127));

  a_wr_beats: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid |-> (wr_req_beats != 0) && (wr_req_beats <= 11'd64) && (wr_req_addr[3:0] == 4'h0));

  a_strb_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_dat_valid && !wr_dat_last |-> (wr_dat_strb == '1));

  a_strb_prefix: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_dat_valid |-> (wr_dat_strb != '0) && ((wr_dat_strb & (wr_dat_strb + 1'b1)) == '0));

  a_tbl_complete: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_valid && tbl_ready |-> !complete[tbl_buf_sel]);

  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({rd_req_valid, wr_req_valid, wr_dat_valid, rpt_valid, tbl_ready}));

  // ---------------------------------------------------------------------------
  // Report cycle counter
  // ---------------------------------------------------------------------------
  a_now_step: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni |=> (now == $past(now) + 1'b1));
  // verilog_format: on

endmodule
