// =============================================================================
// mrn_rrec_pack.sv
// Packs LLR chunks into aligned 16-LLR words
// =============================================================================

module mrn_rrec_pack
  import mrn_pkg::*;
#(
  localparam int unsigned LANES  = LLR_PER_WORD,
  localparam int unsigned CNT_W  = $clog2(LANES + 1),
  localparam int unsigned LANE_W = $clog2(LANES),
  localparam int unsigned WIDX_W = 10
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,

  // job start, preload of leading zero lanes
  input  logic                       start_i,
  input  logic [LANE_W-1:0]          start_lanes_i,
  input  logic [WIDX_W-1:0]          start_word_i,

  // chunk of cnt LLRs in lanes 0 upwards
  input  logic                       in_valid_i,
  input  logic [CNT_W-1:0]           in_cnt_i,
  input  logic [LANES*LLR_CH_W-1:0]  in_data_i,
  input  logic                       flush_i,

  output logic                       out_valid_o,
  output logic [WIDX_W-1:0]          out_word_o,
  output logic [LANES*LLR_CH_W-1:0]  out_data_o
);

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // Lanes at and above fill_q hold zero, so a flushed word carries zeros.
  logic [LLR_CH_W-1:0] win_q [LANES];
  logic [LANE_W-1:0]   fill_q;
  logic [WIDX_W-1:0]   word_q;

  logic [LLR_CH_W-1:0] merged [2*LANES];
  logic [CNT_W:0]      total;
  logic                emit;
  logic                emit_flush;

  always_comb begin
    for (int unsigned i = 0; i < 2 * LANES; i++) merged[i] = '0;
    for (int unsigned i = 0; i < LANES; i++) merged[i] = win_q[i];
    if (in_valid_i) begin
      for (int unsigned i = 0; i < LANES; i++) begin
        if (CNT_W'(i) < in_cnt_i) merged[32'(fill_q)+i] = in_data_i[LLR_CH_W*i+:LLR_CH_W];
      end
    end
  end

  assign total      = (CNT_W + 1)'(fill_q) + (in_valid_i ? (CNT_W + 1)'(in_cnt_i) : '0);
  assign emit       = (total >= (CNT_W + 1)'(LANES));
  assign emit_flush = flush_i && !emit && (total != '0);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_q <= '0;
      word_q <= '0;
      for (int unsigned i = 0; i < LANES; i++) win_q[i] <= '0;
    end else if (start_i) begin
      fill_q <= start_lanes_i;
      word_q <= start_word_i;
      for (int unsigned i = 0; i < LANES; i++) win_q[i] <= '0;
    end else if (emit) begin
      fill_q <= LANE_W'(total - (CNT_W + 1)'(LANES));
      word_q <= word_q + 1'b1;
      for (int unsigned i = 0; i < LANES; i++) win_q[i] <= merged[LANES+i];
    end else if (emit_flush) begin
      fill_q <= '0;
      word_q <= word_q + 1'b1;
      for (int unsigned i = 0; i < LANES; i++) win_q[i] <= '0;
    end else begin
      fill_q <= LANE_W'(total);
      for (int unsigned i = 0; i < LANES; i++) win_q[i] <= merged[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Output word
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= !start_i && (emit || emit_flush);
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit || emit_flush) begin
      out_word_o <= word_q;
      for (int unsigned i = 0; i < LANES; i++) out_data_o[LLR_CH_W*i+:LLR_CH_W] <= merged[i];
    end
  end

endmodule
