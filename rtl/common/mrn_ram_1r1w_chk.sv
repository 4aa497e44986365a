// =============================================================================
// mrn_ram_1r1w_chk.sv
// Address range checks of the one-read one-write RAM
// =============================================================================

module mrn_ram_1r1w_chk #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned ADDR_W = 6
) (
  input logic              clk_i,
  input logic              we_i,
  input logic [ADDR_W-1:0] waddr_i,
  input logic              re_i,
  input logic [ADDR_W-1:0] raddr_i
);

  // Both ports stay inside the array, so no read returns a word past its end
  // and no write is dropped.
  a_read_range: assert property (@(posedge clk_i)
    re_i |-> 32'(raddr_i) < DEPTH);

  a_write_range: assert property (@(posedge clk_i)
    we_i |-> 32'(waddr_i) < DEPTH);

endmodule

bind mrn_ram_1r1w mrn_ram_1r1w_chk #(
  .DEPTH  (DEPTH),
  .ADDR_W (ADDR_W)
) u_range_chk (
  .clk_i   (clk_i),
  .we_i    (we_i),
  .waddr_i (waddr_i),
  .re_i    (re_i),
  .raddr_i (raddr_i)
);
