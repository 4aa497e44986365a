// =============================================================================
// mrn_sc_bank.sv
// Flip-flop bank with a registered read address
// =============================================================================

module mrn_sc_bank #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,

    input logic              we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [ WIDTH-1:0] wdata_i,
    input logic [ WIDTH-1:0] wmask_i,

    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Larger arrays go to the macros of the RAM wrapper. A full address range
  // keeps every read inside the array.
  if ((WIDTH * DEPTH > 4096) || (DEPTH != (1 << ADDR_W))) begin : g_bad_size
    $error("mrn_sc_bank: %0d x %0d bits is not a flip-flop bank", DEPTH, WIDTH);
  end

  logic [ WIDTH-1:0] mem_q   [DEPTH];
  logic [ADDR_W-1:0] raddr_q;

  always_ff @(posedge clk_i) begin
    if (we_i) mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
  end

  // The address is registered instead of the data, which gives the same
  // read timing with ADDR_W flip-flops instead of WIDTH. A write into the
  // word being read therefore shows in the read data of the next cycle, and
  // the users never read a word while it is written.
  always_ff @(posedge clk_i) begin
    if (re_i) raddr_q <= raddr_i;
  end

  assign rdata_o = mem_q[raddr_q];

endmodule
