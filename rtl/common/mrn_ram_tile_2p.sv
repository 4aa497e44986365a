// =============================================================================
// mrn_ram_tile_2p.sv
// One two-port SRAM macro, write on A, read on B
// =============================================================================

module mrn_ram_tile_2p #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 1024,
  localparam int unsigned ADDR_W = unsigned'($clog2(DEPTH))
) (
  input  logic              clk_i,

  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic [WIDTH-1:0]  wmask_i,

  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o
);

  logic [WIDTH-1:0] a_dout;
  logic [WIDTH-1:0] b_dout;

  assign rdata_o = b_dout;

  // Both ports run on the one clock. Port A only writes and port B only
  // reads, and the BIST pins are tied off.
`define MRN_RAM_TILE_2P(NAME) \
    NAME u_macro ( \
      .A_CLK       (clk_i), \
      .A_MEN       (we_i), \
      .A_WEN       (we_i), \
      .A_REN       (1'b0), \
      .A_ADDR      (waddr_i), \
      .A_DIN       (wdata_i), \
      .A_DLY       (1'b1), \
      .A_DOUT      (a_dout), \
      .A_BM        (wmask_i), \
      .A_BIST_CLK  (1'b0), \
      .A_BIST_EN   (1'b0), \
      .A_BIST_MEN  (1'b0), \
      .A_BIST_WEN  (1'b0), \
      .A_BIST_REN  (1'b0), \
      .A_BIST_ADDR ('0), \
      .A_BIST_DIN  ('0), \
      .A_BIST_BM   ('0), \
      .B_CLK       (clk_i), \
      .B_MEN       (re_i), \
      .B_WEN       (1'b0), \
      .B_REN       (re_i), \
      .B_ADDR      (raddr_i), \
      .B_DIN       ('0), \
      .B_DLY       (1'b1), \
      .B_DOUT      (b_dout), \
      .B_BM        ('0), \
      .B_BIST_CLK  (1'b0), \
      .B_BIST_EN   (1'b0), \
      .B_BIST_MEN  (1'b0), \
      .B_BIST_WEN  (1'b0), \
      .B_BIST_REN  (1'b0), \
      .B_BIST_ADDR ('0), \
      .B_BIST_DIN  ('0), \
      .B_BIST_BM   ('0) \
    );

  if (WIDTH == 16 && DEPTH == 256) begin : g_256x16
    `MRN_RAM_TILE_2P(RM_IHPSG13_2P_256x16_c2_bm_bist)
  end else if (WIDTH == 16 && DEPTH == 512) begin : g_512x16
    `MRN_RAM_TILE_2P(RM_IHPSG13_2P_512x16_c2_bm_bist)
  end else if (WIDTH == 16 && DEPTH == 1024) begin : g_1024x16
    `MRN_RAM_TILE_2P(RM_IHPSG13_2P_1024x16_c2_bm_bist)
  end else if (WIDTH == 32 && DEPTH == 256) begin : g_256x32
    `MRN_RAM_TILE_2P(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else if (WIDTH == 32 && DEPTH == 512) begin : g_512x32
    `MRN_RAM_TILE_2P(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else if (WIDTH == 32 && DEPTH == 1024) begin : g_1024x32
    `MRN_RAM_TILE_2P(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else begin : g_none
    $fatal(1, "mrn_ram_tile_2p: no two-port macro of %0dx%0d", DEPTH, WIDTH);
  end

`undef MRN_RAM_TILE_2P

  logic unused;
  assign unused = ^a_dout;

endmodule
