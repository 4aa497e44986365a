// =============================================================================
// mrn_sram_1p_model.sv
// Behavioural model of the single-port SRAM macros
// =============================================================================

module mrn_sram_1p_model #(
  parameter int unsigned WORDS = 1024,
  parameter int unsigned BITS  = 64,
  localparam int unsigned ADDR_W = $clog2(WORDS)
) (
  input  logic              A_CLK,
  input  logic              A_MEN,
  input  logic              A_WEN,
  input  logic              A_REN,
  input  logic [ADDR_W-1:0] A_ADDR,
  input  logic [BITS-1:0]   A_DIN,
  input  logic              A_DLY,
  output logic [BITS-1:0]   A_DOUT,
  input  logic [BITS-1:0]   A_BM,
  input  logic              A_BIST_EN
);

  logic [BITS-1:0] array_q [WORDS];

  // functional mode only
  always @(posedge A_CLK) begin
    if (A_BIST_EN) $error("%m: BIST mode is not modelled");
    if (A_MEN && !A_BIST_EN) begin
      if (!A_DLY) $error("%m: A_DLY must be tied high");
      if (A_WEN) array_q[A_ADDR] <= (array_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      if (A_REN && A_WEN) begin
        A_DOUT <= (array_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end else if (A_REN) begin
        A_DOUT <= array_q[A_ADDR];
      end
    end
  end

endmodule
