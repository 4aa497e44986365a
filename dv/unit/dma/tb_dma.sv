// =============================================================================
// tb_dma.sv
// Unit testbench top of mrn_dma
// =============================================================================

module tb;
  import mrn_pkg::*;
  import dma_tb_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Design under test
  // ===========================================================================
  dma_axi_if axi (.clk(clk));
  mrn_rd_if  rd [NUM_RD] ();
  mrn_wr_if  wr [NUM_WR] ();
  mrn_err_if err ();

  assign axi.rst_n = rst_n;

  mrn_dma u_dma (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .rd              (rd),
    .wr              (wr),
    .err             (err),
    .m_axi_awid_o    (axi.awid),
    .m_axi_awaddr_o  (axi.awaddr),
    .m_axi_awlen_o   (axi.awlen),
    .m_axi_awsize_o  (axi.awsize),
    .m_axi_awburst_o (axi.awburst),
    .m_axi_awcache_o (axi.awcache),
    .m_axi_awprot_o  (axi.awprot),
    .m_axi_awvalid_o (axi.awvalid),
    .m_axi_awready_i (axi.awready),
    .m_axi_wdata_o   (axi.wdata),
    .m_axi_wstrb_o   (axi.wstrb),
    .m_axi_wlast_o   (axi.wlast),
    .m_axi_wvalid_o  (axi.wvalid),
    .m_axi_wready_i  (axi.wready),
    .m_axi_bid_i     (axi.bid),
    .m_axi_bresp_i   (axi.bresp),
    .m_axi_bvalid_i  (axi.bvalid),
    .m_axi_bready_o  (axi.bready),
    .m_axi_arid_o    (axi.arid),
    .m_axi_araddr_o  (axi.araddr),
    .m_axi_arlen_o   (axi.arlen),
    .m_axi_arsize_o  (axi.arsize),
    .m_axi_arburst_o (axi.arburst),
    .m_axi_arcache_o (axi.arcache),
    .m_axi_arprot_o  (axi.arprot),
    .m_axi_arvalid_o (axi.arvalid),
    .m_axi_arready_i (axi.arready),
    .m_axi_rid_i     (axi.rid),
    .m_axi_rdata_i   (axi.rdata),
    .m_axi_rresp_i   (axi.rresp),
    .m_axi_rlast_i   (axi.rlast),
    .m_axi_rvalid_i  (axi.rvalid),
    .m_axi_rready_o  (axi.rready)
  );

  // ===========================================================================
  // Agents
  // ===========================================================================
  virtual mrn_rd_if rd_vif [NUM_RD];
  virtual mrn_wr_if wr_vif [NUM_WR];

  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_vif
    initial rd_vif[c] = rd[c];
  end

  for (genvar c = 0; c < NUM_WR; c++) begin : g_wr_vif
    initial wr_vif[c] = wr[c];
  end

  dma_mem     mem;
  axi_slave   slave;
  rd_client   readers [NUM_RD];
  wr_client   writers [NUM_WR];
  err_monitor errors;
  bit         running;
  int unsigned cycle;

  // sample at the edge, drive at the falling edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (running && rst_n) begin
      slave.sample();
      foreach (readers[c]) readers[c].sample();
      foreach (writers[c]) writers[c].sample();
      errors.sample();
    end
  end

  always @(negedge clk) begin
    if (running && rst_n) begin
      slave.drive();
      foreach (readers[c]) readers[c].drive();
      foreach (writers[c]) writers[c].drive();
    end
  end

  function automatic void quiet_all();
    slave.quiet();
    foreach (readers[c]) readers[c].quiet();
    foreach (writers[c]) writers[c].quiet();
  endfunction

  function automatic void start_all(int unsigned reads, int unsigned writes, int unsigned max_len,
                                    int unsigned max_beats);
    foreach (readers[c]) readers[c].start(c == RD_DESC ? 2 * reads : reads, max_len);
    foreach (writers[c]) writers[c].start(writes, max_beats);
  endfunction

  function automatic bit all_idle();
    bit idle;
    idle = 1;
    foreach (readers[c]) idle &= readers[c].idle();
    foreach (writers[c]) idle &= writers[c].idle();
    return idle;
  endfunction

  // Reset asserted at a falling edge: every agent drops its transactions, as
  // the memory side resets together with the block.
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    slave.drop();
    foreach (readers[c]) readers[c].drop();
    foreach (writers[c]) writers[c].drop();
    quiet_all();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_idle(int unsigned limit, string phase);
    int unsigned waited;
    waited = 0;
    while (!all_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!all_idle()) $error("dma tb: %s did not finish within %0d cycles", phase, limit);
    repeat (20) @(posedge clk);
    if (slave.expected_err.size() != 0) begin
      $error("dma tb: %s ended with %0d error log entries missing", phase,
             slave.expected_err.size());
    end
  endtask

  initial begin
    if ($test$plusargs("vcd")) begin
      $dumpfile("tb_dma.vcd");
      $dumpvars(0, tb);
    end
  end

  // A descriptor read may wait behind one burst of each other client, but not
  // behind their whole requests or a second memory round trip.
  function automatic void check_descriptor_latency(int unsigned limit);
    if (readers[RD_DESC].max_latency > limit) begin
      $error("dma tb: a descriptor read took %0d cycles, limit %0d", readers[RD_DESC].max_latency,
             limit);
    end
  endfunction

  // One LLR read of rate recovery alone, at a fixed latency with no
  // backpressure. The time runs from the request handshake to the last beat.
  task automatic measure_stream(int unsigned bytes, int unsigned latency);
    int unsigned cycles;
    readers[RD_RREC].steady = 1'b1;
    readers[RD_RREC].start(0, bytes);
    readers[RD_RREC].add_directed(RD_BASE, bytes);
    wait_idle(100000, "stream phase");
    cycles = readers[RD_RREC].last_beat - readers[RD_RREC].first_accept;
    $display("MEASURE dma RD_RREC read of %0d bytes at %0d-cycle latency: %0d cycles, %0.2f beats a cycle",
             bytes, latency, cycles, real'(bytes / BEAT_BYTES) / real'(cycles));
    readers[RD_RREC].steady = 1'b0;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    int unsigned reads;
    int unsigned writes;
    int unsigned cut;

    rst_n   = 1'b0;
    running = 1'b0;
    cycle   = 0;
    reads   = 40;
    writes  = 30;
    void'($value$plusargs("reads=%d", reads));
    void'($value$plusargs("writes=%d", writes));

    #1;
    mem   = new();
    slave = new(axi, mem);
    foreach (readers[c]) readers[c] = new(rd_vif[c], mem, c);
    foreach (writers[c]) writers[c] = new(wr_vif[c], mem, c);
    errors = new(err, slave);
    quiet_all();
    running = 1'b1;
    repeat (4) @(negedge clk);

    // short latency, requests from the first cycle after reset
    mem.draw_errors(3, 1);
    slave.configure(0, 24, 4, 40);
    start_all(reads, writes, 8192, 300);
    rst_n = 1'b1;
    wait_idle(400000, "short latency phase");

    // reset in mid-traffic
    start_all(reads, writes, 8192, 300);
    cut = pick(300, 1500);
    repeat (cut) @(posedge clk);
    apply_reset(pick(1, 4));
    $display("dma tb: reset after %0d cycles of traffic", cut);

    // long latency as in the throughput measurement
    mem.draw_errors(2, 1);
    slave.configure(90, 110, 8, 20);
    start_all(reads, writes, 8192, 300);
    wait_idle(800000, "long latency phase");
    $display("dma tb: longest descriptor read in the long latency phase %0d cycles",
             readers[RD_DESC].max_latency);
    check_descriptor_latency(150);

    // short transfers at long latency, to reach the outstanding limits
    mem.draw_errors(12, 6);
    slave.configure(90, 110, 2, 0);
    start_all(2 * reads, 2 * writes, 16, 1);
    wait_idle(800000, "short transfer phase");
    $display("dma tb: longest descriptor read in the short transfer phase %0d cycles",
             readers[RD_DESC].max_latency);
    check_descriptor_latency(150);

    // Descriptor reads hold five slots, one of them the second burst of a
    // read split at a 4 KB page, before a long LLR read asks for 12 bursts.
    // The LLR read may take only the 11 slots left.
    mem.draw_errors(0, 0);
    slave.configure(200, 200, 0, 0);
    slave.phase_rd_out = 0;
    readers[RD_DESC].start(0, 128);
    readers[RD_DESC].add_directed(RD_BASE + 3 * PAGE - 32, 128);
    for (int unsigned k = 0; k < 3; k++) begin
      readers[RD_DESC].add_directed(RD_BASE + 5 * PAGE + 64 * k, DESC_BYTES);
    end
    readers[RD_RREC].start(0, 4096);
    repeat (40) @(posedge clk);
    readers[RD_RREC].add_directed(RD_BASE + 8 * PAGE, 4096);
    wait_idle(20000, "slot limit phase");
    $display("dma tb: at most %0d reads outstanding in the slot limit phase",
             slave.phase_rd_out);
    if (slave.phase_rd_out != RD_LIMIT) begin
      $error("dma tb: the slot limit phase reached %0d reads outstanding, not %0d",
             slave.phase_rd_out, RD_LIMIT);
    end

    // Tag reads of up to four descriptors over a 4 KB page, 1 to 3
    // descriptors before it, with other reads beside them
    slave.configure(20, 60, 2, 20);
    readers[RD_DESC].start(0, 128);
    for (int unsigned ahead = 1; ahead <= 3; ahead++) begin
      for (int unsigned count = ahead + 1; count <= 4; count++) begin
        readers[RD_DESC].add_directed(RD_BASE + (ahead + 9) * PAGE - ahead * DESC_BYTES,
                                      count * DESC_BYTES);
      end
    end
    readers[RD_RREC].start(6, 2048);
    readers[RD_ENC].start(6, 512);
    wait_idle(40000, "page crossing phase");

    // LLR stream rate at the throughput measurement's latency
    mem.draw_errors(0, 0);
    slave.configure(100, 100, 0, 0);
    measure_stream(1024, 100);
    measure_stream(8192, 100);

    $display("dma tb: %0d reads and %0d writes on the bus, %0d and %0d with errors",
             slave.reads, slave.writes, slave.read_errors, slave.write_errors);
    $display("dma tb: at most %0d reads and %0d writes outstanding", slave.max_rd_out,
             slave.max_wr_out);
    foreach (readers[c]) begin
      $display("dma tb: read client %0d: %0d beats, %0d with errors", c, readers[c].beats,
               readers[c].err_beats);
    end
    foreach (writers[c]) begin
      $display("dma tb: write client %0d: %0d error responses", c, writers[c].err_rsps);
    end
    $display("dma tb: %0d error log entries", errors.entries);
    $display("dma tb: done after %0d cycles", cycle);
    $finish;
  end

endmodule
