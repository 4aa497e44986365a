// =============================================================================
// mrn_tmr_ram_fv.sv
// Proof harness of the voted flip-flop array
// =============================================================================

module mrn_tmr_ram_fv #(
  parameter int unsigned  WIDTH  = 2,
  parameter int unsigned  DEPTH  = 3,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned REGS   = DEPTH + 1,
  localparam int unsigned COPIES = 3 * REGS
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              we_i,
  input logic [ADDR_W-1:0] waddr_i,
  input logic [WIDTH-1:0]  wdata_i,
  input logic [WIDTH-1:0]  wmask_i,
  input logic              re_i,
  input logic [ADDR_W-1:0] raddr_i,

  input logic [REGS-1:0][2:0][WIDTH-1:0] flip_i
);

  logic [WIDTH-1:0] rdata;
  logic             upset;

  mrn_tmr_ram #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .TRIPLE(1'b1)
  ) u_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .we_i   (we_i),
    .waddr_i(waddr_i),
    .wdata_i(wdata_i),
    .wmask_i(wmask_i),
    .re_i   (re_i),
    .raddr_i(raddr_i),
    .rdata_o(rdata),
    .upset_o(upset)
  );

  // ===========================================================================
  // Copies and upsets
  // ===========================================================================
  // Registers 0 to DEPTH-1 are the words and register DEPTH is the read data.
  logic [REGS-1:0][WIDTH-1:0]      voted;
  logic [REGS-1:0][2:0][WIDTH-1:0] copy;
  logic [REGS-1:0][2:0][WIDTH-1:0] flip_last;
  logic [COPIES-1:0]               flipped;
  logic [COPIES-1:0]               flipped_last;

  for (genvar r = 0; r < REGS; r++) begin : g_reg
    if (r < DEPTH) begin : g_word
      assign voted[r] = u_ram.word[r];

      for (genvar c = 0; c < 3; c++) begin : g_copy
        assign copy[r][c] = u_ram.g_word[r].u_word.g_triple.copy[c];
        assign u_ram.g_word[r].u_word.g_triple.g_copy[c].u_copy.flip = flip_i[r][c];
      end
    end else begin : g_read
      assign voted[r] = rdata;

      for (genvar c = 0; c < 3; c++) begin : g_copy
        assign copy[r][c] = u_ram.u_read.g_triple.copy[c];
        assign u_ram.u_read.g_triple.g_copy[c].u_copy.flip = flip_i[r][c];
      end
    end

    for (genvar c = 0; c < 3; c++) begin : g_flip
      assign flipped[3*r+c] = (flip_i[r][c] != '0);
    end
  end

  logic reset_write_last;

  always_ff @(posedge clk_i) begin
    flip_last        <= flip_i;
    flipped_last     <= flipped;
    reset_write_last <= !rst_ni && we_i;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // At most one copy in the whole array is upset in a cycle, in any number of
  // its bits, and nothing flips while reset is asserted.
  assume property (@(posedge clk_i) (flipped & (flipped - 1'b1)) == '0);
  assume property (@(posedge clk_i) rst_ni || (flipped == '0));

  // ===========================================================================
  // Reference array
  // ===========================================================================
  // The words have no functional reset. A bit is compared once it has been
  // written, in reset or after it, and a reset cycle without a write to its
  // word leaves it undefined. An address past the end reads zero.
  logic [DEPTH-1:0][WIDTH-1:0] model_word;
  logic [DEPTH-1:0][WIDTH-1:0] model_known = '0;
  logic [WIDTH-1:0]            model_rdata;
  logic [WIDTH-1:0]            rdata_known = '0;
  logic [WIDTH-1:0]            read_word;
  logic [WIDTH-1:0]            read_known;

  always_comb begin
    read_word  = '0;
    read_known = '1;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (32'(raddr_i) == i) begin
        read_word  = model_word[i];
        read_known = model_known[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (we_i && (32'(waddr_i) == i)) begin
        model_word[i] <= (model_word[i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end
    if (re_i) model_rdata <= read_word;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (we_i && (32'(waddr_i) == i)) begin
        model_known[i] <= model_known[i] | wmask_i;
      end else if (!rst_ni) begin
        model_known[i] <= '0;
      end
    end
    if (re_i) begin
      rdata_known <= read_known;
    end else if (!rst_ni) begin
      rdata_known <= '0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_rdata : assert property (@(posedge clk_i) !started_q || (((rdata ^ model_rdata) & rdata_known) == '0));

  for (genvar i = 0; i < DEPTH; i++) begin : g_word_check
    a_word : assert property (@(posedge clk_i)
      !started_q || (((voted[i] ^ model_word[i]) & model_known[i]) == '0));
  end

  for (genvar r = 0; r < REGS; r++) begin : g_copy_check
    for (genvar c = 0; c < 3; c++) begin : g_copy
      a_copy : assert property (@(posedge clk_i)
        !started_q || (copy[r][c] == (voted[r] ^ flip_last[r][c])));
    end
  end

  a_upset_flip : assert property (@(posedge clk_i) !started_q || (upset == (flipped_last != '0)));

  // ===========================================================================
  // Reachability
  // ===========================================================================
  c_word_upset_read : cover property (@(posedge clk_i)
    started_q && rst_ni && re_i && (rdata_known == '1) && (flipped_last[2:0] != '0));

  c_read_upset : cover property (@(posedge clk_i)
    started_q && rst_ni && (rdata_known == '1) && (flipped_last[3*DEPTH+:3] != '0));

  c_reset_write : cover property (@(posedge clk_i)
    started_q && rst_ni && re_i && (raddr_i == '0) && (model_known[0] == '1) && reset_write_last);

  c_upset_write : cover property (@(posedge clk_i)
    started_q && rst_ni && we_i && (waddr_i == '0) && (flipped_last[2:0] != '0));

endmodule
