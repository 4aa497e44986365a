// =============================================================================
// tb_ram.sv
// RAM wrapper testbench against a reference array
// =============================================================================

module tb_ram_1r1w_case #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 16,
  parameter int unsigned OPS   = 4000
) (
  input  logic clk,
  output logic done
);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0]  wdata;
  logic [WIDTH-1:0]  wmask;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0]  rdata;

  mrn_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_ram (
    .clk_i   (clk),
    .we_i    (we),
    .waddr_i (waddr),
    .wdata_i (wdata),
    .wmask_i (wmask),
    .re_i    (re),
    .raddr_i (raddr),
    .rdata_o (rdata)
  );

  logic [WIDTH-1:0] model [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               check;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int unsigned b = 0; b < WIDTH; b += 32) value = (value << 32) | WIDTH'($urandom);
    return value;
  endfunction

  // Every word is written in full first, then random masked writes and reads
  // go to different addresses in one cycle.
  initial begin
    done  = 0;
    we    = 0;
    re    = 0;
    check = 0;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      we       = 1;
      waddr    = ADDR_W'(a);
      wdata    = random_word();
      wmask    = '1;
      model[a] = wdata;
    end
    for (int unsigned op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (check && rdata !== expected) begin
        $error("ram 1r1w %0dx%0d: read 0x%0h, expected 0x%0h", DEPTH, WIDTH, rdata, expected);
      end
      re    = 1'($urandom);
      raddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      we    = 1'($urandom);
      waddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      if (re && we && waddr == raddr) we = 0;
      wdata = random_word();
      wmask = random_word();
      if (re) expected = model[raddr];
      check = check || re;
      if (we) model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
    end
    @(negedge clk);
    we   = 0;
    re   = 0;
    done = 1;
  end
endmodule

module tb_ram_1rw_case #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 16,
  parameter int unsigned OPS   = 4000
) (
  input  logic clk,
  output logic done
);
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0]  wdata;
  logic [WIDTH-1:0]  wmask;
  logic [WIDTH-1:0]  rdata;

  mrn_ram_1rw #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_ram (
    .clk_i   (clk),
    .en_i    (en),
    .we_i    (we),
    .addr_i  (addr),
    .wdata_i (wdata),
    .wmask_i (wmask),
    .rdata_o (rdata)
  );

  logic [WIDTH-1:0] model [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               check;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int unsigned b = 0; b < WIDTH; b += 32) value = (value << 32) | WIDTH'($urandom);
    return value;
  endfunction

  initial begin
    done  = 0;
    en    = 0;
    we    = 0;
    check = 0;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      @(negedge clk);
      en       = 1;
      we       = 1;
      addr     = ADDR_W'(a);
      wdata    = random_word();
      wmask    = '1;
      model[a] = wdata;
    end
    for (int unsigned op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (check && rdata !== expected) begin
        $error("ram 1rw %0dx%0d: read 0x%0h, expected 0x%0h", DEPTH, WIDTH, rdata, expected);
      end
      en    = 1'($urandom);
      we    = 1'($urandom);
      addr  = ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata = random_word();
      wmask = random_word();
      if (en && !we) expected = model[addr];
      check = check || (en && !we);
      if (en && we) model[addr] = (model[addr] & ~wmask) | (wdata & wmask);
    end
    @(negedge clk);
    en   = 0;
    done = 1;
  end
endmodule

module tb_ram;
  logic       clk;
  logic [7:0] done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // flip-flops, one macro row, width and depth tiling, partial tiles
  tb_ram_1r1w_case #(.WIDTH (8),   .DEPTH (512))  u_flop_2p  (.clk (clk), .done (done[0]));
  tb_ram_1r1w_case #(.WIDTH (6),   .DEPTH (8192)) u_deep_2p  (.clk (clk), .done (done[1]));
  tb_ram_1r1w_case #(.WIDTH (192), .DEPTH (32))   u_wide_2p  (.clk (clk), .done (done[2]));
  tb_ram_1r1w_case #(.WIDTH (40),  .DEPTH (1500)) u_tiled_2p (.clk (clk), .done (done[3]));
  tb_ram_1rw_case  #(.WIDTH (64),  .DEPTH (64))   u_flop_1p  (.clk (clk), .done (done[4]));
  tb_ram_1rw_case  #(.WIDTH (16),  .DEPTH (4096)) u_deep_1p  (.clk (clk), .done (done[5]));
  tb_ram_1rw_case  #(.WIDTH (100), .DEPTH (300))  u_wide_1p  (.clk (clk), .done (done[6]));
  tb_ram_1rw_case  #(.WIDTH (72),  .DEPTH (2500)) u_tiled_1p (.clk (clk), .done (done[7]));

  initial begin
    wait (&done);
    $display("ram tb: done");
    $finish;
  end
endmodule
