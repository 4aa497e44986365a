// =============================================================================
// mrn_cpl_chk.sv
// Bound assertions for mrn_cpl
// =============================================================================

module mrn_cpl_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned PTR_W   = $clog2(DEPTH),
  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1)
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic            [IRQ_GROUPS-1:0] irq_o,
  input logic                             irq_err_o,
  input logic            [       PTR_W:0] acc_ptr_q,
  input logic            [       PTR_W:0] dat_ptr_q,
  input logic            [       PTR_W:0] rsp_ptr_q,
  input logic            [       PTR_W:0] done_ptr_q,
  input logic            [       PTR_W:0] burst_acc_q,
  input logic            [       PTR_W:0] burst_req_q,
  input logic            [       PTR_W:0] burst_dat_q,
  input logic            [       PTR_W:0] burst_rsp_q,
  input logic                             accept,
  input logic                             push,
  input logic                             close_full,
  input logic                             rec_valid_q,
  input logic                             run_open_q,
  input logic            [   BURST_W-1:0] run_length_q,
  input logic                             rsp,
  input logic                             rsp_ok,
  input logic            [     QID_W-1:0] rsp_queue,
  input logic            [   BURST_W-1:0] rsp_length,
  input logic            [IRQ_GROUPS-1:0] signal,
  input logic            [IRQ_GROUPS-1:0] pending_q,
  input logic                             err_pending_q,
  input logic                             log_added,
        mrn_cpl_if.dst                    cpl,
        mrn_cq_if.cpl                     cq,
        mrn_wr_if.client                  wr
);

  logic [PTR_W:0] used;
  logic [PTR_W:0] dat_used;
  logic [PTR_W:0] rsp_used;
  logic [PTR_W:0] bursts_held;
  logic [PTR_W:0] bursts_requested;
  logic [PTR_W:0] bursts_sent;

  assign used             = acc_ptr_q - done_ptr_q;
  assign dat_used         = dat_ptr_q - done_ptr_q;
  assign rsp_used         = rsp_ptr_q - done_ptr_q;
  assign bursts_held      = burst_acc_q - burst_rsp_q;
  assign bursts_requested = burst_req_q - burst_rsp_q;
  assign bursts_sent      = burst_dat_q - burst_rsp_q;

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
  ) && $stable(
    cpl.joined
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

  // one to sixteen beats at a 16-byte address, inside one 4 KB page
  a_burst_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr.req_valid |-> wr.req_beats >= 11'd1 && 32'(wr.req_beats) <= MAX_BURST &&
                     wr.req_addr[3:0] == 4'd0 &&
                     (12'(wr.req_addr[11:4]) + 12'(wr.req_beats)) <= 12'd256);

  // ===========================================================================
  // Slots and bursts
  // ===========================================================================
  a_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= (PTR_W + 1)'(DEPTH));

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> used < (PTR_W + 1)'(DEPTH));

  a_ptr_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_used <= dat_used && dat_used <= used);

  // every accepted slot is in a queued burst, in the open run or waiting for
  // the run decision
  logic [PTR_W:0] burst_slots_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) burst_slots_q <= '0;
    else if (push) burst_slots_q <= burst_slots_q + (PTR_W + 1)'(run_length_q + close_full);
  end

  a_run_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    acc_ptr_q - burst_slots_q ==
      (run_open_q ? (PTR_W + 1)'(run_length_q) : '0) + (PTR_W + 1)'(rec_valid_q));

  a_burst_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bursts_sent <= bursts_requested && bursts_requested <= bursts_held &&
    bursts_held <= (PTR_W + 1)'(DEPTH));

  // a response only for a burst whose data has all been sent
  a_rsp_has_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr.rsp_valid |-> bursts_sent != '0 && rsp_length != '0 &&
                     (PTR_W + 1)'(rsp_length) <= dat_ptr_q - rsp_ptr_q);

  a_done_only_after_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cpl.done |-> $past(
    done_ptr_q != rsp_ptr_q
  ));

  a_log_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(cq.log_count) <= ERRLOG_DEPTH && cq.log_valid == (cq.log_count != '0));

  // ===========================================================================
  // Producer indexes
  // ===========================================================================
  // CQ_PROD moves only by a good response of its own queue, by the burst's
  // length.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic [RIDX_W-1:0] prod;
    logic [RIDX_W-1:0] expect_q;
    logic              live_q;
    logic              hit;

    assign prod = cq.cq_prod[q];
    assign hit  = rsp_ok && (rsp_queue == QID_W'(unsigned'(q)));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        expect_q <= '0;
        live_q   <= 1'b0;
      end else begin
        expect_q <= prod + (hit ? RIDX_W'(rsp_length) : '0);
        live_q   <= !cq.ring_clear[q];
      end
    end

    a_prod_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> prod == expect_q);
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  // A pending bit is never lost: a signal always sets it, and only an
  // acknowledge without a signal clears it.
  for (genvar g = 0; g < IRQ_GROUPS; g++) begin : g_group
    a_signal_sets :
    assert property (@(posedge clk_i) disable iff (!rst_ni) signal[g] |=> pending_q[g]);

    a_pending_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q[g] && !cq.irq_clear[g] |=> pending_q[g]);

    a_pending_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pending_q[g] ##1 pending_q[g] |-> $past(
      signal[g]
    ));
  end

  a_err_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_pending_q && !cq.err_irq_clear |=> err_pending_q);

  a_err_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_added |=> err_pending_q);

  a_irq_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
    rst_ni
  ) |-> irq_o == $past(
    pending_q & cq.irq_enable
  ) && irq_err_o == $past(
    err_pending_q && cq.err_irq_enable
  ));

endmodule

bind mrn_cpl mrn_cpl_chk #(.DEPTH(DEPTH)) u_cpl_chk (.*);
