// =============================================================================
// tb_top.sv
// Top-level testbench around mrn_top
// =============================================================================

module tb_top;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;
  import mrn_tests_recfg_pkg::*;
  import mrn_tests_list_pkg::*;
  import mrn_tests_irq_pkg::*;
  import mrn_tests_cov_pkg::*;
  import mrn_tests_inflight_pkg::*;
  import mrn_tests_settle_pkg::*;
  import mrn_tests_recover_pkg::*;
  import mrn_tests_scrub_pkg::*;
  import mrn_tests_upset_pkg::*;
  import mrn_tests_bus_pkg::*;
  import mrn_tests_edge_pkg::*;

  logic        clk = 1'b0;
  int unsigned cycle = 0;

  always #6.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Bus bundles
  // ===========================================================================
  mrn_tb_apb_if apb (
    .clk  (clk),
    .cycle(cycle)
  );

  mrn_tb_axi_if axi (
    .clk  (clk),
    .rst_n(apb.rst_n),
    .cycle(cycle)
  );

  logic [IRQ_GROUPS-1:0] irq;
  logic                  powered = 1'b0;

  // A synchronous reset has not acted before the first edge.
  always @(posedge clk) powered <= 1'b1;

  assign apb.irq = 4'(irq);

  // ===========================================================================
  // Design under test
  // ===========================================================================
  mrn_top dut (
    .clk_i          (clk),
    .rst_ni         (apb.rst_n),
    .psel_i         (apb.psel),
    .penable_i      (apb.penable),
    .pwrite_i       (apb.pwrite),
    .paddr_i        (apb.paddr),
    .pwdata_i       (apb.pwdata),
    .pstrb_i        (apb.pstrb),
    .pprot_i        (apb.pprot),
    .prdata_o       (apb.prdata),
    .pready_o       (apb.pready),
    .pslverr_o      (apb.pslverr),
    .m_axi_awid_o   (axi.awid),
    .m_axi_awaddr_o (axi.awaddr),
    .m_axi_awlen_o  (axi.awlen),
    .m_axi_awsize_o (axi.awsize),
    .m_axi_awburst_o(axi.awburst),
    .m_axi_awcache_o(axi.awcache),
    .m_axi_awprot_o (axi.awprot),
    .m_axi_awvalid_o(axi.awvalid),
    .m_axi_awready_i(axi.awready),
    .m_axi_wdata_o  (axi.wdata),
    .m_axi_wstrb_o  (axi.wstrb),
    .m_axi_wlast_o  (axi.wlast),
    .m_axi_wvalid_o (axi.wvalid),
    .m_axi_wready_i (axi.wready),
    .m_axi_bid_i    (axi.bid),
    .m_axi_bresp_i  (axi.bresp),
    .m_axi_bvalid_i (axi.bvalid),
    .m_axi_bready_o (axi.bready),
    .m_axi_arid_o   (axi.arid),
    .m_axi_araddr_o (axi.araddr),
    .m_axi_arlen_o  (axi.arlen),
    .m_axi_arsize_o (axi.arsize),
    .m_axi_arburst_o(axi.arburst),
    .m_axi_arcache_o(axi.arcache),
    .m_axi_arprot_o (axi.arprot),
    .m_axi_arvalid_o(axi.arvalid),
    .m_axi_arready_i(axi.arready),
    .m_axi_rid_i    (axi.rid),
    .m_axi_rdata_i  (axi.rdata),
    .m_axi_rresp_i  (axi.rresp),
    .m_axi_rlast_i  (axi.rlast),
    .m_axi_rvalid_i (axi.rvalid),
    .m_axi_rready_o (axi.rready),
    .irq_o          (irq),
    .irq_err_o      (apb.irq_err)
  );

  // ===========================================================================
  // Reset behaviour of the ports
  // ===========================================================================
  mrn_reset_ports_a :
  assert property (@(posedge clk) powered && !apb.rst_n |-> !apb.pready && irq == '0 && !apb.irq_err)
  else tb_error("PREADY or an interrupt asserted while reset is asserted");

  mrn_pslverr_write_a :
  assert property (@(posedge clk) apb.rst_n && apb.psel && apb.penable && apb.pready &&
                   !apb.pwrite |-> !apb.pslverr)
  else tb_error("PSLVERR on a read");

  // ===========================================================================
  // Test selection and watchdog
  // ===========================================================================
  mrn_tb_env  env;
  mrn_test    test;
  string      name;
  int         seed;
  int unsigned max_cycles = 3_000_000;

  initial begin
    apb.rst_n = 1'b0;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("TEST=%s", name)) name = "enc_dci";
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    void'($value$plusargs("ERROR_LIMIT=%d", tb_error_limit));
    env  = new(apb, axi);
    test = mrn_test_select(name);
    if (test == null) test = mrn_recfg_test_select(name);
    if (test == null) test = mrn_list_test_select(name);
    if (test == null) test = mrn_irq_test_select(name);
    if (test == null) test = mrn_cov_test_select(name);
    if (test == null) test = mrn_inflight_test_select(name);
    if (test == null) test = mrn_settle_test_select(name);
    if (test == null) test = mrn_recover_test_select(name);
    if (test == null) test = mrn_scrub_test_select(name);
    if (test == null) test = mrn_upset_test_select(name);
    if (test == null) test = mrn_bus_test_select(name);
    if (test == null) test = mrn_edge_test_select(name);
    if (test == null) begin
      $display("TEST %s FAIL (unknown test)", name);
      $error("unknown test %s", name);
      $finish;
    end
    test.env  = env;
    test.name = name;
    test.run();
    test.finish();
    $finish;
  end

  initial begin
    wait (cycle == max_cycles);
    tb_error($sformatf("watchdog: %0d cycles", max_cycles));
    $display("TEST %s FAIL (watchdog, %0d errors)", name, tb_errors);
    $error("watchdog expired");
    $finish;
  end

endmodule
