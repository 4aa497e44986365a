// =============================================================================
// mrn_csr_chk.sv
// Bound assertions for mrn_csr
// =============================================================================

module mrn_csr_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            psel_i,
  input logic                            penable_i,
  input logic                            pwrite_i,
  input logic           [APB_ADDR_W-1:0] paddr_i,
  input logic           [APB_DATA_W-1:0] pwdata_i,
  input logic                            pready_o,
  input logic                            pslverr_o,
  input logic           [     GEN_W-1:0] gen_q             [NUM_QUEUES],
  input logic           [           2:0] ring_log2_q       [NUM_QUEUES],
  input logic           [    RIDX_W-1:0] sq_prod_q         [NUM_QUEUES],
  input logic           [    RIDX_W-1:0] cq_cons_q         [NUM_QUEUES],
  input logic           [CTX_WORD_W-1:0] active_q          [NUM_QUEUES],
  input logic           [NUM_QUEUES-1:0] scrub_fix,
  input logic           [CTX_WORD_W-1:0] scrub_fix_word,
  input logic                            scrub_report,
  input logic           [     QID_W-1:0] scrub_report_queue,
  input logic                            upset_status_q,
        mrn_qctl_if.csr                  qctl,
        mrn_cq_if.csr                    cq,
        mrn_comb_if.csr                  comb,
        mrn_err_if.src                   err
);

  // ===========================================================================
  // APB
  // ===========================================================================
  // The access phases are checked in mrn_csr_apb_chk.
  a_slverr_on_write :
  assert property (@(posedge clk_i) pslverr_o |-> psel_i && penable_i && pwrite_i && pready_o);

  a_apb_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    psel_i && penable_i && !pready_o |=>
      psel_i && penable_i && $stable(
    paddr_i
  ) && $stable(
    pwrite_i
  ) && $stable(
    pwdata_i
  ));

  // Scrubber entries may follow each other at a period of 1, doorbell
  // entries may not.
  logic err_doorbell;

  assign err_doorbell = err.valid && err.entry.code == ERR_DOORBELL;

  a_err_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) err_doorbell |=> !err_doorbell);

  a_inv_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comb.inv_valid |=> !comb.inv_valid);

  // ===========================================================================
  // Acknowledges and statistics clears
  // ===========================================================================
  // Each clear equals the data of the IRQ_STATUS or STAT_CLEAR write that
  // completed in the cycle before, and is 0 otherwise, from the first cycle
  // after reset.
  localparam logic [9:0] IRQ_STATUS_WORD = 10'h008;
  localparam logic [APB_ADDR_W-1:0] STAT_CLEAR_ADDR = APB_ADDR_W'(12'hC80);
  localparam int unsigned ERR_IRQ_BIT = 16;

  logic                  write_done;
  logic [IRQ_GROUPS-1:0] irq_clear_expect_q;
  logic                  err_irq_clear_expect_q;
  logic [           3:0] stat_clear_expect_q;

  assign write_done = psel_i && penable_i && pwrite_i && pready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_clear_expect_q     <= '0;
      err_irq_clear_expect_q <= 1'b0;
      stat_clear_expect_q    <= '0;
    end else begin
      irq_clear_expect_q     <= '0;
      err_irq_clear_expect_q <= 1'b0;
      stat_clear_expect_q    <= '0;
      if (write_done && paddr_i[11:2] == IRQ_STATUS_WORD) begin
        irq_clear_expect_q     <= pwdata_i[IRQ_GROUPS-1:0];
        err_irq_clear_expect_q <= pwdata_i[ERR_IRQ_BIT];
      end
      if (write_done && paddr_i == STAT_CLEAR_ADDR) stat_clear_expect_q <= pwdata_i[3:0];
    end
  end

  a_irq_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq.irq_clear == irq_clear_expect_q);

  a_err_irq_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq.err_irq_clear == err_irq_clear_expect_q);

  a_stat_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq.stat_clear == stat_clear_expect_q);

  // ===========================================================================
  // Capture
  // ===========================================================================
  // Two cycles after a capture, the port must show the GEN held in the
  // capture cycle, plus one for a commit of its queue that takes effect in
  // that cycle.
  logic             cap_q      [2];
  logic [GEN_W-1:0] cap_gen_q  [2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cap_q[0] <= 1'b0;
      cap_q[1] <= 1'b0;
    end else begin
      cap_q[0] <= qctl.cap_valid;
      cap_q[1] <= cap_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    cap_gen_q[0] <= gen_q[qctl.cap_queue] + GEN_W'(qctl.cmd_commit[qctl.cap_queue]);
    cap_gen_q[1] <= cap_gen_q[0];
  end

  a_cap_gen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_q[1] |-> qctl.cap_gen == cap_gen_q[1]);

  // ===========================================================================
  // Per queue
  // ===========================================================================
  function automatic logic [RIDX_W:0] entries(logic [2:0] log2);
    return (log2 == 3'd0 || log2 == 3'd7) ? '0 : (RIDX_W + 1)'(1) << log2;
  endfunction

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic              commit_here;
    logic [ GEN_W-1:0] gen;
    logic [RIDX_W-1:0] cq_done;
    logic [RIDX_W-1:0] fetched;
    logic [RIDX_W-1:0] submitted;
    logic [RIDX_W-1:0] prod;

    assign commit_here = qctl.cmd_commit[q];
    assign gen         = gen_q[q];
    assign cq_done     = cq.cq_prod[q] - cq_cons_q[q];
    assign fetched     = qctl.sq_cons[q] - cq_cons_q[q];
    assign submitted   = sq_prod_q[q] - cq_cons_q[q];
    assign prod        = sq_prod_q[q];

    // GEN moves by one at the end of the cycle of a commit pulse and never
    // otherwise
    logic [GEN_W-1:0] gen_expect_q;
    logic             gen_live_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        gen_expect_q <= '0;
        gen_live_q   <= 1'b0;
      end else begin
        gen_expect_q <= gen + GEN_W'(commit_here);
        gen_live_q   <= 1'b1;
      end
    end

    a_gen_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gen_live_q |-> gen == gen_expect_q);

    // a doorbell of an aborting queue is refused
    logic [RIDX_W-1:0] prod_q;
    logic              aborting_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        prod_q     <= '0;
        aborting_q <= 1'b0;
      end else begin
        prod_q     <= prod;
        aborting_q <= qctl.q_aborting[q];
      end
    end

    a_db_aborting :
    assert property (@(posedge clk_i) disable iff (!rst_ni) aborting_q |-> prod == prod_q);

    // CQ_CONS <= CQ_PROD <= SQ_CONS <= SQ_PROD within one ring
    a_ring_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cq_done <= fetched && fetched <= submitted && {1'b0, submitted} <= entries(
      ring_log2_q[q]
    ));

    a_cmd_pulse :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (qctl.cmd_pause[q] || qctl.cmd_resume[q] || qctl.cmd_abort[q]) |=>
        !(qctl.cmd_pause[q] || qctl.cmd_resume[q] || qctl.cmd_abort[q]));
  end

  // ===========================================================================
  // Scrubber
  // ===========================================================================
  // The read schedule is rebuilt here from the SCRUB_PERIOD writes alone. The
  // k-th read after a write in cycle w falls in cycle w + (k + 1) * P.
  localparam logic [9:0] SCRUB_PERIOD_WORD = 10'h018;
  localparam logic [9:0] UPSET_STATUS_WORD = 10'h01A;

  logic [     31:0] cycle_q;
  logic [     15:0] period_ref_q;
  logic [     31:0] next_read_q;
  logic [QID_W-1:0] read_queue_ref_q;
  logic             read_ref;
  logic             period_write;

  assign period_write = write_done && paddr_i[11:2] == SCRUB_PERIOD_WORD;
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

  // check stage of the modelled read
  logic                  check_ref_q;
  logic [     QID_W-1:0] check_queue_ref_q;
  logic [CTX_WORD_W-1:0] check_word_q;
  logic                  commit_at_read_q;
  logic                  check_cancel;
  logic                  check_live;
  logic [     CTX_W-1:0] ref_data;
  logic                  ref_single;
  logic                  ref_double;
  logic [     CTX_W-1:0] fix_data;
  logic                  fix_single;
  logic                  fix_double;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) check_ref_q <= 1'b0;
    else check_ref_q <= read_ref;
  end

  always_ff @(posedge clk_i) begin
    check_queue_ref_q <= read_queue_ref_q;
    check_word_q      <= active_q[read_queue_ref_q];
    commit_at_read_q  <= qctl.cmd_commit[read_queue_ref_q];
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

  assign check_cancel = commit_at_read_q || qctl.cmd_commit[check_queue_ref_q];
  assign check_live   = check_ref_q && !check_cancel;

  // one report per fault, until the next commit of the word
  logic [NUM_QUEUES-1:0] report_flag_q;
  logic [     QID_W-1:0] report_queue_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      report_flag_q <= '0;
    end else begin
      report_flag_q <= report_flag_q & ~qctl.cmd_commit;
      if (scrub_report) report_flag_q[scrub_report_queue] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) report_queue_q <= scrub_report_queue;

  a_scrub_fix_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|scrub_fix) |-> check_live && scrub_fix == (NUM_QUEUES'(1) << check_queue_ref_q));

  a_scrub_fix_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|scrub_fix) == (check_live && ref_single));

  a_scrub_cancel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_ref_q && check_cancel |-> !(|scrub_fix) && !scrub_report);

  a_scrub_fix_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (|scrub_fix) |-> !fix_single && !fix_double && fix_data == ref_data);

  a_scrub_report_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_report |-> check_live && ref_double && scrub_report_queue == check_queue_ref_q);

  a_scrub_report_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_report |-> !report_flag_q[scrub_report_queue]);

  // a report is held back only by the flag or by a doorbell entry
  a_scrub_report_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check_live && ref_double && !report_flag_q[check_queue_ref_q] && !scrub_report |=>
      err_doorbell);

  a_scrub_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_report |=> err.valid && err.entry.code == ERR_SCRUB &&
      err.entry.queue == 4'(report_queue_q) && err.entry.info == '0 && err.entry.addr == '0);

  a_scrub_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    period_ref_q == '0 && !check_ref_q |-> !(|scrub_fix) && !scrub_report);

  // ===========================================================================
  // Upset status
  // ===========================================================================
  // UPSET_STATUS follows cq.upset, and an acknowledge clears it a cycle after
  // its write unless cq.upset sets it in that cycle.
  logic upset_ack_q;
  logic upset_status_ref_q;
  logic sched_upset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      upset_ack_q        <= 1'b0;
      upset_status_ref_q <= 1'b0;
      sched_upset_q      <= 1'b0;
    end else begin
      upset_ack_q        <= write_done && paddr_i[11:2] == UPSET_STATUS_WORD && pwdata_i[0];
      upset_status_ref_q <= cq.upset || (upset_status_ref_q && !upset_ack_q);
      sched_upset_q      <= qctl.upset;
    end
  end

  a_upset_status :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upset_status_q == upset_status_ref_q);

  a_upset_sched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_upset_q |-> cq.upset);

  // one copy, so only the scheduler can report an upset
  if (!TRIPLE_STATE) begin : g_one_copy
    a_upset_one_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cq.upset == sched_upset_q);
  end

endmodule

bind mrn_csr mrn_csr_chk u_csr_chk (.*);
