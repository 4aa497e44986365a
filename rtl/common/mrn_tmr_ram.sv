// =============================================================================
// mrn_tmr_ram.sv
// Flip-flop array of voted words, registered read data
// =============================================================================

module mrn_tmr_ram #(
  parameter int unsigned  WIDTH  = 32,
  parameter int unsigned  DEPTH  = 16,
  parameter bit           TRIPLE = mrn_cfg_pkg::TRIPLE_STATE,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic [WIDTH-1:0]  wmask_i,

  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o,

  output logic              upset_o
);

  logic [WIDTH-1:0] word       [DEPTH];
  logic [WIDTH-1:0] word_next  [DEPTH];
  logic [DEPTH-1:0] word_write;
  logic [DEPTH-1:0] word_upset;
  logic [WIDTH-1:0] read_word;
  logic             read_upset;

  // ===========================================================================
  // Words
  // ===========================================================================
  // An address past the end writes nothing and reads zero.
  for (genvar i = 0; i < DEPTH; i++) begin : g_word
    assign word_write[i] = we_i && (waddr_i == ADDR_W'(unsigned'(i)));
    assign word_next[i]  = (word[i] & ~wmask_i) | (wdata_i & wmask_i);

    mrn_tmr_reg #(
      .WIDTH     (WIDTH),
      .TRIPLE    (TRIPLE),
      .HAS_RESET (1'b0)
    ) u_word (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (word_write[i]),
      .d_i    (word_next[i]),
      .q_o    (word[i]),
      .upset_o(word_upset[i])
    );
  end

  // ===========================================================================
  // Read port
  // ===========================================================================
  always_comb begin
    read_word = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (raddr_i == ADDR_W'(i)) read_word = word[i];
    end
  end

  mrn_tmr_reg #(
    .WIDTH     (WIDTH),
    .TRIPLE    (TRIPLE),
    .HAS_RESET (1'b0)
  ) u_read (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (re_i),
    .d_i    (read_word),
    .q_o    (rdata_o),
    .upset_o(read_upset)
  );

  assign upset_o = |word_upset || read_upset;

endmodule
