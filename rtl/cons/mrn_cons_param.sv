// =============================================================================
// mrn_cons_param.sv
// Code parameter derivation and limit check
// =============================================================================

module mrn_cons_param
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input logic clk_i,

    // Held for two cycles, the outputs follow a cycle later and the prefix
    // limit two cycles later
    input logic              capture_i,
    input logic [       3:0] op_i,
    input logic [ALEN_W-1:0] a_len_i,
    input logic [ELEN_W-1:0] e_len_i,

    output code_t              code_o,
    output logic  [KLEN_W-1:0] sel_total_o,
    output logic  [KLEN_W-1:0] pf_limit_o
);

  localparam int unsigned CL2_W = 4;
  localparam int unsigned WIDE_W = ELEN_W + 5;

  logic                  is_dci;
  logic                  is_bch;
  logic                  is_uci;
  logic                  is_valid;
  logic                  uci_pc;
  logic     [       4:0] crc_len;
  logic     [KLEN_W-1:0] k_len;
  logic     [       2:0] n_pc;
  logic                  n_pc_wm;
  logic     [NLOG_W-1:0] n_max;
  logic                  a_ok;
  logic                  e_ok;

  logic     [ELEN_W-1:0] e_minus_1;
  logic     [ CL2_W-1:0] cl2_e;
  logic     [ CL2_W-1:0] cl2_e_q;
  logic     [KLEN_W-1:0] k_minus_1;
  logic     [ CL2_W-1:0] cl2_k;
  logic     [ CL2_W-1:0] cl2_k_q;
  logic                  rate_low_q;
  logic     [ CL2_W-1:0] n1;
  logic     [ CL2_W-1:0] n2;
  logic     [ CL2_W-1:0] n_sel;
  logic     [NLOG_W-1:0] n_log;
  logic     [NLOG_W-1:0] n_log_q;
  logic     [WIDE_W-1:0] e_x16;
  logic     [WIDE_W-1:0] e_x9;
  logic     [WIDE_W-1:0] k_x16;
  logic     [WIDE_W-1:0] pow_x9;
  logic     [WIDE_W-1:0] e_x7;
  logic     [  ELEN_W:0] n_full;
  rm_mode_e              rm_mode;
  logic     [WIDE_W-1:0] pf_three;
  logic     [WIDE_W-1:0] pf_nine;
  logic     [WIDE_W-1:0] pf_three_q;
  logic     [WIDE_W-1:0] pf_nine_q;
  logic                  pf_three_sel_q;
  logic                  punct_q;
  // Only the low bits of the prefix limit matter, it never exceeds 9N/16
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [WIDE_W-1:0] pf_value;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Operation class and CRC
  // ---------------------------------------------------------------------------
  assign is_dci   = (op_i == OP_ENC_DCI) || (op_i == OP_DEC_DCI);
  assign is_bch   = (op_i == OP_ENC_BCH);
  assign is_uci   = (op_i == OP_ENC_UCI) || (op_i == OP_DEC_UCI);
  assign is_valid = is_dci || is_bch || is_uci;
  assign uci_pc   = is_uci && (a_len_i <= ALEN_W'('d19));

  always_comb begin
    if (!is_uci) crc_len = 5'd24;
    else if (uci_pc) crc_len = 5'd6;
    else crc_len = 5'd11;
  end

  assign k_len   = KLEN_W'(a_len_i) + KLEN_W'(crc_len);
  assign n_pc    = uci_pc ? 3'd3 : 3'd0;
  assign n_max   = is_uci ? NLOG_W'('d10) : NLOG_W'('d9);

  // E - K + 3 > 192 with K including the CRC
  assign n_pc_wm = uci_pc && (ELEN_W'(e_len_i) + ELEN_W'('d3) > ELEN_W'(k_len) + ELEN_W'('d192));

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  always_comb begin
    a_ok = 1'b0;
    e_ok = 1'b0;
    if (is_dci) begin
      a_ok = (a_len_i >= ALEN_W'('d12)) && (a_len_i <= ALEN_W'('d140));
      e_ok = (e_len_i >= ELEN_W'(k_len)) && (e_len_i <= ELEN_W'(MAX_E));
    end else if (is_bch) begin
      a_ok = (a_len_i == ALEN_W'('d32));
      e_ok = (e_len_i == ELEN_W'('d864));
    end else if (is_uci) begin
      a_ok = (a_len_i >= ALEN_W'('d12)) && (a_len_i <= ALEN_W'('d1012)) &&
             !((a_len_i >= ALEN_W'('d360)) && (e_len_i >= ELEN_W'('d1088)));
      e_ok = (e_len_i >= ELEN_W'(k_len) + ELEN_W'(n_pc)) && (e_len_i <= ELEN_W'(MAX_E));
    end
  end

  // ---------------------------------------------------------------------------
  // Mother code length
  // ---------------------------------------------------------------------------
  // ceil(log2 x) is the bit length of x - 1
  assign e_minus_1 = e_len_i - ELEN_W'('d1);
  assign k_minus_1 = k_len - KLEN_W'('d1);

  always_comb begin
    cl2_e = '0;
    for (int b = 0; b < ELEN_W; b++) begin
      if (e_minus_1[b]) cl2_e = CL2_W'(b + 1);
    end
  end

  always_comb begin
    cl2_k = '0;
    for (int b = 0; b < KLEN_W; b++) begin
      if (k_minus_1[b]) cl2_k = CL2_W'(b + 1);
    end
  end

  // E <= (9/8) 2^(cl2_e - 1) is 16E <= 9 2^cl2_e, K/E < 9/16 is 16K < 9E
  assign e_x16 = WIDE_W'(e_len_i) << 4;
  assign e_x9  = (WIDE_W'(e_len_i) << 3) + WIDE_W'(e_len_i);
  assign k_x16 = WIDE_W'(k_len) << 4;

  // The length search takes two cycles and the limit arithmetic a third
  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      cl2_e_q    <= cl2_e;
      cl2_k_q    <= cl2_k;
      rate_low_q <= (k_x16 < e_x9);
    end
  end

  assign pow_x9 = (WIDE_W'('d1) << (cl2_e_q + 3)) + (WIDE_W'('d1) << cl2_e_q);

  assign n1 = ((e_x16 <= pow_x9) && rate_low_q) ? cl2_e_q - CL2_W'('d1) : cl2_e_q;
  assign n2 = cl2_k_q + CL2_W'('d3);

  always_comb begin
    n_sel = n1;
    if (n2 < n_sel) n_sel = n2;
    if (CL2_W'(n_max) < n_sel) n_sel = CL2_W'(n_max);
    if (n_sel < CL2_W'('d5)) n_sel = CL2_W'('d5);
  end

  assign n_log = NLOG_W'(n_sel);

  always_ff @(posedge clk_i) begin
    if (capture_i) n_log_q <= n_log;
  end

  assign n_full = (ELEN_W + 1)'('d1) << n_log_q;

  // ---------------------------------------------------------------------------
  // Rate matching mode, 16K <= 7E selects puncturing
  // ---------------------------------------------------------------------------
  assign e_x7   = (WIDE_W'(e_len_i) << 3) - WIDE_W'(e_len_i);

  always_comb begin
    if ((ELEN_W + 1)'(e_len_i) >= n_full) rm_mode = RM_REPEAT;
    else if (k_x16 <= e_x7) rm_mode = RM_PUNCT;
    else rm_mode = RM_SHORTEN;
  end

  // ---------------------------------------------------------------------------
  // Punctured prefix, ceil(3N/4 - E/2) or ceil(9N/16 - E/4)
  // ---------------------------------------------------------------------------
  assign pf_three = (WIDE_W'(n_full) << 1) + WIDE_W'(n_full) - (WIDE_W'(e_len_i) << 1);
  assign pf_nine  = (WIDE_W'(n_full) << 3) + WIDE_W'(n_full) - (WIDE_W'(e_len_i) << 2);

  // The terms are registered ahead of the rounding, to keep the limit's
  // arithmetic out of the cycle of the mother code length
  always_ff @(posedge clk_i) begin
    pf_three_q     <= pf_three;
    pf_nine_q      <= pf_nine;
    pf_three_sel_q <= (WIDE_W'(e_len_i) << 2) >= (WIDE_W'(n_full) << 1) + WIDE_W'(n_full);
    punct_q        <= (rm_mode == RM_PUNCT);
  end

  always_comb begin
    if (pf_three_sel_q) begin
      pf_value = (pf_three_q + WIDE_W'('d3)) >> 2;
    end else begin
      pf_value = (pf_nine_q + WIDE_W'('d15)) >> 4;
    end
  end

  assign pf_limit_o  = punct_q ? pf_value[KLEN_W-1:0] : '0;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign sel_total_o = k_len + KLEN_W'(n_pc);

  always_comb begin
    code_o         = '0;
    code_o.bad     = !(is_valid && a_ok && e_ok);
    code_o.n_log   = n_log_q;
    code_o.k_len   = k_len;
    code_o.e_len   = e_len_i;
    code_o.rm_mode = rm_mode;
    if (is_dci || is_bch) code_o.crc_kind = CRC_24C;
    else if (uci_pc) code_o.crc_kind = CRC_6;
    else code_o.crc_kind = CRC_11;
    code_o.n_pc    = n_pc;
    code_o.n_pc_wm = n_pc_wm;
    code_o.ch_ilv  = is_uci;
    code_o.in_ilv  = is_dci || is_bch;
  end

endmodule
