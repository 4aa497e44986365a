// =============================================================================
// mrn_cpl_stat_chk.sv
// Bound assertions for mrn_cpl_stat
// =============================================================================

module mrn_cpl_stat_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned BURST_W  = 5,
  localparam int unsigned STATUSES = 5,
  localparam int unsigned CNT_W    = 32,
  localparam int unsigned BUSY_W   = 48
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   cpl_valid_i,
  input logic [      QID_W-1:0] cpl_queue_i,
  input logic [    BURST_W-1:0] cpl_count_i [   STATUSES],
  input logic [NUM_ENGINES-1:0] eng_report_i,
  input logic [    CYCLE_W-1:0] eng_cycles_i[NUM_ENGINES],
  input logic [            3:0] clear_i,
  input logic [            2:0] axi_event,
  input logic                   upset_i,
  input logic [      CNT_W-1:0] cpl_bank_q  [ NUM_QUEUES][STATUSES],
  input logic [     BUSY_W-1:0] busy_q      [NUM_ENGINES],
  input logic [      CNT_W-1:0] axi_q       [          3],
  input logic [      CNT_W-1:0] upset_q
);

  // Expected values are registered here rather than taken with $past, and are
  // checked from the second cycle after reset.
  logic live_q;

  always_ff @(posedge clk_i) live_q <= rst_ni;

  // Every counter takes exactly its events: it keeps its value, or steps by
  // the event count from its old value or from 0 after a clear, and stops
  // only at its maximum.
  function automatic logic [CNT_W:0] expected(logic [CNT_W-1:0] old, logic clear,
                                              logic [BURST_W-1:0] step);
    logic [CNT_W:0] sum;
    sum = (clear ? '0 : {1'b0, old}) + (CNT_W + 1)'(step);
    return sum[CNT_W] ? {1'b0, {CNT_W{1'b1}}} : sum;
  endfunction

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    for (genvar s = 0; s < STATUSES; s++) begin : g_status
      logic [BURST_W-1:0] step;
      logic [  CNT_W-1:0] value;
      logic [    CNT_W:0] next;

      assign step  = (cpl_valid_i && cpl_queue_i == QID_W'(unsigned'(q))) ? cpl_count_i[s] : '0;
      assign value = cpl_bank_q[q][s];
      assign next  = expected(value, clear_i[0], step);

      logic [CNT_W:0] next_q;

      always_ff @(posedge clk_i) next_q <= next;

      a_cpl_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> {1'b0, value} == next_q);
    end
  end

  // A reference count per engine takes the registered report, or 0 on a
  // clear, and a read of the counter must give it one cycle later.
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    logic [BUSY_W-1:0] step_q;
    logic [  BUSY_W:0] sum;
    logic [BUSY_W-1:0] ref_q;
    logic [BUSY_W-1:0] ref_prev_q;

    assign sum = {1'b0, ref_q} + {1'b0, step_q};

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        step_q     <= '0;
        ref_q      <= '0;
        ref_prev_q <= '0;
      end else begin
        step_q     <= eng_report_i[e] ? BUSY_W'(eng_cycles_i[e]) : '0;
        ref_q      <= clear_i[1] ? '0 : (sum[BUSY_W] ? '1 : sum[BUSY_W-1:0]);
        ref_prev_q <= ref_q;
      end
    end

    a_busy_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> busy_q[e] == ref_prev_q);
  end

  for (genvar c = 0; c < 3; c++) begin : g_axi
    logic [CNT_W-1:0] value;
    logic [  CNT_W:0] next;

    assign value = axi_q[c];
    assign next  = expected(value, clear_i[2], BURST_W'(axi_event[c]));

    logic [CNT_W:0] next_q;

    always_ff @(posedge clk_i) next_q <= next;

    a_axi_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> {1'b0, value} == next_q);
  end

  logic [CNT_W:0] upset_next;
  logic [CNT_W:0] upset_next_q;

  assign upset_next = expected(upset_q, clear_i[3], BURST_W'(upset_i));

  always_ff @(posedge clk_i) upset_next_q <= upset_next;

  a_upset_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> {1'b0, upset_q} == upset_next_q);

endmodule

bind mrn_cpl_stat mrn_cpl_stat_chk #(.BURST_W(BURST_W)) u_stat_chk (.*);
