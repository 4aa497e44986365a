// =============================================================================
// mrn_cpl_coal.sv
// Interrupt coalescing for one group
// =============================================================================

module mrn_cpl_coal #(
  parameter  int unsigned BURST_W = 5,
  localparam int unsigned COUNT_W = 8,
  localparam int unsigned TIMER_W = 16
) (
  input logic clk_i,
  input logic rst_ni,

  input logic               count_valid_i,
  input logic [BURST_W-1:0] count_i,
  input logic [COUNT_W-1:0] threshold_i,
  input logic [TIMER_W-1:0] timer_i,

  output logic signal_o
);

  logic [COUNT_W-1:0] unsignalled_q;
  logic [TIMER_W-1:0] timer_q;
  logic               running_q;

  logic [  COUNT_W:0] threshold;
  logic [  COUNT_W:0] sum;
  logic               reach;
  logic               expire;
  logic               start;

  // ===========================================================================
  // Threshold and timer
  // ===========================================================================
  assign threshold = (threshold_i == '0) ? (COUNT_W + 1)'(1) : {1'b0, threshold_i};
  assign sum       = {1'b0, unsignalled_q} + (COUNT_W + 1)'(count_i);
  assign reach     = count_valid_i && (sum >= threshold);
  assign expire    = running_q && (timer_q == TIMER_W'(1));
  assign signal_o  = reach || expire;

  // The timer only starts from an empty count, so a running timer always has
  // at least one record behind it.
  assign start     = count_valid_i && !signal_o && (unsignalled_q == '0) && (timer_i != '0);

  // ===========================================================================
  // State
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unsignalled_q <= '0;
      timer_q       <= '0;
      running_q     <= 1'b0;
    end else if (signal_o) begin
      unsignalled_q <= '0;
      running_q     <= 1'b0;
    end else begin
      if (count_valid_i) unsignalled_q <= sum[COUNT_W-1:0];

      if (start) begin
        timer_q   <= timer_i;
        running_q <= 1'b1;
      end else if (running_q) begin
        timer_q <= timer_q - 1'b1;
      end
    end
  end

endmodule
