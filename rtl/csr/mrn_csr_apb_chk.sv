// =============================================================================
// mrn_csr_apb_chk.sv
// Bound assertions for mrn_csr_apb
// =============================================================================

module mrn_csr_apb_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          psel_i,
  input logic                          penable_i,
  input logic                          pwrite_i,
  input logic         [APB_ADDR_W-1:0] paddr_i,
  input logic                          pready_o,
  input logic                          read_stat_q,
  input logic         [           9:0] read_addr_q,
        mrn_cq_if.csr                  cq
);

  a_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);

  // statistics reads wait two cycles around one strobe
  logic penable_q;
  logic stat_first;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) penable_q <= 1'b0;
    else penable_q <= penable_i;
  end

  assign stat_first = psel_i && penable_i && !penable_q && !pwrite_i && paddr_i[11];

  a_stat_two_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stat_first |-> !pready_o && !cq.stat_rd ##1 !pready_o && cq.stat_rd ##1 pready_o && !cq.stat_rd);

  a_stat_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cq.stat_rd |-> psel_i && penable_i && !pwrite_i && cq.stat_addr == paddr_i[11:2]);

  // The sampled reset stands in each antecedent, because the disable takes
  // the reset's current value, which already reads high at the clock edge
  // that ends a reset, while an access phase held across the reset was
  // sampled inside it.

  // the read select holds the address and kind of the setup phase
  a_read_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && psel_i && penable_i |-> read_addr_q == paddr_i[11:2] &&
                            read_stat_q == (!pwrite_i && paddr_i[11]));

  a_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && psel_i && penable_i && (pwrite_i || !paddr_i[11]) |-> pready_o);

  a_stat_rd_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cq.stat_rd |=> !cq.stat_rd);

endmodule

bind mrn_csr_apb mrn_csr_apb_chk u_apb_chk (.*);
