// =============================================================================
// mrn_enc_xform.sv
// Polar transform x = u G_N, 64 bits a cycle
// =============================================================================

module mrn_enc_xform
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  job_t                in_job_i,
    input  code_t               in_code_i,
    input  logic                in_err_i,
    input  logic  [CYCLE_W-1:0] in_start_i,
    input  logic  [  MAX_N-1:0] in_u_i,

    output logic                out_valid_o,
    input  logic                out_ready_i,
    output job_t                out_job_o,
    output code_t               out_code_o,
    output logic                out_err_o,
    output logic  [CYCLE_W-1:0] out_start_o,
    output logic  [  MAX_N-1:0] out_x_o
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned WORDS = MAX_N / WORD_W;
  localparam int unsigned WORD_IW = $clog2(WORDS);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_WORD,
    ST_PAIR,
    ST_DONE
  } state_e;

  state_e               state_q;
  job_t                 job_q;
  code_t                code_q;
  logic                 err_q;
  logic   [CYCLE_W-1:0] start_q;
  logic   [ WORD_W-1:0] x_q        [WORDS];
  logic   [WORD_IW-1:0] index_q;
  logic   [        2:0] span_log_q;

  logic   [ NLOG_W-1:0] n_log;
  logic   [  WORD_IW:0] n_words;
  logic   [  WORD_IW:0] n_pairs;
  logic   [WORD_IW-1:0] low_word;
  logic   [WORD_IW-1:0] high_word;
  logic   [ WORD_W-1:0] word_out;
  logic                 last_span;

  assign n_log = code_q.n_log;
  assign n_words = (n_log >= NLOG_W'('d6)) ? (WORD_IW + 1)'('d1) << (n_log - NLOG_W'('d6))
                                         : (WORD_IW + 1)'('d1);
  assign n_pairs = n_words >> 1;

  // Butterflies inside one word
  function automatic logic [WORD_W-1:0] word_xform(logic [WORD_W-1:0] value);
    logic [WORD_W-1:0] bits;
    bits = value;
    for (int half = 1; half < WORD_W; half = half * 2) begin
      for (int i = 0; i < WORD_W; i++) begin
        if ((i % (2 * half)) < half) bits[i] = bits[i] ^ bits[i+half];
      end
    end
    return bits;
  endfunction

  // Pair p of span 2^s: low word is p with a zero inserted at bit s
  assign low_word  = WORD_IW'((({1'b0, index_q} >> span_log_q) << (span_log_q + 1)) |
                              ({1'b0, index_q} & ((WORD_IW + 1)'('d1) << span_log_q) - 1'b1));
  assign high_word = low_word + (WORD_IW'(1) << span_log_q);
  assign word_out = word_xform(x_q[index_q]);
  assign last_span = ((WORD_IW + 1)'('d2) << span_log_q) >= n_words;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  assign in_ready_o = (state_q == ST_IDLE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q    <= ST_IDLE;
      index_q    <= '0;
      span_log_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          index_q    <= '0;
          span_log_q <= '0;
          if (in_valid_i) state_q <= (in_code_i.bad || in_err_i) ? ST_DONE : ST_WORD;
        end
        ST_WORD: begin
          index_q <= index_q + 1'b1;
          if ((WORD_IW + 1)'(index_q) == n_words - 1'b1) begin
            index_q <= '0;
            state_q <= (n_words == 1) ? ST_DONE : ST_PAIR;
          end
        end
        ST_PAIR: begin
          index_q <= index_q + 1'b1;
          if ((WORD_IW + 1)'(index_q) == n_pairs - 1'b1) begin
            index_q    <= '0;
            span_log_q <= span_log_q + 1'b1;
            if (last_span) state_q <= ST_DONE;
          end
        end
        default: begin
          if (out_ready_i) state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if ((state_q == ST_IDLE) && in_valid_i) begin
      job_q   <= in_job_i;
      code_q  <= in_code_i;
      err_q   <= in_err_i;
      start_q <= in_start_i;
      for (int w = 0; w < WORDS; w++) x_q[w] <= in_u_i[WORD_W*w+:WORD_W];
    end else if (state_q == ST_WORD) begin
      x_q[index_q] <= word_out;
    end else if (state_q == ST_PAIR) begin
      x_q[low_word] <= x_q[low_word] ^ x_q[high_word];
    end
  end

  assign out_valid_o = (state_q == ST_DONE);
  assign out_job_o   = job_q;
  assign out_code_o  = code_q;
  assign out_err_o   = err_q;
  assign out_start_o = start_q;

  for (genvar w = 0; w < WORDS; w++) begin : g_out
    assign out_x_o[WORD_W*w+:WORD_W] = x_q[w];
  end

endmodule
