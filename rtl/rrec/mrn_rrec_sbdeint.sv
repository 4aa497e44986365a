// =============================================================================
// mrn_rrec_sbdeint.sv
// Subblock de-interleaver and fill, writes mother-code words
// =============================================================================

module mrn_rrec_sbdeint
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
  import mrn_tables_pkg::*;
#(
  parameter  int unsigned ACC_W  = 14,
  localparam int unsigned LANES  = LLR_PER_WORD,
  localparam int unsigned LANE_W = $clog2(LANES),
  localparam int unsigned WORDS  = MAX_N / LANES,
  localparam int unsigned ADDR_W = $clog2(WORDS)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // job
  input  logic                      start_i,
  input  logic                      hold_i,
  input  logic [NLOG_W-1:0]         n_log_i,
  input  rm_mode_e                  rm_mode_i,
  input  logic [ELEN_W-1:0]         e_len_i,

  // accumulator read port
  output logic                      rd_en_o,
  output logic [ADDR_W-1:0]         rd_addr_o,
  input  logic [LANES*ACC_W-1:0]    rd_data_i,

  // mother-code words
  output logic                      out_valid_o,
  output logic [ADDR_W-1:0]         out_addr_o,
  output logic [LANES*LLR_CH_W-1:0] out_data_o,

  output logic [1:0]                in_flight_o,
  output logic                      busy_o
);

  localparam int unsigned SUBBLOCKS = 32;
  localparam int unsigned SUB_W     = $clog2(SUBBLOCKS);
  localparam int unsigned POS_W     = MAX_N_LOG + 1;
  localparam int unsigned STEP_W    = 7;

  localparam logic [NLOG_W-1:0] SUB_LOG_BASE = NLOG_W'(5);
  localparam logic [NLOG_W-1:0] WORD_LOG     = NLOG_W'(4);

  localparam logic signed [LLR_CH_W-1:0] LLR_MAX  = LLR_CH_W'(2 ** (LLR_CH_W - 1) - 1);
  localparam logic signed [LLR_CH_W-1:0] LLR_MIN  = LLR_CH_W'(-(2 ** (LLR_CH_W - 1)));

  // ---------------------------------------------------------------------------
  // Job constants
  // ---------------------------------------------------------------------------
  // sub_log is log2 of the subblock size N/32. Below 16 a mother word holds
  // several subblocks, which are gathered one per step.
  logic [2:0]        sub_log_q;
  logic              small_q;
  logic [STEP_W-1:0] steps_q;
  logic [POS_W-1:0]  fill_lo_q;
  logic [POS_W-1:0]  fill_hi_q;
  rm_mode_e          rm_mode_q;

  logic [2:0]        sub_log;

  assign sub_log = 3'(n_log_i - SUB_LOG_BASE);

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      sub_log_q <= sub_log;
      small_q   <= (sub_log < 3'd4);
      steps_q   <= (sub_log < 3'd4) ? STEP_W'(SUBBLOCKS) : STEP_W'(1'b1) << (n_log_i - WORD_LOG);
      fill_lo_q <= (POS_W'(1'b1) << n_log_i) - POS_W'(e_len_i);
      fill_hi_q <= (e_len_i > ELEN_W'(MAX_N)) ? POS_W'(MAX_N) : POS_W'(e_len_i);
      rm_mode_q <= rm_mode_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequencer
  // ---------------------------------------------------------------------------
  logic              run_q;
  logic [STEP_W-1:0] step_q;
  logic              step_last;

  assign step_last = (step_q == steps_q - 1'b1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      run_q  <= 1'b1;
      step_q <= '0;
    end else if (run_q && !hold_i) begin
      step_q <= step_q + 1'b1;
      if (step_last) run_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Source word of a step
  // ---------------------------------------------------------------------------
  // Small subblocks: step s is mother subblock s, read from subblock position
  // SUB_INV(s) * size. Large subblocks: step w is mother word w.
  logic [SUB_W-1:0]    sub_mother;
  logic [SUB_W-1:0]    sub_source;
  logic [POS_W-1:0]    src_pos;
  logic [ADDR_W-1:0]   src_word;
  logic [ADDR_W-1:0]   dst_word;
  logic [LANE_W-1:0]   dst_lane;
  logic [ADDR_W-1:0]   word_in_sub;
  logic                dst_last;
  logic [LANES-1:0]    dst_mask;

  always_comb begin
    if (small_q) begin
      sub_mother  = SUB_W'(step_q);
      word_in_sub = '0;
    end else begin
      sub_mother  = SUB_W'(step_q >> (sub_log_q - 3'd4));
      word_in_sub = ADDR_W'(step_q) & ((ADDR_W'(1'b1) << (sub_log_q - 3'd4)) - 1'b1);
    end
    sub_source = SUB_INV[sub_mother];
    src_pos    = POS_W'(sub_source) << sub_log_q;
    src_word   = ADDR_W'(src_pos >> LANE_W) | word_in_sub;

    if (small_q) begin
      dst_word = ADDR_W'((POS_W'(sub_mother) << sub_log_q) >> LANE_W);
      dst_lane = LANE_W'(POS_W'(sub_mother) << sub_log_q);
      dst_last = ((dst_lane + ((LANE_W'(1'b1) << sub_log_q) - 1'b1)) == LANE_W'(LANES - 1));
      for (int unsigned i = 0; i < LANES; i++) begin
        dst_mask[i] = (i >= 32'(dst_lane)) && (i < 32'(dst_lane) + (32'd1 << sub_log_q));
      end
    end else begin
      dst_word = ADDR_W'(step_q);
      dst_lane = '0;
      dst_last = 1'b1;
      dst_mask = '1;
    end
  end

  assign rd_en_o   = run_q && !hold_i;
  assign rd_addr_o = src_word;

  // ---------------------------------------------------------------------------
  // Stage 1: clamp and fill
  // ---------------------------------------------------------------------------
  logic                c1_valid_q;
  logic [ADDR_W-1:0]   c1_src_word_q;
  logic [ADDR_W-1:0]   c1_dst_word_q;
  logic [LANE_W-1:0]   c1_rot_q;
  logic [LANES-1:0]    c1_mask_q;
  logic                c1_last_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) c1_valid_q <= 1'b0;
    else         c1_valid_q <= rd_en_o;
  end

  always_ff @(posedge clk_i) begin
    c1_src_word_q <= src_word;
    c1_dst_word_q <= dst_word;
    c1_rot_q      <= LANE_W'(src_pos) - dst_lane;
    c1_mask_q     <= dst_mask;
    c1_last_q     <= dst_last;
  end

  logic [LLR_CH_W-1:0] clamped [LANES];

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      logic signed [ACC_W-1:0] acc;
      logic [POS_W-1:0]        pos;
      acc = $signed(rd_data_i[ACC_W*i+:ACC_W]);
      pos = POS_W'({c1_src_word_q, LANE_W'(i)});
      if ((rm_mode_q == RM_PUNCT) && (pos < fill_lo_q)) begin
        clamped[i] = '0;
      end else if ((rm_mode_q == RM_SHORTEN) && (pos >= fill_hi_q)) begin
        clamped[i] = LLR_MAX;
      end else if (acc > ACC_W'(LLR_MAX)) begin
        clamped[i] = LLR_MAX;
      end else if (acc < ACC_W'(LLR_MIN)) begin
        clamped[i] = LLR_MIN;
      end else begin
        clamped[i] = acc[LLR_CH_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: rotate into the mother word
  // ---------------------------------------------------------------------------
  logic                c2_valid_q;
  logic [ADDR_W-1:0]   c2_dst_word_q;
  logic [LANE_W-1:0]   c2_rot_q;
  logic [LANES-1:0]    c2_mask_q;
  logic                c2_last_q;
  logic [LLR_CH_W-1:0] c2_data_q [LANES];
  logic [LLR_CH_W-1:0] gather_q [LANES];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) c2_valid_q <= 1'b0;
    else         c2_valid_q <= c1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    c2_dst_word_q <= c1_dst_word_q;
    c2_rot_q      <= c1_rot_q;
    c2_mask_q     <= c1_mask_q;
    c2_last_q     <= c1_last_q;
    for (int unsigned i = 0; i < LANES; i++) c2_data_q[i] <= clamped[i];
  end

  logic [LLR_CH_W-1:0] merged [LANES];

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      merged[i] = c2_mask_q[i] ? c2_data_q[LANE_W'(i)+c2_rot_q] : gather_q[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q) begin
      for (int unsigned i = 0; i < LANES; i++) gather_q[i] <= merged[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Output word
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) out_valid_o <= 1'b0;
    else         out_valid_o <= c2_valid_q && c2_last_q;
  end

  always_ff @(posedge clk_i) begin
    if (c2_valid_q && c2_last_q) begin
      out_addr_o <= c2_dst_word_q;
      for (int unsigned i = 0; i < LANES; i++) out_data_o[LLR_CH_W*i+:LLR_CH_W] <= merged[i];
    end
  end

  assign in_flight_o = 2'(c1_valid_q) + 2'(c2_valid_q) + 2'(out_valid_o);
  assign busy_o      = run_q || c1_valid_q || c2_valid_q || out_valid_o;

endmodule
