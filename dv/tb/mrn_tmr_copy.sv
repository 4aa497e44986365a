// =============================================================================
// mrn_tmr_copy.sv
// Register copy that a test can upset
// =============================================================================

// Line coverage is off in this file, because its counters would run in every
// cycle of every copy and the coverage figures take the RTL files alone.
/* verilator coverage_off */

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

  (* keep *) logic [WIDTH-1:0] value_q;
  logic [WIDTH-1:0]            flip = '0;
  int unsigned                 index;

  initial index = mrn_tb_upset_pkg::enrol($sformatf("%m"), WIDTH);

  // Only the package event wakes this block, so the copy's per-cycle code is
  // that of the shipped copy plus one XOR. The reset is read when the upset
  // is armed, which gives its value at the next edge because it changes on
  // edges alone.
  always @(mrn_tb_upset_pkg::changed) begin
    if (mrn_tb_upset_pkg::armed && mrn_tb_upset_pkg::target == index && rst_ni) begin
      flip = WIDTH'(1) << mrn_tb_upset_pkg::target_bit;
      mrn_tb_upset_pkg::flipped();
    end else begin
      flip = '0;
    end
  end

  // An armed upset flips one bit of the value loaded at this edge, so the copy
  // differs from its sisters for exactly the following cycle.
  always_ff @(posedge clk_i) begin
    if (HAS_RESET && !rst_ni) begin
      value_q <= RESET_VALUE;
    end else begin
      value_q <= d_i ^ flip;
    end
  end

  assign q_o = value_q;

endmodule
