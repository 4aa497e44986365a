// =============================================================================
// mrn_cpl_chk.sv
// Bound assertions for mrn_cpl
// =============================================================================

module mrn_cpl_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = $clog2(DEPTH)
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic            [IRQ_GROUPS-1:0] irq_o,
  input logic                             irq_err_o,
  input logic            [       PTR_W:0] acc_ptr_q,
  input logic            [       PTR_W:0] req_ptr_q,
  input logic            [       PTR_W:0] dat_ptr_q,
  input logic            [       PTR_W:0] rsp_ptr_q,
  input logic                             accept,
  input logic                             rsp,
  input logic                             rsp_ok,
  input logic            [     QID_W-1:0] rsp_queue,
        mrn_cpl_if.dst                    cpl,
        mrn_cq_if.cpl                     cq,
        mrn_wr_if.client                  wr
);

  logic [  PTR_W:0] used;
  logic [QID_W-1:0] acc_queue;

  logic [  PTR_W:0] req_used;
  logic [  PTR_W:0] dat_used;

  assign used      = acc_ptr_q - rsp_ptr_q;
  assign req_used  = req_ptr_q - rsp_ptr_q;
  assign dat_used  = dat_ptr_q - rsp_ptr_q;
  assign acc_queue = cpl.rec.queue[QID_W-1:0];

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !cpl.ready && !wr.req_valid && !wr.dat_valid && irq_o == '0 && !irq_err_o);

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_cpl_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cpl.valid && !cpl.ready |=>
      cpl.valid && $stable(
    cpl.rec
  ) && $stable(
    cpl.job_id
  ) && $stable(
    cpl.irq_group
  ));

  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr.req_valid && !wr.req_ready |=>
      wr.req_valid && $stable(
    wr.req_addr
  ) && $stable(
    wr.req_beats
  ));

  a_dat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr.dat_valid && !wr.dat_ready |=>
      wr.dat_valid && $stable(
    wr.dat_data
  ) && $stable(
    wr.dat_strb
  ) && $stable(
    wr.dat_last
  ));

  a_one_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr.req_valid |-> wr.req_beats == 11'd1 && wr.req_addr[3:0] == 4'd0);

  a_done_after_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp |=> cpl.done);

  a_done_only_after_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl.done |-> $past(rsp));

  // ===========================================================================
  // Record slots
  // ===========================================================================
  a_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= (PTR_W + 1)'(DEPTH));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> used < (PTR_W + 1)'(DEPTH));

  a_rsp_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr.rsp_valid |-> rsp_ptr_q != dat_ptr_q);

  a_ptr_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dat_used <= req_used && req_used <= used);

  a_log_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(cq.log_count) <= ERRLOG_DEPTH && cq.log_valid == (cq.log_count != '0));

  // ===========================================================================
  // One record in flight per queue
  // ===========================================================================
  logic [NUM_QUEUES-1:0] in_flight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        if (accept && acc_queue == QID_W'(q)) in_flight_q[q] <= 1'b1;
        else if (rsp && rsp_queue == QID_W'(unsigned'(q))) in_flight_q[q] <= 1'b0;
      end
    end
  end

  a_one_per_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !in_flight_q[acc_queue]);

  // CQ_PROD moves only by one good response of its own queue
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [RIDX_W-1:0] prod;
    logic [RIDX_W-1:0] expect_q;
    logic              live_q;

    assign prod = cq.cq_prod[q];

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        expect_q <= '0;
        live_q   <= 1'b0;
      end else begin
        expect_q <= prod + RIDX_W'(rsp_ok && (rsp_queue == QID_W'(unsigned'(q))));
        live_q   <= !cq.ring_clear[q];
      end
    end

    a_prod_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> prod == expect_q);
  end

endmodule

bind mrn_cpl mrn_cpl_chk #(.DEPTH(DEPTH)) u_cpl_chk (.*);
