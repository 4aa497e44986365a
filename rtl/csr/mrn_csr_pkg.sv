// =============================================================================
// mrn_csr_pkg.sv
// Register map and field positions of mrn_csr
// =============================================================================

package mrn_csr_pkg;
  import mrn_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================

  // global registers, word index within 0x000-0x3FC
  // verilog_format: off
  localparam logic [7:0] G_ID           = 8'h00;
  localparam logic [7:0] G_ENG_CTRL     = 8'h01;
  localparam logic [7:0] G_ENG_STATUS   = 8'h02;
  localparam logic [7:0] G_AGE_LIMIT    = 8'h03;
  localparam logic [7:0] G_COMB_BASE    = 8'h04;
  localparam logic [7:0] G_COMB_INV     = 8'h05;
  localparam logic [7:0] G_ECC_INJECT   = 8'h06;
  localparam logic [7:0] G_ECC_COUNT    = 8'h07;
  localparam logic [7:0] G_IRQ_STATUS   = 8'h08;
  localparam logic [7:0] G_IRQ_ENABLE   = 8'h09;
  localparam logic [7:0] G_LOG_STATUS   = 8'h0A;
  localparam logic [7:0] G_LOG_INFO     = 8'h0B;
  localparam logic [7:0] G_LOG_ADDR     = 8'h0C;
  localparam logic [7:0] G_LOG_POP      = 8'h0D;
  localparam logic [7:0] G_VERSION      = 8'h0E;
  localparam logic [7:0] G_COAL         = 8'h10;
  localparam logic [7:0] G_SCRUB_PERIOD = 8'h18;
  localparam logic [7:0] G_SCRUB_COUNT  = 8'h19;
  localparam logic [7:0] G_UPSET_STATUS = 8'h1A;
  // verilog_format: on

  // STAT_CLEAR, the only writable statistics address
  localparam logic [APB_ADDR_W-1:0] STAT_CLEAR_ADDR = APB_ADDR_W'(12'hC80);

  // queue registers, word index within 0x400 + 0x40 * q
  // verilog_format: off
  localparam logic [3:0] Q_SQ_BASE   = 4'h0;
  localparam logic [3:0] Q_CQ_BASE   = 4'h1;
  localparam logic [3:0] Q_RING_SIZE = 4'h2;
  localparam logic [3:0] Q_SQ_PROD   = 4'h3;
  localparam logic [3:0] Q_SQ_CONS   = 4'h4;
  localparam logic [3:0] Q_CQ_PROD   = 4'h5;
  localparam logic [3:0] Q_CQ_CONS   = 4'h6;
  localparam logic [3:0] Q_SHADOW    = 4'h7;
  localparam logic [3:0] Q_ACTIVE    = 4'h8;
  localparam logic [3:0] Q_GEN       = 4'h9;
  localparam logic [3:0] Q_CMD       = 4'hA;
  localparam logic [3:0] Q_STATUS    = 4'hB;
  // verilog_format: on

  // CMD bits
  // verilog_format: off
  localparam int unsigned CMD_COMMIT   = 0;
  localparam int unsigned CMD_PAUSE    = 1;
  localparam int unsigned CMD_RESUME   = 2;
  localparam int unsigned CMD_ABORT    = 3;
  localparam int unsigned CMD_CLEAR_DB = 4;
  // verilog_format: on

  // ===========================================================================
  // Fields
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned SQ_BASE_LSB  = 5;
  localparam int unsigned CQ_BASE_LSB  = 4;
  localparam int unsigned COMB_LSB     = 4;
  localparam int unsigned MAX_RING_LOG = 6;
  localparam int unsigned ERR_IRQ_BIT  = 16;
  localparam int unsigned LOG_OVF_BIT  = 8;
  localparam int unsigned OFFLINE_LSB  = 8;
  localparam int unsigned FLIGHT_LSB   = 8;
  localparam int unsigned ECC_CNT_W    = 16;
  localparam int unsigned SCRUB_PER_W  = 16;
  // verilog_format: on

  localparam logic [15:0] AGE_LIMIT_RESET = 16'd2048;
  localparam logic [7:0]  VERSION_MAJOR   = 8'd1;
  localparam logic [7:0]  VERSION_MINOR   = 8'd2;

endpackage
