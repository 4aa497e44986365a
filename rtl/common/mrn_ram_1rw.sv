// =============================================================================
// mrn_ram_1rw.sv
// Single-port RAM wrapper, registered read data
// =============================================================================

module mrn_ram_1rw #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  input  logic [WIDTH-1:0]  wmask_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // ===========================================================================
  // Mapping
  // ===========================================================================
  // Up to 4,096 bits the array is kept in flip-flops. Larger arrays are tiled
  // from 64-bit single-port macros of 256 to 2,048 words, with more rows of
  // 2,048 words where DEPTH needs them.
  localparam int unsigned FLOP_BITS  = 4096;
  localparam bit          USE_FLOPS  = (WIDTH * DEPTH <= FLOP_BITS);
  localparam int unsigned MACRO_W    = 64;
  localparam int unsigned MACRO_D    = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 :
                                       (DEPTH <= 1024) ? 1024 : 2048;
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
      if (en_i && we_i) mem_q[addr_i] <= (mem_q[addr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) rdata_o <= mem_q[addr_i];
    end

  end else if (USE_FLOPS) begin : g_flops_decoded
    // The address range is wider than the array, so words are selected by
    // comparison and an address past the end writes nothing and reads zero.
    logic [WIDTH-1:0] mem_q [DEPTH];
    logic [WIDTH-1:0] read_word;

    always_ff @(posedge clk_i) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (en_i && we_i && addr_i == ADDR_W'(i)) begin
          mem_q[i] <= (mem_q[i] & ~wmask_i) | (wdata_i & wmask_i);
        end
      end
    end

    always_comb begin
      read_word = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (addr_i == ADDR_W'(i)) read_word = mem_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) rdata_o <= read_word;
    end

  end else begin : g_macros
    logic [PAD_W-1:0]   wdata_pad;
    logic [PAD_W-1:0]   wmask_pad;
    logic [ROW_W-1:0]   row;
    logic [ROW_W-1:0]   row_q;
    logic [MACRO_A-1:0] word;
    logic [PAD_W-1:0]   row_data [ROWS];

    always_comb begin
      wdata_pad              = '0;
      wmask_pad              = '0;
      wdata_pad[WIDTH-1:0]   = wdata_i;
      wmask_pad[WIDTH-1:0]   = wmask_i;
    end

    if (ROWS > 1) begin : g_rows
      assign row  = addr_i[ADDR_W-1:MACRO_A];
      assign word = addr_i[MACRO_A-1:0];
    end else begin : g_one_row
      assign row  = '0;
      assign word = MACRO_A'(addr_i);
    end

    for (genvar index = 0; index < ROWS; index++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        mrn_ram_tile_1p #(
          .WIDTH (MACRO_W),
          .DEPTH (MACRO_D)
        ) u_tile (
          .clk_i   (clk_i),
          .en_i    (en_i && row == ROW_W'(unsigned'(index))),
          .we_i    (we_i),
          .addr_i  (word),
          .wdata_i (wdata_pad[col*MACRO_W+:MACRO_W]),
          .wmask_i (wmask_pad[col*MACRO_W+:MACRO_W]),
          .rdata_o (row_data[index][col*MACRO_W+:MACRO_W])
        );
      end
    end

    // row of the last read
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) row_q <= row;
    end

    if (FULL_ROWS) begin : g_row_index
      assign rdata_o = row_data[row_q][WIDTH-1:0];
    end else begin : g_row_decoded
      logic [WIDTH-1:0] row_word;

      always_comb begin
        row_word = '0;
        for (int unsigned index = 0; index < ROWS; index++) begin
          if (row_q == ROW_W'(index)) row_word = row_data[index][WIDTH-1:0];
        end
      end

      assign rdata_o = row_word;
    end
  end

endmodule
