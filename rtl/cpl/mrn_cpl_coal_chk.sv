// =============================================================================
// mrn_cpl_coal_chk.sv
// Bound assertions for mrn_cpl_coal
// =============================================================================

module mrn_cpl_coal_chk #(
  parameter  int unsigned BURST_W = 5,
  localparam int unsigned COUNT_W = 8,
  localparam int unsigned TIMER_W = 16
) (
  input logic               clk_i,
  input logic               rst_ni,
  input logic               count_valid_i,
  input logic [BURST_W-1:0] count_i,
  input logic               signal_o,
  input logic [COUNT_W-1:0] unsignalled_q,
  input logic [TIMER_W-1:0] timer_q,
  input logic               running_q
);

  a_count_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_valid_i |-> count_i != '0);

  // a signal always covers at least one record
  a_signal_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    signal_o |-> count_valid_i || unsignalled_q != '0);

  // a running timer has a record behind it and counts down to its expiry
  a_timer_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> unsignalled_q != '0);

  a_timer_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) running_q |-> timer_q != '0);

  a_timer_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_q && !signal_o |=> running_q && timer_q == $past(
    timer_q
  ) - 1'b1);

  // records are held until a signal
  a_count_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !signal_o |=> unsignalled_q == $past(
    unsignalled_q
  ) + (COUNT_W)'($past(
    count_valid_i
  ) ? $past(
    count_i
  ) : '0));

  a_cleared_by_signal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    signal_o |=> unsignalled_q == '0 && !running_q);

endmodule

bind mrn_cpl_coal mrn_cpl_coal_chk #(.BURST_W(BURST_W)) u_coal_chk (.*);
