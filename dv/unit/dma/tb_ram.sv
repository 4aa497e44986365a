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

module tb_fifo_case #(
  parameter int unsigned WIDTH = 128,
  parameter int unsigned DEPTH = 192,
  parameter bit          IN_RAM = 1,
  parameter int unsigned OPS   = 6000
) (
  input  logic clk,
  output logic done
);
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  if (IN_RAM) begin : g_ram
    mrn_fifo_ram #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH)
    ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_data_i   (in_data),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_data_o  (out_data)
    );
  end else begin : g_flops
    logic [$clog2(DEPTH + 1)-1:0] count;

    mrn_fifo #(
      .WIDTH   (WIDTH),
      .DEPTH   (DEPTH),
      .RESET_W (1)
    ) u_fifo (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (1'b0),
      .in_valid_i  (in_valid),
      .in_ready_o  (in_ready),
      .in_data_i   (in_data),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready),
      .out_data_o  (out_data),
      .count_o     (count)
    );
  end

  logic [WIDTH-1:0] model [$];
  int unsigned      fill_pct;
  int unsigned      drain_pct;
  int unsigned      popped;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int unsigned b = 0; b < WIDTH; b += 32) value = (value << 32) | WIDTH'($urandom);
    return value;
  endfunction

  // Phases of filling, draining and streaming at full rate, with every word
  // checked in order against a queue.
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          $error("fifo %0dx%0d: data out of an empty FIFO", DEPTH, WIDTH);
        end else begin
          if (out_data !== model[0]) begin
            $error("fifo %0dx%0d: read 0x%0h, expected 0x%0h", DEPTH, WIDTH, out_data, model[0]);
          end
          void'(model.pop_front());
        end
        popped++;
      end
      if (in_valid && in_ready) model.push_back(in_data);
    end
  end

  initial begin
    done      = 0;
    rst_n     = 0;
    in_valid  = 0;
    out_ready = 0;
    popped    = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    for (int unsigned op = 0; op < OPS; op++) begin
      if (op % 1000 == 0) begin
        case ((op / 1000) % 3)
          0:       begin fill_pct = 90;  drain_pct = 10;  end
          1:       begin fill_pct = 10;  drain_pct = 90;  end
          default: begin fill_pct = 100; drain_pct = 100; end
        endcase
      end
      @(negedge clk);
      in_valid  = ($urandom_range(99, 0) < fill_pct);
      in_data   = random_word();
      out_ready = ($urandom_range(99, 0) < drain_pct);
    end
    @(negedge clk);
    in_valid  = 0;
    out_ready = 1;
    repeat (DEPTH + 8) @(negedge clk);
    if (model.size() != 0) $error("fifo %0dx%0d: %0d words never came out", DEPTH, WIDTH, model.size());
    if (popped < OPS / 4) $error("fifo %0dx%0d: only %0d words out", DEPTH, WIDTH, popped);
    done = 1;
  end
endmodule

module tb_ram;
  logic       clk;
  logic [15:0] done;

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

  // depths and row counts that are not powers of two
  tb_ram_1r1w_case #(.WIDTH (24),  .DEPTH (168))  u_odd_2p   (.clk (clk), .done (done[8]));
  tb_ram_1r1w_case #(.WIDTH (8),   .DEPTH (2500)) u_rows_2p  (.clk (clk), .done (done[9]));
  tb_ram_1rw_case  #(.WIDTH (12),  .DEPTH (100))  u_odd_1p   (.clk (clk), .done (done[10]));
  tb_ram_1rw_case  #(.WIDTH (16),  .DEPTH (5000)) u_rows_1p  (.clk (clk), .done (done[11]));

  // FIFOs in macros and in flip-flops
  tb_fifo_case #(.WIDTH (128), .DEPTH (192), .IN_RAM (1)) u_fifo_ram  (.clk (clk), .done (done[12]));
  tb_fifo_case #(.WIDTH (40),  .DEPTH (20),  .IN_RAM (1)) u_fifo_flop (.clk (clk), .done (done[13]));
  tb_fifo_case #(.WIDTH (9),   .DEPTH (31),  .IN_RAM (0)) u_fifo_odd  (.clk (clk), .done (done[14]));
  tb_fifo_case #(.WIDTH (1),   .DEPTH (192), .IN_RAM (0)) u_fifo_flag (.clk (clk), .done (done[15]));

  initial begin
    wait (&done);
    $display("ram tb: done");
    $finish;
  end
endmodule
