// =============================================================================
// mrn_cons_chk.sv
// Assertions on the construction unit handshakes
// =============================================================================

module mrn_cons_chk
  import mrn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic job_valid,
    input logic job_ready,
    input job_t job_job,

    input logic  enc_valid,
    input logic  enc_ready,
    input job_t  enc_job,
    input code_t enc_code,

    input logic  rrec_valid,
    input logic  rrec_ready,
    input job_t  rrec_job,
    input code_t rrec_code,

    input logic                       tbl_valid,
    input logic                       tbl_ready,
    input logic                       tbl_enc,
    input tbl_kind_e                  tbl_kind,
    input logic      [TBL_ADDR_W-1:0] tbl_addr,
    input logic      [TBL_DATA_W-1:0] tbl_data,
    input logic                       tbl_buf_sel,

    input logic              rel_start,
    input logic              rel_done,
    input logic [KLEN_W-1:0] pf_limit
);

  // reliability stream running
  logic rel_run_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) rel_run_q <= 1'b0;
    else if (rel_start) rel_run_q <= 1'b1;
    else if (rel_done) rel_run_q <= 1'b0;
  end

  // The formatter splits $stable() calls over lines, so properties are kept
  // as written
  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Valid held and payload stable until ready
  // ---------------------------------------------------------------------------
  a_job_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && job_valid && !job_ready |=> job_valid && $stable(job_job));

  a_enc_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && enc_valid && !enc_ready |=> enc_valid && $stable(enc_job) && $stable(enc_code));

  a_rrec_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && rrec_valid && !rrec_ready |=> rrec_valid && $stable(rrec_job) && $stable(rrec_code));

  a_tbl_hold: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && tbl_valid && !tbl_ready |=> tbl_valid && $stable(tbl_kind) && $stable(tbl_addr) &&
                                $stable(tbl_data) && $stable(tbl_buf_sel) && $stable(tbl_enc));

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  a_one_fwd: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(enc_valid && rrec_valid));

  a_good_only_rrec: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rrec_valid |-> !rrec_code.bad);

  a_no_bad_enc_tbl: assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_valid && tbl_enc |-> !enc_code.bad);

  a_prefix_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_run_q |-> $stable(pf_limit));

  a_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({job_ready, enc_valid, rrec_valid, tbl_valid}));
  // verilog_format: on

endmodule
