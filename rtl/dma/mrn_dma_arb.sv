// =============================================================================
// mrn_dma_arb.sv
// Round-robin arbiter for DMA clients
// =============================================================================

module mrn_dma_arb #(
  parameter int unsigned NUM = 3
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic [NUM-1:0] req_i,
  input  logic           take_i,
  output logic [NUM-1:0] grant_o,
  output logic           any_o
);

  // clients after the last winner go first
  logic [NUM-1:0] after_q;
  logic [NUM-1:0] masked;
  logic [NUM-1:0] pool;

  assign masked  = req_i & after_q;
  assign pool    = (masked != '0) ? masked : req_i;
  assign grant_o = pool & ~(pool - 1'b1);
  assign any_o   = (req_i != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      after_q <= '0;
    end else if (take_i && any_o) begin
      after_q <= ~((grant_o << 1) - 1'b1);
    end
  end

endmodule
