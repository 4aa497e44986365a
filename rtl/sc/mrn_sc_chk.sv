// =============================================================================
// mrn_sc_chk.sv
// Assertions on the engine controller and input buffer
// =============================================================================

module mrn_sc_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               op_valid,
    input logic               op_ready_list,
    input logic               op_ready_sel,
    input dop_e               op_kind,
    input logic [STAGE_W-1:0] op_stage,
    input logic [CHUNK_W-1:0] op_chunk,
    input logic               op_last,
    input logic               op_store,
    input logic               dec_valid,
    input logic               tbl_valid,
    input logic               tbl_buf,
    input logic               llr_valid,
    input logic               llr_done,
    input logic               llr_buf,
    input logic               busy,
    input logic               cur_buf,
    input logic               take,
    input logic               offline,
    input logic               rel_valid,
    input logic               rel_buf,
    input logic               rel_recall,
    input logic [        1:0] buf_complete,
    input logic [        1:0] buf_aborting
);

  logic       fire;
  logic       node_open_q;
  logic [1:0] taken_q;
  logic       busy_q;
  logic       cur_buf_q;
  logic       offline_q;
  logic       other_ready_q;
  logic       dropped;

  assign fire = op_valid && op_ready_list && op_ready_sel;

  // A recall while busy gives back a buffer that was never taken.
  assign dropped = rel_valid && rel_recall && busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      node_open_q   <= 1'b0;
      taken_q       <= '0;
      busy_q        <= 1'b0;
      cur_buf_q     <= 1'b0;
      offline_q     <= 1'b0;
      other_ready_q <= 1'b0;
    end else begin
      if (fire && (op_kind == DOP_NODE) && op_last) node_open_q <= 1'b1;
      else if (dec_valid) node_open_q <= 1'b0;
      taken_q       <= taken_q + 2'(take) - 2'(rel_valid && !dropped);
      busy_q        <= busy;
      cur_buf_q     <= cur_buf;
      offline_q     <= offline;
      other_ready_q <= buf_complete[!cur_buf] && buf_aborting[!cur_buf];
    end
  end

  // ===========================================================================
  // Operation stream
  // ===========================================================================
  a_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid && !(op_ready_list && op_ready_sel)
    |=> op_valid && $stable(
      {op_kind, op_stage, op_chunk, op_last, op_store}
  ))
  else $error("engine %0d: operation changed while stalled", ENGINE);

  a_dec_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid |-> node_open_q)
  else $error("engine %0d: decision without a node operation", ENGINE);

  a_no_op_during_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) node_open_q |-> !fire)
  else $error("engine %0d: operation issued before the node result", ENGINE);

  // ===========================================================================
  // Input buffer
  // ===========================================================================
  a_tbl_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_valid && busy |-> (tbl_buf != cur_buf))
  else $error("engine %0d: table write into the running buffer", ENGINE);

  a_llr_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (llr_valid || llr_done) && busy |-> (llr_buf != cur_buf))
  else $error("engine %0d: LLR write into the running buffer", ENGINE);

  // ===========================================================================
  // One release a job taken, recall only while offline or as a drop
  // ===========================================================================
  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_valid |-> (taken_q == 2'd1))
  else $error("engine %0d: release without a job", ENGINE);

  a_release_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_valid |=> !rel_valid)
  else $error("engine %0d: release longer than one cycle", ENGINE);

  a_one_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q <= 2'd1)
  else $error("engine %0d: two jobs taken without a release", ENGINE);

  a_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> (taken_q == 2'd0))
  else $error("engine %0d: job taken before the previous release", ENGINE);

  a_recall_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_recall |-> rel_valid)
  else $error("engine %0d: recall without a release", ENGINE);

  a_recall_offline :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_recall && !busy_q |-> offline_q)
  else $error("engine %0d: job recalled while online", ENGINE);

  a_recall_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_recall && busy_q |-> (rel_buf != cur_buf_q))
  else $error("engine %0d: running decode recalled", ENGINE);

  a_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rel_valid && busy_q && (rel_buf != cur_buf_q) |-> rel_recall && other_ready_q)
  else $error("engine %0d: waiting buffer released but not dropped", ENGINE);

  a_busy_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |-> (taken_q == 2'd1))
  else $error("engine %0d: busy without a job", ENGINE);

endmodule
