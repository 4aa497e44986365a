// =============================================================================
// mrn_ram_1rw_chk.sv
// Address range check of the single-port RAM
// =============================================================================

module mrn_ram_1rw_chk #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned ADDR_W = 6
) (
  input logic              clk_i,
  input logic              en_i,
  input logic [ADDR_W-1:0] addr_i
);

  a_range: assert property (@(posedge clk_i)
    en_i |-> 32'(addr_i) < DEPTH);

endmodule

bind mrn_ram_1rw mrn_ram_1rw_chk #(
  .DEPTH  (DEPTH),
  .ADDR_W (ADDR_W)
) u_range_chk (
  .clk_i  (clk_i),
  .en_i   (en_i),
  .addr_i (addr_i)
);
