// =============================================================================
// mrn_csr_apb.sv
// APB4 access phases, wait states and global decode
// =============================================================================

module mrn_csr_apb
  import mrn_pkg::*;
  import mrn_csr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB4 slave
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [APB_ADDR_W-1:0] paddr_i,
  output logic                  pready_o,

  // completed writes
  output logic       write_done_o,
  output logic       global_write_o,
  output logic [7:0] global_word_o,
  output logic       stat_clear_write_o,

  // registered setup address
  output logic [9:0] read_addr_o,

  mrn_cq_if.csr cq,

  output logic upset_o
);

  logic       access;
  logic       access_done;
  logic       write_done;
  logic       is_global;
  logic       is_stat;
  logic       stat_read;
  logic       stat_start;
  logic       stat_rd_q;
  logic       stat_wait_q;
  logic       setup;
  logic       read_stat_q;
  logic       read_stat_d;
  logic [9:0] read_addr_q;
  logic [3:0] apb_upset;

  assign access    = psel_i && penable_i;
  assign setup     = psel_i && !penable_i;
  assign is_global = (paddr_i[11:10] == 2'b00);
  assign is_stat   = paddr_i[11];

  // ===========================================================================
  // Setup phase
  // ===========================================================================
  // The word address and the statistics flag are registered in the setup
  // phase, and the read multiplexer and PREADY take them from there, so no
  // path runs from the APB address to prdata_o or pready_o. Both are loaded
  // before every access, so they have no functional reset, and a setup phase
  // in the last reset cycle still loads them.
  assign read_stat_d = !pwrite_i && is_stat;

  mrn_tmr_reg #(
    .WIDTH    (1),
    .HAS_RESET(1'b0)
  ) u_read_stat (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (setup),
    .d_i    (read_stat_d),
    .q_o    (read_stat_q),
    .upset_o(apb_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH    (10),
    .HAS_RESET(1'b0)
  ) u_read_addr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (setup),
    .d_i    (paddr_i[11:2]),
    .q_o    (read_addr_q),
    .upset_o(apb_upset[1])
  );

  // ===========================================================================
  // Access phase
  // ===========================================================================
  // A statistics read sends a registered strobe in its second cycle and
  // completes in its third, when the counter RAM's data is back. The write
  // decode leaves out the reset, which has a large fan-out, because every
  // register it enables is reset in that cycle anyway.
  assign stat_read      = access && read_stat_q;
  assign stat_start     = stat_read && !stat_rd_q && !stat_wait_q;
  assign pready_o       = rst_ni && !(stat_read && !stat_wait_q);
  assign access_done    = access && !(stat_read && !stat_wait_q);
  assign write_done     = access_done && pwrite_i;

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_stat_rd (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (stat_start),
    .q_o    (stat_rd_q),
    .upset_o(apb_upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_stat_wait (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (stat_rd_q),
    .q_o    (stat_wait_q),
    .upset_o(apb_upset[3])
  );

  assign cq.stat_rd   = stat_rd_q;
  assign cq.stat_addr = read_addr_q;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign write_done_o       = write_done;
  assign global_write_o     = write_done && is_global;
  assign global_word_o      = paddr_i[9:2];
  assign stat_clear_write_o = write_done && (paddr_i == STAT_CLEAR_ADDR);
  assign read_addr_o        = read_addr_q;
  assign upset_o            = |apb_upset;

endmodule
