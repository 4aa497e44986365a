// =============================================================================
// mrn_tmr_copy.sv
// One stored copy of a triplicated register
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

  // Synthesis must not merge this register with its sister copies, which
  // load the same value.
  (* keep *) logic [WIDTH-1:0] value_q;

  always_ff @(posedge clk_i) begin
    if (HAS_RESET && !rst_ni) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= d_i;
    end
  end

  assign q_o = value_q;

endmodule
