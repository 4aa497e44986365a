// =============================================================================
// mrn_ram_1r1w.sv
// One-read one-write RAM wrapper, registered read data
// =============================================================================

module mrn_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,

  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic [WIDTH-1:0]  wmask_i,

  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // ===========================================================================
  // Mapping
  // ===========================================================================
  // Up to 4,096 bits the array is kept in flip-flops. Larger arrays are tiled
  // from two-port macros, 16 or 32 bits wide and 256, 512 or 1,024 words deep,
  // with more rows of 1,024 words where DEPTH needs them.
  localparam int unsigned FLOP_BITS  = 4096;
  localparam bit          USE_FLOPS  = (WIDTH * DEPTH <= FLOP_BITS);
  localparam int unsigned MACRO_W    = (WIDTH <= 16) ? 16 : 32;
  localparam int unsigned MACRO_D    = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
  localparam int unsigned MACRO_A    = unsigned'($clog2(MACRO_D));
  localparam int unsigned COLS       = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int unsigned ROWS       = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int unsigned ROW_W      = (ROWS > 1) ? unsigned'($clog2(ROWS)) : 1;
  localparam int unsigned PAD_W      = COLS * MACRO_W;
  localparam bit          FULL_DEPTH = (DEPTH == (1 << ADDR_W));
  localparam bit          FULL_ROWS  = (ROWS == (1 << ROW_W));

  if (USE_FLOPS && FULL_DEPTH) begin : g_flops
    logic [WIDTH-1:0] mem_q [DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_o <= mem_q[raddr_i];
    end

  end else if (USE_FLOPS) begin : g_flops_decoded
    // The address range is wider than the array, so words are selected by
    // comparison and an address past the end writes nothing and reads zero.
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (we_i && waddr_i == ADDR_W'(i)) mem_q[i] <= (mem_q[i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

    always_comb begin
      read_word = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (raddr_i == ADDR_W'(i)) read_word = mem_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_o <= read_word;
    end

  end else begin : g_macros
    // A read of the word written in the same cycle returns undefined data,
    // because the macros have no conflict handling.
    logic [PAD_W-1:0]   wdata_pad;
    logic [PAD_W-1:0]   wmask_pad;
    logic [ROW_W-1:0]   wrow;
    logic [ROW_W-1:0]   rrow;
    logic [ROW_W-1:0]   rrow_q;
    logic [MACRO_A-1:0] wword;
    logic [MACRO_A-1:0] rword;
    logic [PAD_W-1:0]   row_data [ROWS];

    always_comb begin
      wdata_pad              = '0;
      wmask_pad              = '0;
      wdata_pad[WIDTH-1:0]   = wdata_i;
      wmask_pad[WIDTH-1:0]   = wmask_i;
    end

    if (ROWS > 1) begin : g_rows
      assign wrow  = waddr_i[ADDR_W-1:MACRO_A];
      assign rrow  = raddr_i[ADDR_W-1:MACRO_A];
      assign wword = waddr_i[MACRO_A-1:0];
      assign rword = raddr_i[MACRO_A-1:0];
    end else begin : g_one_row
      assign wrow  = '0;
      assign rrow  = '0;
      assign wword = MACRO_A'(waddr_i);
      assign rword = MACRO_A'(raddr_i);
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        mrn_ram_tile_2p #(
          .WIDTH (MACRO_W),
          .DEPTH (MACRO_D)
        ) u_tile (
          .clk_i   (clk_i),
          .we_i    (we_i && wrow == ROW_W'(unsigned'(row))),
          .waddr_i (wword),
          .wdata_i (wdata_pad[col*MACRO_W+:MACRO_W]),
          .wmask_i (wmask_pad[col*MACRO_W+:MACRO_W]),
          .re_i    (re_i && rrow == ROW_W'(unsigned'(row))),
          .raddr_i (rword),
          .rdata_o (row_data[row][col*MACRO_W+:MACRO_W])
        );
      end
    end

    // row of the last read
    always_ff @(posedge clk_i) begin
      if (re_i) rrow_q <= rrow;
    end

    if (FULL_ROWS) begin : g_row_index
      assign rdata_o = row_data[rrow_q][WIDTH-1:0];
    end else begin : g_row_decoded
      logic [WIDTH-1:0] row_word;

      always_comb begin
        row_word = '0;
        for (int unsigned row = 0; row < ROWS; row++) begin
          if (rrow_q == ROW_W'(row)) row_word = row_data[row][WIDTH-1:0];
        end
      end

      assign rdata_o = row_word;
    end
  end

endmodule
