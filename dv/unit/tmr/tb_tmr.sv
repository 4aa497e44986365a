// =============================================================================
// tb_tmr.sv
// Reset and load test of the voted register and array
// =============================================================================

module tb_tmr;

  localparam int unsigned ROUNDS = 800;
  localparam int unsigned REGS   = 4;
  localparam int unsigned DEPTH  = 3;
  localparam int unsigned ADDR_W = 2;

  // loads of a reset sequence
  typedef enum int unsigned {
    LOAD_NONE,
    LOAD_FIRST,
    LOAD_LAST,
    LOAD_BOTH,
    LOAD_RANDOM
  } reset_load_e;

  // loads of one cycle
  typedef enum int unsigned {
    CYCLE_HOLD,
    CYCLE_LOAD,
    CYCLE_RANDOM
  } cycle_load_e;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic [REGS-1:0]   en = '0;
  logic [3:0]        d [REGS] = '{default: '0};
  logic              we = 1'b0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [3:0]        wdata = '0;
  logic [3:0]        wmask = '0;
  logic              re = 1'b0;
  logic [ADDR_W-1:0] raddr = '0;

  always #5 clk = ~clk;

  // ===========================================================================
  // Registers and array, each in both builds
  // ===========================================================================
  tb_tmr_reg_pair #(
    .WIDTH    (1),
    .HAS_RESET(1'b0)
  ) u_bit_plain (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i  (en[0]),
    .d_i   (d[0][0])
  );

  tb_tmr_reg_pair #(
    .WIDTH      (1),
    .HAS_RESET  (1'b1),
    .RESET_VALUE(1'b1)
  ) u_bit_reset (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i  (en[1]),
    .d_i   (d[1][0])
  );

  // The copies of a register without reset take RESET_VALUE in reset on the
  // voted build, so a value other than zero is used.
  tb_tmr_reg_pair #(
    .WIDTH      (4),
    .HAS_RESET  (1'b0),
    .RESET_VALUE(4'h9)
  ) u_word_plain (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i  (en[2]),
    .d_i   (d[2])
  );

  tb_tmr_reg_pair #(
    .WIDTH      (4),
    .HAS_RESET  (1'b1),
    .RESET_VALUE(4'h6)
  ) u_word_reset (
    .clk_i (clk),
    .rst_ni(rst_n),
    .en_i  (en[3]),
    .d_i   (d[3])
  );

  tb_tmr_ram_pair #(
    .WIDTH(4),
    .DEPTH(DEPTH)
  ) u_ram (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .we_i   (we),
    .waddr_i(waddr),
    .wdata_i(wdata),
    .wmask_i(wmask),
    .re_i   (re),
    .raddr_i(raddr)
  );

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int unsigned first_loads;
  int unsigned last_loads;
  int unsigned after_loads;
  int unsigned long_resets;

  // Inputs of the next edge, set between edges. A forced load writes and
  // reads the array with a full mask.
  task automatic step(input bit reset, input cycle_load_e load);
    @(negedge clk);
    rst_n = !reset;
    for (int unsigned r = 0; r < REGS; r++) begin
      en[r] = (load == CYCLE_LOAD) || (load == CYCLE_RANDOM && $urandom_range(2, 0) == 0);
      d[r]  = 4'($urandom);
    end
    we    = (load == CYCLE_LOAD) || (load == CYCLE_RANDOM && $urandom_range(1, 0) == 0);
    waddr = ADDR_W'($urandom_range(DEPTH, 0));
    wdata = 4'($urandom);
    wmask = (load == CYCLE_LOAD || $urandom_range(1, 0) == 0) ? 4'hF : 4'($urandom);
    re    = (load == CYCLE_LOAD) || (load == CYCLE_RANDOM && $urandom_range(1, 0) == 0);
    raddr = (load == CYCLE_LOAD) ? waddr : ADDR_W'($urandom_range(DEPTH, 0));
  endtask

  task automatic reset_sequence();
    int unsigned lengths[5] = '{1, 1, 2, 3, 6};
    int unsigned length = lengths[$urandom_range(4, 0)];
    reset_load_e kind = reset_load_e'($urandom_range(4, 0));

    if (length > 1) long_resets++;
    for (int unsigned c = 0; c < length; c++) begin
      bit          first = (c == 0);
      bit          last = (c == length - 1);
      cycle_load_e load;
      case (kind)
        LOAD_NONE:  load = CYCLE_HOLD;
        LOAD_FIRST: load = first ? CYCLE_LOAD : CYCLE_HOLD;
        LOAD_LAST:  load = last ? CYCLE_LOAD : CYCLE_HOLD;
        LOAD_BOTH:  load = (first || last) ? CYCLE_LOAD : CYCLE_HOLD;
        default:    load = CYCLE_RANDOM;
      endcase
      if (first && !last && load == CYCLE_LOAD) first_loads++;
      if (last && load == CYCLE_LOAD) last_loads++;
      step(1'b1, load);
    end
  endtask

  // ===========================================================================
  // Sequence and result
  // ===========================================================================
  initial begin
    int unsigned errors;

    step(1'b1, CYCLE_HOLD);
    step(1'b1, CYCLE_HOLD);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      if ($urandom_range(1, 0) == 0) begin
        step(1'b0, CYCLE_LOAD);
        after_loads++;
      end
      repeat ($urandom_range(12, 0)) step(1'b0, CYCLE_RANDOM);
      reset_sequence();
    end
    step(1'b0, CYCLE_HOLD);
    step(1'b0, CYCLE_HOLD);

    errors = u_bit_plain.errors + u_bit_reset.errors + u_word_plain.errors +
             u_word_reset.errors + u_ram.errors;
    $display("tmr tb: %0d resets (%0d of several cycles), loads in %0d first and %0d last reset cycles and %0d first cycles after reset",
             ROUNDS, long_resets, first_loads, last_loads, after_loads);
    $display("tmr tb: %0d and %0d loads in reset kept, %0d and %0d reset values, %0d read words, %0d written in reset",
             u_bit_plain.kept_loads, u_word_plain.kept_loads, u_bit_reset.reset_values,
             u_word_reset.reset_values, u_ram.compares, u_ram.reset_reads);

    if (u_bit_plain.kept_loads == 0 || u_word_plain.kept_loads == 0 ||
        u_bit_reset.reset_values == 0 || u_word_reset.reset_values == 0 ||
        u_ram.reset_reads == 0 || first_loads == 0 || last_loads == 0 || after_loads == 0) begin
      $error("tmr tb: a reset case was not reached");
      errors++;
    end
    if (errors != 0) $fatal(1, "tmr tb: %0d errors", errors);
    $display("tmr tb: done");
    $finish;
  end

endmodule
