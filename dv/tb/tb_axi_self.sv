// =============================================================================
// tb_axi_self.sv
// Self-test of the AXI memory slave with a small master
// =============================================================================

module tb_axi_self;
  import mrn_tb_pkg::*;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned cycle = 0;

  always #6.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  mrn_tb_axi_if axi (
    .clk  (clk),
    .rst_n(rst_n),
    .cycle(cycle)
  );

  mrn_tb_axi_mem memory;
  semaphore      ar_lock;
  semaphore      aw_lock;
  mailbox #(bit [128:0]) r_box[4];
  mailbox #(bit [1:0])   b_box[4];
  int unsigned   checked;
  logic          rready_q;
  logic          bready_q;

  assign axi.rready = rst_n & rready_q;
  assign axi.bready = rst_n & bready_q;

  // ===========================================================================
  // Master channels
  // ===========================================================================
  task automatic master_idle();
    axi.arvalid <= 1'b0;
    axi.awvalid <= 1'b0;
    axi.wvalid  <= 1'b0;
    rready_q    <= 1'b0;
    bready_q    <= 1'b0;
    axi.arsize  <= 3'd4;
    axi.awsize  <= 3'd4;
    axi.arburst <= 2'b01;
    axi.awburst <= 2'b01;
    axi.arcache <= '0;
    axi.awcache <= '0;
    axi.arprot  <= '0;
    axi.awprot  <= '0;
  endtask

  task automatic write_burst(int id, bit [31:0] addr, int beats, const ref bit [127:0] data[16],
                             output bit [1:0] resp);
    aw_lock.get();
    axi.awvalid <= 1'b1;
    axi.awid    <= id[3:0];
    axi.awaddr  <= addr;
    axi.awlen   <= 8'(beats - 1);
    do @(posedge clk); while (axi.awready !== 1'b1);
    axi.awvalid <= 1'b0;
    for (int k = 0; k < beats; k++) begin
      axi.wvalid <= 1'b1;
      axi.wdata  <= data[k];
      axi.wstrb  <= '1;
      axi.wlast  <= (k == beats - 1);
      do @(posedge clk); while (axi.wready !== 1'b1);
    end
    axi.wvalid <= 1'b0;
    aw_lock.put();
    b_box[id].get(resp);
  endtask

  task automatic read_burst(int id, bit [31:0] addr, int beats, ref bit [127:0] data[16]);
    bit [128:0] beat;
    ar_lock.get();
    axi.arvalid <= 1'b1;
    axi.arid    <= id[3:0];
    axi.araddr  <= addr;
    axi.arlen   <= 8'(beats - 1);
    do @(posedge clk); while (axi.arready !== 1'b1);
    axi.arvalid <= 1'b0;
    ar_lock.put();
    for (int k = 0; k < beats; k++) begin
      r_box[id].get(beat);
      data[k] = beat[127:0];
      if (beat[128] != (k == beats - 1)) tb_error("RLAST on the wrong beat");
    end
  endtask

  task automatic collector();
    forever begin
      @(posedge clk);
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1) r_box[axi.rid].put({axi.rlast, axi.rdata});
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1) b_box[axi.bid].put(axi.bresp);
      rready_q <= ($urandom_range(3, 0) != 0);
      bready_q <= ($urandom_range(3, 0) != 0);
    end
  endtask

  // ===========================================================================
  // Traffic per ID
  // ===========================================================================
  task automatic id_traffic(int id, int count);
    bit [127:0] wdata[16];
    bit [127:0] rdata[16];
    bit [1:0]   resp;
    for (int n = 0; n < count; n++) begin
      int        beats = $urandom_range(16, 1);
      bit [31:0] addr  = 32'h1000_0000 + 32'h1000 * id + 16 * $urandom_range(255 - beats, 0);
      foreach (wdata[k]) wdata[k] = {$urandom, $urandom, $urandom, $urandom};
      write_burst(id, addr, beats, wdata, resp);
      if (resp != RESP_OKAY) tb_error("unexpected write error");
      read_burst(id, addr, beats, rdata);
      for (int k = 0; k < beats; k++)
        if (rdata[k] !== wdata[k])
          tb_error($sformatf("id %0d addr 0x%08h beat %0d read back differs", id, addr, k));
      checked++;
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    bit [127:0] rdata[16];
    bit [127:0] wdata[16];
    bit [1:0]   resp;
    int         seed;

    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    ar_lock = new(1);
    aw_lock = new(1);
    foreach (r_box[i]) r_box[i] = new();
    foreach (b_box[i]) b_box[i] = new();
    memory = new(axi);
    memory.latency = 30;
    memory.set_backpressure(4, 40);
    master_idle();
    memory.run();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      collector();
    join_none

    // reordered traffic on four IDs
    fork
      id_traffic(0, 20);
      id_traffic(1, 20);
      id_traffic(2, 20);
      id_traffic(3, 20);
    join
    // simultaneous reads on four IDs
    repeat (10) begin
      fork
        begin
          bit [127:0] data[16];
          read_burst(0, 32'h1000_0000, 4, data);
        end
        begin
          bit [127:0] data[16];
          read_burst(1, 32'h1000_1000, 4, data);
        end
        begin
          bit [127:0] data[16];
          read_burst(2, 32'h1000_2000, 4, data);
        end
        begin
          bit [127:0] data[16];
          read_burst(3, 32'h1000_3000, 4, data);
        end
      join
    end
    if (memory.reorders == 0) tb_error("no response was reordered across IDs");

    // injected errors by range and by transaction
    memory.add_err_range(32'h2000_0000, 32'h2000_00FF, RESP_DECERR, 1'b1, 1'b1);
    read_burst(1, 32'h2000_0040, 2, rdata);
    write_burst(2, 32'h2000_0080, 1, wdata, resp);
    if (resp != RESP_DECERR) tb_error("write range error not returned");
    memory.wr_err_count[3] = 1;
    memory.wr_err_resp[3]  = RESP_SLVERR;
    write_burst(3, 32'h3000_0000, 1, wdata, resp);
    if (resp != RESP_SLVERR) tb_error("write injected error not returned");
    write_burst(3, 32'h3000_0000, 1, wdata, resp);
    if (resp != RESP_OKAY) tb_error("second write should succeed");

    // reset with a read outstanding drops it
    ar_lock.get();
    axi.arvalid <= 1'b1;
    axi.arid    <= 4'd2;
    axi.araddr  <= 32'h1000_2000;
    axi.arlen   <= 8'd3;
    do @(posedge clk); while (axi.arready !== 1'b1);
    axi.arvalid <= 1'b0;
    ar_lock.put();
    rst_n <= 1'b0;
    repeat (60) begin
      @(posedge clk);
      if (axi.rvalid === 1'b1 && rst_n === 1'b0) tb_error("RVALID in reset");
    end
    rst_n <= 1'b1;
    repeat (60) begin
      @(posedge clk);
      if (axi.rvalid === 1'b1) tb_error("dropped read answered after reset");
    end

    $display("TB: %0d bursts checked, read outstanding max %0d, reorders %0d", checked,
             memory.rd_outstanding_max, memory.reorders);
    if (tb_errors == 0 && checked == 80) $display("TEST axi_self PASS");
    else begin
      $display("TEST axi_self FAIL (%0d errors)", tb_errors);
      $error("axi_self failed");
    end
    $finish;
  end

endmodule
