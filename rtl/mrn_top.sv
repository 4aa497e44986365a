// =============================================================================
// mrn_top.sv
// maroon-scl polar coding subsystem top level
// =============================================================================

module mrn_top
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // APB4 slave
  input  logic                   psel_i,
  input  logic                   penable_i,
  input  logic                   pwrite_i,
  input  logic [APB_ADDR_W-1:0]  paddr_i,
  input  logic [APB_DATA_W-1:0]  pwdata_i,
  input  logic [3:0]             pstrb_i,
  input  logic [2:0]             pprot_i,
  output logic [APB_DATA_W-1:0]  prdata_o,
  output logic                   pready_o,
  output logic                   pslverr_o,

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
  output logic                   m_axi_rready_o,

  // interrupts
  output logic [IRQ_GROUPS-1:0]  irq_o,
  output logic                   irq_err_o
);

  // ===========================================================================
  // Interfaces between units
  // ===========================================================================
  mrn_qctl_if qctl ();
  mrn_cq_if   cq ();
  mrn_comb_if comb ();
  mrn_ctl_if  ctl ();
  mrn_lock_if lock ();

  mrn_err_if  err_csr ();
  mrn_err_if  err_sched ();
  mrn_err_if  err_dma ();

  mrn_rd_if   rd [NUM_RD] ();
  mrn_wr_if   wr [NUM_WR] ();

  mrn_job_if  dispatch ();
  mrn_code_if enc_job ();
  mrn_tbl_if  enc_tbl ();
  mrn_code_if rrec_job ();
  mrn_tbl_if  eng_tbl [NUM_ENGINES] ();
  mrn_llr_if  eng_llr [NUM_ENGINES] ();
  mrn_eng_if  eng [NUM_ENGINES] ();

  mrn_rpt_if  rpt_enc ();
  mrn_rpt_if  rpt_rrec ();
  mrn_rpt_if  rpt_eng [NUM_ENGINES] ();
  mrn_cpl_if  cpl ();
  mrn_stat_if stat ();

  // ===========================================================================
  // Registers and contexts
  // ===========================================================================
  mrn_csr u_csr (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .psel_i    (psel_i),
    .penable_i (penable_i),
    .pwrite_i  (pwrite_i),
    .paddr_i   (paddr_i),
    .pwdata_i  (pwdata_i),
    .pstrb_i   (pstrb_i),
    .pprot_i   (pprot_i),
    .prdata_o  (prdata_o),
    .pready_o  (pready_o),
    .pslverr_o (pslverr_o),
    .qctl      (qctl),
    .cq        (cq),
    .comb      (comb),
    .err       (err_csr)
  );

  // ===========================================================================
  // Scheduler and retire point
  // ===========================================================================
  mrn_sched u_sched (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .qctl     (qctl),
    .desc_rd  (rd[RD_DESC]),
    .job      (dispatch),
    .eng      (eng),
    .rpt_enc  (rpt_enc),
    .rpt_rrec (rpt_rrec),
    .rpt_eng  (rpt_eng),
    .cpl      (cpl),
    .ctl      (ctl),
    .lock     (lock),
    .err      (err_sched)
  );

  // ===========================================================================
  // Memory access
  // ===========================================================================
  mrn_dma u_dma (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rd              (rd),
    .wr              (wr),
    .err             (err_dma),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o)
  );

  // ===========================================================================
  // Code construction
  // ===========================================================================
  mrn_cons u_cons (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .job      (dispatch),
    .enc_job  (enc_job),
    .enc_tbl  (enc_tbl),
    .rrec_job (rrec_job),
    .eng_tbl  (eng_tbl)
  );

  // ===========================================================================
  // Encoder
  // ===========================================================================
  mrn_enc u_enc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .job    (enc_job),
    .tbl    (enc_tbl),
    .rd     (rd[RD_ENC]),
    .wr     (wr[WR_ENC]),
    .rpt    (rpt_enc),
    .ctl    (ctl)
  );

  // ===========================================================================
  // Rate recovery and combining
  // ===========================================================================
  mrn_rrec u_rrec (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .job     (rrec_job),
    .llr_rd  (rd[RD_RREC]),
    .comb_wr (wr[WR_RREC]),
    .llr     (eng_llr),
    .rpt     (rpt_rrec),
    .lock    (lock),
    .comb    (comb),
    .ctl     (ctl)
  );

  // ===========================================================================
  // Decode engines
  // ===========================================================================
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    mrn_dec_op_if  op ();
    mrn_dec_llr_if lane ();
    mrn_dec_bit_if bits ();

    mrn_sc #(
      .ENGINE (e)
    ) u_sc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .tbl    (eng_tbl[e]),
      .llr    (eng_llr[e]),
      .eng    (eng[e]),
      .ctl    (ctl),
      .op     (op),
      .lane   (lane),
      .bits   (bits)
    );

    mrn_list u_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op     (op),
      .lane   (lane)
    );

    mrn_sel u_sel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .op     (op),
      .bits   (bits),
      .wr     (wr[WR_ENG0+e]),
      .rpt    (rpt_eng[e])
    );
  end

  // ===========================================================================
  // Completions, interrupts and error log
  // ===========================================================================
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_stat
    assign stat.eng_report[e] = rpt_eng[e].valid && rpt_eng[e].ready;
    assign stat.eng_cycles[e] = rpt_eng[e].cycles;
  end

  mrn_cpl u_cpl (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cpl       (cpl),
    .cq        (cq),
    .wr        (wr[WR_CPL]),
    .err_csr   (err_csr),
    .err_sched (err_sched),
    .err_dma   (err_dma),
    .stat      (stat),
    .irq_o     (irq_o),
    .irq_err_o (irq_err_o)
  );

endmodule
