// =============================================================================
// mrn_dma.sv
// AXI4 master shared by all DMA clients
// =============================================================================

module mrn_dma
  import mrn_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  mrn_rd_if.dma                  rd [NUM_RD],
  mrn_wr_if.dma                  wr [NUM_WR],
  mrn_err_if.src                 err,

  // AXI4 master, write address
  output logic [AXI_ID_W-1:0]    m_axi_awid_o,
  output logic [AXI_ADDR_W-1:0]  m_axi_awaddr_o,
  output logic [7:0]             m_axi_awlen_o,
  output logic [2:0]             m_axi_awsize_o,
  output logic [1:0]             m_axi_awburst_o,
  output logic [3:0]             m_axi_awcache_o,
  output logic [2:0]             m_axi_awprot_o,
  output logic                   m_axi_awvalid_o,
  input  logic                   m_axi_awready_i,

  // AXI4 master, write data
  output logic [AXI_DATA_W-1:0]  m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]  m_axi_wstrb_o,
  output logic                   m_axi_wlast_o,
  output logic                   m_axi_wvalid_o,
  input  logic                   m_axi_wready_i,

  // AXI4 master, write response
  input  logic [AXI_ID_W-1:0]    m_axi_bid_i,
  input  logic [1:0]             m_axi_bresp_i,
  input  logic                   m_axi_bvalid_i,
  output logic                   m_axi_bready_o,

  // AXI4 master, read address
  output logic [AXI_ID_W-1:0]    m_axi_arid_o,
  output logic [AXI_ADDR_W-1:0]  m_axi_araddr_o,
  output logic [7:0]             m_axi_arlen_o,
  output logic [2:0]             m_axi_arsize_o,
  output logic [1:0]             m_axi_arburst_o,
  output logic [3:0]             m_axi_arcache_o,
  output logic [2:0]             m_axi_arprot_o,
  output logic                   m_axi_arvalid_o,
  input  logic                   m_axi_arready_i,

  // AXI4 master, read data
  input  logic [AXI_ID_W-1:0]    m_axi_rid_i,
  input  logic [AXI_DATA_W-1:0]  m_axi_rdata_i,
  input  logic [1:0]             m_axi_rresp_i,
  input  logic                   m_axi_rlast_i,
  input  logic                   m_axi_rvalid_i,
  output logic                   m_axi_rready_o
);

  localparam logic [2:0] AXSIZE_16B = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'd1;

  // ===========================================================================
  // Client interfaces to flat arrays
  // ===========================================================================
  logic [NUM_RD-1:0]     rd_req_valid;
  logic [NUM_RD-1:0]     rd_req_ready;
  logic [AXI_ADDR_W-1:0] rd_req_addr  [NUM_RD];
  logic [15:0]           rd_req_len   [NUM_RD];
  logic [NUM_RD-1:0]     rd_dat_valid;
  logic [NUM_RD-1:0]     rd_dat_ready;
  logic [AXI_DATA_W-1:0] rd_dat_data  [NUM_RD];
  logic [4:0]            rd_dat_bytes [NUM_RD];
  logic [NUM_RD-1:0]     rd_dat_last;
  logic [NUM_RD-1:0]     rd_dat_err;

  logic [NUM_WR-1:0]     wr_req_valid;
  logic [NUM_WR-1:0]     wr_req_ready;
  logic [AXI_ADDR_W-1:0] wr_req_addr  [NUM_WR];
  logic [10:0]           wr_req_beats [NUM_WR];
  logic [NUM_WR-1:0]     wr_dat_valid;
  logic [NUM_WR-1:0]     wr_dat_ready;
  logic [AXI_DATA_W-1:0] wr_dat_data  [NUM_WR];
  logic [AXI_STRB_W-1:0] wr_dat_strb  [NUM_WR];
  logic [NUM_WR-1:0]     wr_dat_last;
  logic [NUM_WR-1:0]     wr_rsp_valid;
  logic [NUM_WR-1:0]     wr_rsp_err;

  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_if
    assign rd_req_valid[c]  = rd[c].req_valid;
    assign rd_req_addr[c]   = rd[c].req_addr;
    assign rd_req_len[c]    = rd[c].req_len;
    assign rd_dat_ready[c]  = rd[c].dat_ready;
    assign rd[c].req_ready  = rd_req_ready[c];
    assign rd[c].dat_valid  = rd_dat_valid[c];
    assign rd[c].dat_data   = rd_dat_data[c];
    assign rd[c].dat_bytes  = rd_dat_bytes[c];
    assign rd[c].dat_last   = rd_dat_last[c];
    assign rd[c].dat_err    = rd_dat_err[c];
  end

  for (genvar c = 0; c < NUM_WR; c++) begin : g_wr_if
    assign wr_req_valid[c]  = wr[c].req_valid;
    assign wr_req_addr[c]   = wr[c].req_addr;
    assign wr_req_beats[c]  = wr[c].req_beats;
    assign wr_dat_valid[c]  = wr[c].dat_valid;
    assign wr_dat_data[c]   = wr[c].dat_data;
    assign wr_dat_strb[c]   = wr[c].dat_strb;
    assign wr_dat_last[c]   = wr[c].dat_last;
    assign wr[c].req_ready  = wr_req_ready[c];
    assign wr[c].dat_ready  = wr_dat_ready[c];
    assign wr[c].rsp_valid  = wr_rsp_valid[c];
    assign wr[c].rsp_err    = wr_rsp_err[c];
  end

  // ===========================================================================
  // Read and write paths
  // ===========================================================================
  logic                  arvalid;
  logic                  rready;
  logic                  awvalid;
  logic                  wvalid;
  logic                  bready;

  logic                  rd_err_valid;
  logic                  rd_err_ready;
  logic [AXI_ADDR_W-1:0] rd_err_addr;
  logic [AXI_ID_W-1:0]   rd_err_id;
  logic                  wr_err_valid;
  logic                  wr_err_ready;
  logic [AXI_ADDR_W-1:0] wr_err_addr;
  logic [AXI_ID_W-1:0]   wr_err_id;

  mrn_dma_rd #(
    .NUM (NUM_RD)
  ) u_rd (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (rd_req_valid),
    .req_ready_o (rd_req_ready),
    .req_addr_i  (rd_req_addr),
    .req_len_i   (rd_req_len),
    .dat_valid_o (rd_dat_valid),
    .dat_ready_i (rd_dat_ready),
    .dat_data_o  (rd_dat_data),
    .dat_bytes_o (rd_dat_bytes),
    .dat_last_o  (rd_dat_last),
    .dat_err_o   (rd_dat_err),
    .arid_o      (m_axi_arid_o),
    .araddr_o    (m_axi_araddr_o),
    .arlen_o     (m_axi_arlen_o),
    .arvalid_o   (arvalid),
    .arready_i   (m_axi_arready_i && rst_ni),
    .rid_i       (m_axi_rid_i),
    .rdata_i     (m_axi_rdata_i),
    .rresp_i     (m_axi_rresp_i),
    .rlast_i     (m_axi_rlast_i),
    .rvalid_i    (m_axi_rvalid_i && rst_ni),
    .rready_o    (rready),
    .err_valid_o (rd_err_valid),
    .err_addr_o  (rd_err_addr),
    .err_id_o    (rd_err_id),
    .err_ready_i (rd_err_ready)
  );

  mrn_dma_wr #(
    .NUM (NUM_WR)
  ) u_wr (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (wr_req_valid),
    .req_ready_o (wr_req_ready),
    .req_addr_i  (wr_req_addr),
    .req_beats_i (wr_req_beats),
    .dat_valid_i (wr_dat_valid),
    .dat_ready_o (wr_dat_ready),
    .dat_data_i  (wr_dat_data),
    .dat_strb_i  (wr_dat_strb),
    .rsp_valid_o (wr_rsp_valid),
    .rsp_err_o   (wr_rsp_err),
    .awid_o      (m_axi_awid_o),
    .awaddr_o    (m_axi_awaddr_o),
    .awlen_o     (m_axi_awlen_o),
    .awvalid_o   (awvalid),
    .awready_i   (m_axi_awready_i && rst_ni),
    .wdata_o     (m_axi_wdata_o),
    .wstrb_o     (m_axi_wstrb_o),
    .wlast_o     (m_axi_wlast_o),
    .wvalid_o    (wvalid),
    .wready_i    (m_axi_wready_i && rst_ni),
    .bid_i       (m_axi_bid_i),
    .bresp_i     (m_axi_bresp_i),
    .bvalid_i    (m_axi_bvalid_i && rst_ni),
    .bready_o    (bready),
    .err_valid_o (wr_err_valid),
    .err_addr_o  (wr_err_addr),
    .err_id_o    (wr_err_id),
    .err_ready_i (wr_err_ready)
  );

  // ===========================================================================
  // AXI port
  // ===========================================================================
  // Handshake outputs are masked with the reset input itself, because the
  // registers behind them only clear at the first clock edge of the reset.
  assign m_axi_arvalid_o = arvalid && rst_ni;
  assign m_axi_rready_o  = rready && rst_ni;
  assign m_axi_awvalid_o = awvalid && rst_ni;
  assign m_axi_wvalid_o  = wvalid && rst_ni;
  assign m_axi_bready_o  = bready && rst_ni;

  assign m_axi_arsize_o  = AXSIZE_16B;
  assign m_axi_arburst_o = BURST_INCR;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o  = '0;
  assign m_axi_awsize_o  = AXSIZE_16B;
  assign m_axi_awburst_o = BURST_INCR;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o  = '0;

  // ===========================================================================
  // Error log push
  // ===========================================================================
  // Read and write reports alternate when both wait, so neither starves.
  logic       err_valid_q;
  err_entry_t err_entry_q;
  logic       prefer_wr_q;
  logic       take_rd;
  logic       take_wr;
  err_code_e  wr_code;

  assign take_wr      = wr_err_valid && (prefer_wr_q || !rd_err_valid);
  assign take_rd      = rd_err_valid && !take_wr;
  assign rd_err_ready = take_rd;
  assign wr_err_ready = take_wr;
  assign wr_code      = (wr_err_id == AXI_ID_W'(WR_CPL)) ? ERR_CPL_WRITE : ERR_AXI_WRITE;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_entry_q <= '0;
      prefer_wr_q <= 1'b0;
    end else begin
      err_valid_q <= take_rd || take_wr;
      if (take_wr) begin
        err_entry_q.addr <= wr_err_addr;
        err_entry_q.info <= 16'(wr_err_id);
        err_entry_q.code <= wr_code;
      end else if (take_rd) begin
        err_entry_q.addr <= rd_err_addr;
        err_entry_q.info <= 16'(rd_err_id);
        err_entry_q.code <= ERR_AXI_READ;
      end
      if (take_rd || take_wr) prefer_wr_q <= take_rd;
    end
  end

  assign err.valid = err_valid_q;
  assign err.entry = err_entry_q;

  logic unused;
  assign unused = ^wr_dat_last;

endmodule
