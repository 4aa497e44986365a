// =============================================================================
// mrn_sram_2p_model.sv
// Behavioural model of the two-port SRAM macros
// =============================================================================

module mrn_sram_2p_model #(
  parameter int unsigned WORDS = 1024,
  parameter int unsigned BITS  = 32,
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
  input  logic              A_BIST_EN,

  input  logic              B_CLK,
  input  logic              B_MEN,
  input  logic              B_WEN,
  input  logic              B_REN,
  input  logic [ADDR_W-1:0] B_ADDR,
  input  logic [BITS-1:0]   B_DIN,
  input  logic              B_DLY,
  output logic [BITS-1:0]   B_DOUT,
  input  logic [BITS-1:0]   B_BM,
  input  logic              B_BIST_EN
);

  logic [BITS-1:0] array_q [WORDS];

  // Functional mode only. The macro has no conflict handling, so a read of
  // the word the other port writes in the same edge returns X here.
  always @(posedge A_CLK) begin
    if (A_BIST_EN) $error("%m: BIST mode is not modelled");
    if (A_MEN && !A_BIST_EN) begin
      if (!A_DLY) $error("%m: A_DLY must be tied high");
      if (A_WEN) array_q[A_ADDR] <= (array_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      if (A_REN && A_WEN) begin
        A_DOUT <= (array_q[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      end else if (A_REN) begin
        A_DOUT <= (B_MEN && B_WEN && B_ADDR == A_ADDR) ? 'x : array_q[A_ADDR];
      end
    end
  end

  always @(posedge B_CLK) begin
    if (B_BIST_EN) $error("%m: BIST mode is not modelled");
    if (B_MEN && !B_BIST_EN) begin
      if (!B_DLY) $error("%m: B_DLY must be tied high");
      if (B_WEN) array_q[B_ADDR] <= (array_q[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      if (B_REN && B_WEN) begin
        B_DOUT <= (array_q[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      end else if (B_REN) begin
        B_DOUT <= (A_MEN && A_WEN && A_ADDR == B_ADDR) ? 'x : array_q[B_ADDR];
      end
    end
  end

endmodule
