// =============================================================================
// mrn_ram_tile_1p.sv
// One single-port SRAM macro
// =============================================================================

module mrn_ram_tile_1p #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 1024,
  localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH))
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic [WIDTH-1:0]  wmask_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // BIST pins tied off
`define MRN_RAM_TILE_1P(NAME) \
    NAME u_macro ( \
      .A_CLK       (clk_i), \
      .A_MEN       (en_i), \
      .A_WEN       (en_i && we_i), \
      .A_REN       (en_i && !we_i), \
      .A_ADDR      (addr_i), \
      .A_DIN       (wdata_i), \
      .A_DLY       (1'b1), \
      .A_DOUT      (rdata_o), \
      .A_BM        (wmask_i), \
      .A_BIST_CLK  (1'b0), \
      .A_BIST_EN   (1'b0), \
      .A_BIST_MEN  (1'b0), \
      .A_BIST_WEN  (1'b0), \
      .A_BIST_REN  (1'b0), \
      .A_BIST_ADDR ('0), \
      .A_BIST_DIN  ('0), \
      .A_BIST_BM   ('0) \
    );

  if (WIDTH == 64 && DEPTH == 256) begin : g_256x64
    `MRN_RAM_TILE_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (WIDTH == 64 && DEPTH == 512) begin : g_512x64
    `MRN_RAM_TILE_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (WIDTH == 64 && DEPTH == 1024) begin : g_1024x64
    `MRN_RAM_TILE_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else if (WIDTH == 64 && DEPTH == 2048) begin : g_2048x64
    `MRN_RAM_TILE_1P(RM_IHPSG13_1P_2048x64_c2_bm_bist)
  end else begin : g_none
    $fatal(1, "mrn_ram_tile_1p: no single-port macro of %0dx%0d", DEPTH, WIDTH);
  end

`undef MRN_RAM_TILE_1P

endmodule
