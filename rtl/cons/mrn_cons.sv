// =============================================================================
// mrn_cons.sv
// Per-job code construction for the encoder and engines
// =============================================================================

module mrn_cons
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mrn_job_if.dst  job,
    mrn_code_if.src enc_job,
    mrn_tbl_if.src  enc_tbl,
    mrn_code_if.src rrec_job,
    mrn_tbl_if.src  eng_tbl [NUM_ENGINES]
);

  localparam int unsigned CNT_W = 11;
  localparam int unsigned CRC_W = 24;

  typedef enum logic [4:0] {
    PH_IDLE,
    PH_PARAM,
    PH_LENGTH,
    PH_LIMIT,
    PH_PREFIX,
    PH_START,
    PH_LEAF,
    PH_WAIT_REL,
    PH_FROZEN,
    PH_PC,
    PH_NODE,
    PH_ROOT,
    PH_WAIT_ILV,
    PH_CRC,
    PH_ILV,
    PH_HDR,
    PH_FWD_ONLY,
    PH_DRAIN
  } phase_e;

  // ---------------------------------------------------------------------------
  // Job registers
  // ---------------------------------------------------------------------------
  phase_e                      phase_q;
  job_t                        job_q;
  code_t                       code_q;
  logic      [     KLEN_W-1:0] sel_total_q;
  logic      [     KLEN_W-1:0] pf_limit_q;
  logic                        fwd_valid_q;
  logic                        rel_done_q;
  logic                        ilv_done_q;
  logic                        enc_buf_q;
  logic      [      CNT_W-1:0] count_q;

  code_t                       code_new;
  logic      [     KLEN_W-1:0] sel_total_new;
  logic      [     KLEN_W-1:0] pf_limit_new;

  logic                        is_decode;
  logic                        is_dec_dci;
  logic                        fwd_ready;
  logic      [      CNT_W-1:0] n_words16;
  logic      [      CNT_W-1:0] n_words64;

  // Table write output register
  logic                        out_valid_q;
  logic                        out_enc_q;
  logic                        out_good_q;
  tbl_kind_e                   out_kind_q;
  logic      [ TBL_ADDR_W-1:0] out_addr_q;
  logic      [ TBL_DATA_W-1:0] out_data_q;
  logic      [NUM_ENGINES-1:0] eng_ready;
  logic                        out_ready;
  logic                        out_accept;
  logic                        can_load;
  logic                        load;
  tbl_kind_e                   load_kind;
  logic      [ TBL_ADDR_W-1:0] load_addr;
  logic      [ TBL_DATA_W-1:0] load_data;

  // Submodule signals
  logic                        rel_start;
  logic                        rel_done;
  logic      [      MAX_N-1:0] sel_bits;
  logic      [      MAX_N-1:0] pc_bits;
  logic                        ilv_start;
  logic                        ilv_done;
  logic      [            7:0] ilv_ahead;
  logic      [            7:0] ilv_head   [2];
  logic                        node_load;
  logic                        node_reduce;
  logic                        node_capture;
  logic      [     NLOG_W-1:0] node_level;
  logic      [     NLOG_W-1:0] nodes_log;
  logic      [ TBL_DATA_W-1:0] node_word;
  logic      [ TBL_DATA_W-1:0] root_word;
  logic      [      CNT_W-1:0] level_words;
  logic      [      MAX_N-1:0] frozen_bits;
  logic      [      MAX_N-1:0] info_bits;

  assign is_decode = op_is_decode(job_q.op);
  assign is_dec_dci = (job_q.op == OP_DEC_DCI);
  assign n_words16 = CNT_W'('d1) << (code_q.n_log - NLOG_W'('d4));
  assign n_words64  = (code_q.n_log >= NLOG_W'('d6)) ? CNT_W'('d1) << (code_q.n_log - NLOG_W'('d6))
                                                   : CNT_W'('d1);

  // ---------------------------------------------------------------------------
  // Parameter derivation
  // ---------------------------------------------------------------------------
  mrn_cons_param u_param (
      .clk_i      (clk_i),
      .capture_i  ((phase_q == PH_PARAM) || (phase_q == PH_LENGTH)),
      .op_i       (job_q.op),
      .a_len_i    (job_q.a_len),
      .e_len_i    (job_q.e_len),
      .code_o     (code_new),
      .sel_total_o(sel_total_new),
      .pf_limit_o (pf_limit_new)
  );

  // ---------------------------------------------------------------------------
  // Information set and PC positions
  // ---------------------------------------------------------------------------
  mrn_cons_rel u_rel (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (rel_start),
      .n_log_i    (code_q.n_log),
      .e_len_i    (code_q.e_len),
      .rm_mode_i  (code_q.rm_mode),
      .k_len_i    (code_q.k_len),
      .sel_total_i(sel_total_q),
      .n_pc_wm_i  (code_q.n_pc_wm),
      .pf_limit_i (pf_limit_q),
      .done_o     (rel_done),
      .sel_o      (sel_bits),
      .pc_o       (pc_bits)
  );

  assign frozen_bits = ~sel_bits;
  assign info_bits   = sel_bits & ~pc_bits;

  // ---------------------------------------------------------------------------
  // Input interleaver pattern
  // ---------------------------------------------------------------------------
  mrn_cons_ilv u_ilv (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (ilv_start),
      .k_len_i     (code_q.k_len[7:0]),
      .done_o      (ilv_done),
      .read_index_i(count_q[7:0] + 8'd2),
      .read_data_o (ilv_ahead),
      .head_o      (ilv_head)
  );

  // ---------------------------------------------------------------------------
  // Node map
  // ---------------------------------------------------------------------------
  mrn_cons_node u_node (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (node_load),
      .reduce_i   (node_reduce),
      .capture_i  (node_capture),
      .frozen_i   (frozen_bits),
      .info_i     (info_bits),
      .list_gt1_i (job_q.ctx.list_log2 != '0),
      .n_log_i    (code_q.n_log),
      .word_i     (count_q[4:0]),
      .level_o    (node_level),
      .word_data_o(node_word),
      .root_word_o(root_word)
  );

  assign nodes_log      = code_q.n_log - node_level;
  assign level_words    = CNT_W'('d1) << (nodes_log - NLOG_W'('d4));

  // ---------------------------------------------------------------------------
  // Job acceptance and forwarding
  // ---------------------------------------------------------------------------
  assign job.ready      = (phase_q == PH_IDLE);

  assign enc_job.valid  = fwd_valid_q && !is_decode;
  assign enc_job.job    = job_q;
  assign enc_job.code   = code_q;
  assign rrec_job.valid = fwd_valid_q && is_decode;
  assign rrec_job.job   = job_q;
  assign rrec_job.code  = code_q;

  assign fwd_ready      = is_decode ? rrec_job.ready : enc_job.ready;

  always_ff @(posedge clk_i) begin
    if (job.valid && job.ready) job_q <= job.job;
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == PH_LIMIT) begin
      code_q      <= code_new;
      sel_total_q <= sel_total_new;
    end
    if (phase_q == PH_PREFIX) pf_limit_q <= pf_limit_new;
  end

  // ---------------------------------------------------------------------------
  // Phase sequencer
  // ---------------------------------------------------------------------------
  assign rel_start = (phase_q == PH_START) && !code_q.bad;
  assign ilv_start = (phase_q == PH_START) && !code_q.bad && code_q.in_ilv;
  assign node_load = (phase_q == PH_WAIT_REL) && rel_done_q && is_decode;
  assign node_capture = (phase_q == PH_NODE) && (nodes_log < NLOG_W'('d4));
  assign node_reduce  = (phase_q == PH_NODE) && (nodes_log != '0) &&
                        ((nodes_log < NLOG_W'('d4)) ||
                         (can_load && (count_q == level_words - 1'b1)));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q     <= PH_IDLE;
      fwd_valid_q <= 1'b0;
      rel_done_q  <= 1'b0;
      ilv_done_q  <= 1'b0;
      enc_buf_q   <= 1'b0;
      count_q     <= '0;
    end else begin
      if (fwd_valid_q && fwd_ready) fwd_valid_q <= 1'b0;
      if (rel_done) rel_done_q <= 1'b1;
      if (ilv_done) ilv_done_q <= 1'b1;

      case (phase_q)
        PH_IDLE: begin
          if (job.valid) phase_q <= PH_PARAM;
        end

        PH_PARAM: begin
          phase_q <= PH_LENGTH;
        end

        PH_LENGTH: begin
          phase_q <= PH_LIMIT;
        end

        PH_LIMIT: begin
          phase_q <= PH_PREFIX;
        end

        PH_PREFIX: begin
          phase_q <= PH_START;
        end

        PH_START: begin
          count_q    <= '0;
          rel_done_q <= 1'b0;
          ilv_done_q <= 1'b0;
          if (code_q.bad) begin
            if (is_decode) begin
              phase_q <= PH_HDR;
            end else begin
              fwd_valid_q <= 1'b1;
              phase_q     <= PH_FWD_ONLY;
            end
          end else begin
            fwd_valid_q <= 1'b1;
            phase_q     <= is_decode ? PH_LEAF : PH_WAIT_REL;
          end
        end

        PH_LEAF: begin
          if (can_load) begin
            count_q <= count_q + 1'b1;
            if (count_q == n_words16 - 1'b1) begin
              count_q <= '0;
              phase_q <= PH_WAIT_REL;
            end
          end
        end

        PH_WAIT_REL: begin
          if (rel_done_q) begin
            count_q <= '0;
            phase_q <= PH_FROZEN;
          end
        end

        PH_FROZEN: begin
          if (can_load) begin
            count_q <= count_q + 1'b1;
            if (count_q == n_words64 - 1'b1) begin
              count_q <= '0;
              phase_q <= PH_PC;
            end
          end
        end

        PH_PC: begin
          if (can_load) begin
            count_q <= count_q + 1'b1;
            if (count_q == n_words64 - 1'b1) begin
              count_q <= '0;
              if (is_decode) phase_q <= PH_NODE;
              else if (code_q.in_ilv) phase_q <= PH_WAIT_ILV;
              else phase_q <= PH_HDR;
            end
          end
        end

        PH_NODE: begin
          if (nodes_log == '0) begin
            phase_q <= PH_ROOT;
          end else if (nodes_log >= NLOG_W'('d4) && can_load) begin
            count_q <= count_q + 1'b1;
            if (count_q == level_words - 1'b1) count_q <= '0;
          end
        end

        PH_ROOT: begin
          if (can_load) phase_q <= is_dec_dci ? PH_WAIT_ILV : PH_HDR;
        end

        PH_WAIT_ILV: begin
          if (ilv_done_q) begin
            count_q <= '0;
            phase_q <= is_decode ? PH_CRC : PH_ILV;
          end
        end

        PH_CRC: begin
          if (can_load) begin
            count_q <= count_q + 1'b1;
            if (count_q == CNT_W'(code_q.k_len)) begin
              count_q <= '0;
              phase_q <= PH_ILV;
            end
          end
        end

        PH_ILV: begin
          if (can_load) begin
            count_q <= count_q + 1'b1;
            if (count_q == CNT_W'(code_q.k_len) - 1'b1) begin
              count_q <= '0;
              phase_q <= PH_HDR;
            end
          end
        end

        PH_HDR: begin
          if (can_load && !fwd_valid_q) phase_q <= PH_DRAIN;
        end

        PH_FWD_ONLY: begin
          if (!fwd_valid_q || fwd_ready) phase_q <= PH_IDLE;
        end

        PH_DRAIN: begin
          if (!out_valid_q || out_accept) begin
            phase_q <= PH_IDLE;
            if (out_enc_q && out_good_q && (out_kind_q == TBL_HDR)) enc_buf_q <= !enc_buf_q;
          end
        end

        default: begin
          phase_q <= PH_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Interleaver value of the current count
  // ---------------------------------------------------------------------------
  // The pattern is read two counts ahead into a pair of registers, so that the
  // CRC column starts from a register and not from the pattern select. The
  // CRC and interleaver phases both start at count 0 and step by one, and the
  // first two entries are loaded whenever neither phase steps.
  logic [7:0] ilv_value_q;
  logic [7:0] ilv_next_q;
  logic       ilv_step;
  logic       ilv_restart;

  assign ilv_step    = can_load && ((phase_q == PH_CRC) || (phase_q == PH_ILV));
  assign ilv_restart = !ilv_step ? ((phase_q != PH_CRC) && (phase_q != PH_ILV))
                                 : ((phase_q == PH_CRC) && (count_q == CNT_W'(code_q.k_len)));

  always_ff @(posedge clk_i) begin
    if (ilv_restart) begin
      ilv_value_q <= ilv_head[0];
      ilv_next_q  <= ilv_head[1];
    end else if (ilv_step) begin
      ilv_value_q <= ilv_next_q;
      ilv_next_q  <= ilv_ahead;
    end
  end

  // ---------------------------------------------------------------------------
  // Table word generation
  // ---------------------------------------------------------------------------
  // The CRC column is read through the column table in one cycle, which is
  // the longest path of the unit.
  function automatic logic [CRC_W-1:0] crc_column(logic [7:0] source, logic [ALEN_W-1:0] a_len);
    logic [7:0] column;
    column = 8'(a_len - ALEN_W'('d1) - ALEN_W'(source));
    if (ALEN_W'(source) < a_len) begin
      return (column < 8'('d164)) ? mrn_tables_pkg::CRC24C_COL[column] : '0;
    end
    return CRC_W'('d1) << (CRC_W - 1 - (int'(source) - int'(a_len)));
  endfunction

  always_comb begin
    load      = 1'b0;
    load_kind = TBL_HDR;
    load_addr = TBL_ADDR_W'(count_q);
    load_data = '0;
    case (phase_q)
      PH_LEAF: begin
        load      = 1'b1;
        load_kind = TBL_NODE;
        load_addr = TBL_ADDR_W'(n_words16 + count_q);
      end
      PH_FROZEN: begin
        load      = 1'b1;
        load_kind = TBL_FROZEN;
        load_data = frozen_bits[TBL_DATA_W*int'(count_q[3:0])+:TBL_DATA_W];
        if (code_q.n_log == NLOG_W'('d5)) load_data[TBL_DATA_W-1:MAX_N/32] = '1;
      end
      PH_PC: begin
        load      = 1'b1;
        load_kind = TBL_PC;
        load_data = pc_bits[TBL_DATA_W*int'(count_q[3:0])+:TBL_DATA_W];
        if (code_q.n_log == NLOG_W'('d5)) load_data[TBL_DATA_W-1:MAX_N/32] = '0;
      end
      PH_NODE: begin
        load      = (nodes_log >= NLOG_W'('d4));
        load_kind = TBL_NODE;
        load_addr = TBL_ADDR_W'(level_words + count_q);
        load_data = node_word;
      end
      PH_ROOT: begin
        load      = 1'b1;
        load_kind = TBL_NODE;
        load_addr = '0;
        load_data = root_word;
      end
      PH_CRC: begin
        load      = 1'b1;
        load_kind = TBL_CRC;
        if (count_q == CNT_W'(code_q.k_len)) begin
          if (job_q.a_len < ALEN_W'('d141)) begin
            load_data = TBL_DATA_W'(mrn_tables_pkg::CRC24C_INIT[job_q.a_len[7:0]]);
          end
        end else begin
          load_data = TBL_DATA_W'(crc_column(ilv_value_q, job_q.a_len));
        end
      end
      PH_ILV: begin
        load      = 1'b1;
        load_kind = TBL_ILV;
        load_data = TBL_DATA_W'(ilv_value_q);
      end
      PH_HDR: begin
        load      = !fwd_valid_q;
        load_kind = TBL_HDR;
        load_addr = '0;
      end
      default: begin
        load = 1'b0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Table write output register
  // ---------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_eng
    logic select;

    assign select             = out_valid_q && !out_enc_q && (int'(job_q.engine) == e);
    assign eng_ready[e]       = eng_tbl[e].ready && (int'(job_q.engine) == e);
    assign eng_tbl[e].valid   = select;
    assign eng_tbl[e].buf_sel = job_q.ibuf;
    assign eng_tbl[e].kind    = out_kind_q;
    assign eng_tbl[e].addr    = out_addr_q;
    assign eng_tbl[e].data    = out_data_q;
    assign eng_tbl[e].job     = job_q;
    assign eng_tbl[e].code    = code_q;
  end

  assign enc_tbl.valid   = out_valid_q && out_enc_q;
  assign enc_tbl.buf_sel = enc_buf_q;
  assign enc_tbl.kind    = out_kind_q;
  assign enc_tbl.addr    = out_addr_q;
  assign enc_tbl.data    = out_data_q;
  assign enc_tbl.job     = job_q;
  assign enc_tbl.code    = code_q;

  assign out_ready       = out_enc_q ? enc_tbl.ready : |eng_ready;
  assign out_accept      = out_valid_q && out_ready;
  assign can_load        = !out_valid_q || out_accept;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (can_load) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (can_load && load) begin
      out_enc_q  <= !is_decode;
      out_good_q <= !code_q.bad;
      out_kind_q <= load_kind;
      out_addr_q <= load_addr;
      out_data_q <= load_data;
    end
  end

endmodule
