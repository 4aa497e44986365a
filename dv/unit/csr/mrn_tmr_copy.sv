// =============================================================================
// mrn_tmr_copy.sv
// Simulation copy of a triplicated register, with upsets
// =============================================================================

module mrn_tmr_copy #(
  parameter int unsigned      WIDTH       = 1,
  parameter bit               HAS_RESET   = 1'b1,
  parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [WIDTH-1:0] d_i,
  output logic [WIDTH-1:0] q_o
);

  // The testbench sets flip through its hierarchical name for the cycle
  // before the upset, because the shipped copy leaves no port for it.
  logic [WIDTH-1:0] flip = '0;

  logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk_i) begin
    if (HAS_RESET && !rst_ni) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= d_i ^ flip;
    end
  end

  assign q_o = value_q;

endmodule
