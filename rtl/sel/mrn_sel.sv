// =============================================================================
// mrn_sel.sv
// Partial sums, path bits, CRC and parity tracking, payload write
// =============================================================================

module mrn_sel
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mrn_dec_op_if.sel  op,
    mrn_dec_bit_if.sel bits,
    mrn_wr_if.client   wr,
    mrn_rpt_if.src     rpt
);

  localparam int unsigned BEAT_A_W = $clog2(BITMEM_D);
  localparam int unsigned BIT_A_W = $clog2(BITMEM_W);
  localparam int unsigned HALF_W = CYCLE_W / 2;

  // Slot numbers index the per-slot state directly, so every index of
  // SLOT_W bits must name a slot.
  if (MAX_L != (1 << SLOT_W)) begin : g_bad_list_size
    $error("mrn_sel: list size %0d is not a power of two", MAX_L);
  end

  typedef enum logic [3:0] {
    S_IDLE,
    S_RUN,
    S_CHOOSE,
    S_TRACE,
    S_REQ,
    S_DATA_RD,
    S_DATA,
    S_RSP,
    S_RPT
  } state_e;

  state_e                 state_q;
  logic                   decide;

  // Status is taken from the operation itself when a job is skipped.
  // verilator lint_off UNUSEDSIGNAL
  eng_job_t               job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     [  MAX_L-1:0] active_q;
  logic     [CYCLE_W-1:0] cycles_q;
  logic                   cycles_ones_q;
  logic                   fire;

  assign fire = op.valid && op.ready_list && op.ready_sel;

  // ===========================================================================
  // Node results
  // ===========================================================================
  logic                 node_pend_q;
  logic [  STAGE_W-1:0] node_stage_q;
  nk_e                  node_kind_q;
  logic [    SYN_W-1:0] node_col_q;
  logic [MAX_N_LOG-1:0] node_addr_q;
  logic                 node_store_q;
  logic                 node_fork_q;
  logic                 node_spec_q;
  logic                 ubit;
  logic                 ubit_info;

  // u bit of a Rate-1 or single-parity-check node; the first leaf of a
  // single-parity-check node is frozen
  assign ubit      = fire && (op.kind == DOP_UBIT);
  assign ubit_info = ubit && !((op.node_kind == NK_SPC) && (op.chunk == '0));

  // A fork step decides when mrn_list has placed the survivors, not when the
  // node unit reports, so its own decision is ignored.
  assign decide    = (bits.dec_valid && !node_fork_q) || op.fork_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      node_pend_q <= 1'b0;
    end else if (fire && (op.kind == DOP_NODE) && op.last) begin
      node_pend_q <= 1'b1;
    end else if (decide) begin
      node_pend_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire && (op.kind == DOP_NODE)) begin
      node_stage_q <= op.stage;
      node_kind_q  <= op.node_kind;
      node_col_q   <= op.crc_col;
      node_addr_q  <= op.bit_addr;
      node_store_q <= op.store;
      node_fork_q  <= op.fork_step;
      node_spec_q  <= (op.node_kind == NK_RATE1) || (op.node_kind == NK_SPC);
    end
  end

  // ===========================================================================
  // Per-path state
  // ===========================================================================
  logic [MAX_L-1:0][       4:0] pc_q;
  logic [MAX_L-1:0][ SYN_W-1:0] crc_q;
  logic [MAX_L-1:0][XSUM_W-1:0] xcur_q;
  logic [MAX_L-1:0][PSUM_W-1:0] xmem_q;
  logic [MAX_L-1:0]             pass;

  function automatic logic [4:0] rotate(logic [4:0] value, logic [2:0] amount);
    logic [9:0] twice;
    twice = {value, value};
    return twice[{1'b0, amount}+:5];
  endfunction

  // u = x G over one word, which is its own inverse
  function automatic logic [PE_PER_PATH-1:0] transform(logic [PE_PER_PATH-1:0] value);
    logic [PE_PER_PATH-1:0] result;
    result = value;
    for (int unsigned w = 1; w < PE_PER_PATH; w = w * 2) begin
      for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
        if ((i & w) == 0) result[i] = result[i] ^ result[i+w];
      end
    end
    return result;
  endfunction

  function automatic logic [SYN_W-1:0] crc_shift(logic [10:0] state, logic bit_in, crc_kind_e kind);
    logic [SYN_W-1:0] next;
    next = '0;
    if (kind == CRC_6) begin
      next[5:0] = {state[4:0], 1'b0} ^ ((bit_in ^ state[5]) ? 6'h21 : 6'h00);
    end else begin
      next[10:0] = {state[9:0], 1'b0} ^ ((bit_in ^ state[10]) ? 11'h621 : 11'h000);
    end
    return next;
  endfunction

  for (genvar l = 0; l < MAX_L; l++) begin : g_path
    // The top stage and bit 0 are never combined: the root vector is not
    // needed and stage s starts at bit 2^s.
    // verilator lint_off UNUSEDSIGNAL
    logic [     PSUM_W-1:0]             xmem_read;
    // verilator lint_on UNUSEDSIGNAL
    logic [ NUM_STAGES-1:0][XSUM_W-1:0] combine_val;
    logic [     XSUM_W-1:0]             store_src;
    logic [    STAGE_W-1:0]             store_stage;
    logic [ NUM_STAGES-1:0][PSUM_W-1:0] store_val;
    logic [ NUM_STAGES-1:0][PSUM_W-1:0] store_mask;
    logic                               decision;
    logic [     SLOT_W-1:0]             source;
    logic [     SLOT_W-1:0]             read_ptr;
    logic [     PSUM_W-1:0]             store_val_sel;
    logic [     PSUM_W-1:0]             store_mask_sel;
    logic [     XSUM_W-1:0]             combine_sel;
    logic [PE_PER_PATH-1:0]             u_bits;
    logic                               u_bit;

    assign u_bits = transform(op.spec_beta[l]);
    assign u_bit  = u_bits[op.chunk[LOG_P-1:0]];

    // Stage fields are picked by comparison, because the stage code can name
    // stages beyond the last one.
    always_comb begin
      read_ptr       = '0;
      combine_sel    = '0;
      store_val_sel  = '0;
      store_mask_sel = '0;
      for (int unsigned s = 0; s < NUM_STAGES; s++) begin
        if (op.stage == STAGE_W'(s)) begin
          read_ptr    = op.ps_ptr[l][s];
          combine_sel = combine_val[s];
        end
        if (store_stage == STAGE_W'(s)) begin
          store_val_sel  = store_val[s];
          store_mask_sel = store_mask[s];
        end
      end
    end

    assign xmem_read = xmem_q[read_ptr];
    assign decision  = node_fork_q ? op.fork_bit[l] : bits.dec_bit[l];
    assign source    = node_fork_q ? op.fork_parent[l] : SLOT_W'(l);
    always_comb begin
      if (decide) begin
        store_src   = {XSUM_W{decision}};
        store_stage = node_stage_q;
      end else if (ubit) begin
        store_src   = XSUM_W'(op.spec_beta[l]);
        store_stage = op.stage;
      end else begin
        store_src   = combine_sel;
        store_stage = op.stage + 1'b1;
      end
    end

    // parent vector (left xor right, right) and left-child store, per stage
    for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
      localparam int unsigned SIZE = 1 << s;

      if (2 * SIZE <= XSUM_W) begin : g_combine
        assign combine_val[s] = XSUM_W'({
          xcur_q[l][SIZE-1:0], xmem_read[SIZE+:SIZE] ^ xcur_q[l][SIZE-1:0]
        });
      end else begin : g_top
        assign combine_val[s] = xcur_q[l];
      end

      assign store_val[s]  = PSUM_W'(store_src[SIZE-1:0]) << SIZE;
      assign store_mask[s] = PSUM_W'({SIZE{1'b1}}) << SIZE;
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pc_q[l]   <= '0;
        crc_q[l]  <= '0;
        xcur_q[l] <= '0;
        xmem_q[l] <= '0;
      end else if (fire && (op.kind == DOP_START)) begin
        pc_q[l]  <= '0;
        crc_q[l] <= op.job.is_dci ? op.crc_col : '0;
      end else if (decide && node_spec_q && active_q[l]) begin
        pc_q[l]  <= pc_q[source];
        crc_q[l] <= crc_q[source];
      end else if (ubit && active_q[l]) begin
        logic [4:0] pc_next;
        pc_next = rotate(pc_q[l], 3'd1);
        if (op.chunk == '0) begin
          xcur_q[l] <= XSUM_W'(op.spec_beta[l]);
          if (op.store && (store_stage < STAGE_W'(NUM_STAGES))) begin
            xmem_q[l] <= (xmem_q[l] & ~store_mask_sel) | store_val_sel;
          end
        end
        if (ubit_info) begin
          pc_next[0] = pc_next[0] ^ u_bit;
          if (job_q.is_dci) begin
            crc_q[l] <= crc_q[l] ^ (u_bit ? op.crc_col : '0);
          end else begin
            crc_q[l] <= crc_shift(crc_q[l][10:0], u_bit, job_q.crc_kind);
          end
        end
        pc_q[l] <= pc_next;
      end else if (decide && active_q[l]) begin
        logic [4:0] pc_next;
        pc_next = rotate(pc_q[source], pc_rotation(node_stage_q[1:0]));
        xcur_q[l] <= {XSUM_W{decision}};
        if (node_store_q) begin
          xmem_q[l] <= (xmem_q[l] & ~store_mask_sel) | store_val_sel;
        end
        if (node_kind_q == NK_REP) begin
          pc_next[0] = pc_next[0] ^ decision;
          if (job_q.is_dci) begin
            crc_q[l] <= crc_q[source] ^ (decision ? node_col_q : '0);
          end else begin
            crc_q[l] <= crc_shift(crc_q[source][10:0], decision, job_q.crc_kind);
          end
        end
        pc_q[l] <= pc_next;
      end else if (fire && (op.kind == DOP_COMBINE) && active_q[l]) begin
        xcur_q[l] <= combine_sel;
        if (op.store && (store_stage < STAGE_W'(NUM_STAGES))) begin
          xmem_q[l] <= (xmem_q[l] & ~store_mask_sel) | store_val_sel;
        end
      end
    end

    assign bits.pc_bit[l] = pc_q[l][1];

    always_comb begin
      if (job_q.is_dci) begin
        pass[l] = (crc_q[l] == {8'h00, job_q.rnti});
      end else if (job_q.crc_kind == CRC_6) begin
        pass[l] = (crc_q[l][5:0] == '0);
      end else begin
        pass[l] = (crc_q[l][10:0] == '0);
      end
    end
  end

  // ===========================================================================
  // Partial sums of a G chunk, two cycles after it is taken
  // ===========================================================================
  logic                                g1_valid_q;
  logic [STAGE_W-1:0]                  g1_stage_q;
  logic [CHUNK_W-1:0]                  g1_chunk_q;
  logic [  MAX_L-1:0][     PSUM_W-1:0] g1_xmem_q;
  logic                                g2_valid_q;
  logic [  MAX_L-1:0][PE_PER_PATH-1:0] psum_q;
  logic [  MAX_L-1:0][     SLOT_W-1:0] g_ptr;

  // Stage s >= LOG_P holds whole words from word 2^(s-LOG_P) on, and a smaller
  // stage sits inside word 0 from bit 2^s.
  localparam int unsigned PS_WORDS = PSUM_W / PE_PER_PATH;
  localparam int unsigned PS_WORD_W = $clog2(PS_WORDS);

  typedef logic [PS_WORDS-1:0][PE_PER_PATH-1:0] ps_words_t;

  always_comb begin
    for (int unsigned l = 0; l < MAX_L; l++) begin
      g_ptr[l] = '0;
      for (int unsigned s = 0; s < NUM_STAGES; s++) begin
        if (op.stage == STAGE_W'(s + 1)) g_ptr[l] = op.ps_ptr[l][s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
    end else begin
      g1_valid_q <= fire && (op.kind == DOP_G);
      g2_valid_q <= g1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire && (op.kind == DOP_G)) begin
      g1_stage_q <= op.stage - 1'b1;
      g1_chunk_q <= op.chunk;
      for (int unsigned l = 0; l < MAX_L; l++) begin
        g1_xmem_q[l] <= xmem_q[g_ptr[l]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < MAX_L; l++) begin
      ps_words_t                 words;
      logic      [PS_WORD_W-1:0] word_idx;
      words    = ps_words_t'(g1_xmem_q[l]);
      word_idx = PS_WORD_W'(g1_chunk_q);
      for (int unsigned s = LOG_P; s < NUM_STAGES; s++) begin
        if (g1_stage_q == STAGE_W'(s))
          word_idx = PS_WORD_W'(1 << (s - LOG_P)) + PS_WORD_W'(g1_chunk_q);
      end
      if (g1_stage_q < STAGE_W'(LOG_P)) psum_q[l] <= words[0] >> (1 << g1_stage_q);
      else psum_q[l] <= words[word_idx];
    end
  end

  assign bits.psum = psum_q;

  // ===========================================================================
  // Path bit memory
  // ===========================================================================
  // At L = 1 slot 0 writes its bits straight into the bank. In a list every
  // information bit is a fork step, so the bits go into the fork log instead
  // and the traceback writes the winner's bits into the bank. One bank of
  // MAX_N bits therefore serves every list size.
  logic [BEAT_A_W-1:0] beat_q;
  logic [BEAT_A_W-1:0] beats_last;
  logic [BITMEM_W-1:0] bitmem_rdata;
  logic                bit_we;
  logic                trace_we;
  logic [  UIDX_W-1:0] trace_addr;
  logic                trace_bit;
  logic                trace_we_q;
  logic [  UIDX_W-1:0] trace_addr_q;
  logic                trace_bit_q;
  logic [  UIDX_W-1:0] bank_addr;

  assign bit_we    = decide && (node_kind_q == NK_REP) && !node_fork_q && active_q[0];
  assign bank_addr = trace_we_q ? trace_addr_q : node_addr_q;

  mrn_ram_1r1w #(
      .WIDTH(BITMEM_W),
      .DEPTH(BITMEM_D)
  ) u_bits (
      .clk_i  (clk_i),
      .we_i   (trace_we_q || bit_we),
      .waddr_i(bank_addr[BIT_A_W+:BEAT_A_W]),
      .wdata_i({BITMEM_W{trace_we_q ? trace_bit_q : bits.dec_bit[0]}}),
      .wmask_i(BITMEM_W'(1) << bank_addr[BIT_A_W-1:0]),
      .re_i   (state_q == S_DATA_RD),
      .raddr_i(beat_q),
      .rdata_o(bitmem_rdata)
  );

  // ===========================================================================
  // Final choice
  // ===========================================================================
  // Smallest metric among passing slots, lowest slot on a tie, else the
  // smallest metric overall. One slot is compared a cycle.
  logic [  SLOT_W-1:0] scan_q;
  logic                best_pass_q;
  logic [METRIC_W-1:0] best_metric_q;
  logic                better;

  assign better = op.live[scan_q]
               && ((pass[scan_q] && !best_pass_q)
                || ((pass[scan_q] == best_pass_q) && (op.metric[scan_q] < best_metric_q)));

  // ===========================================================================
  // Fork log and traceback
  // ===========================================================================
  // One entry per fork step: the bit address of the step, then the parent
  // slot and the bit value of every survivor.
  localparam int unsigned LOG_W = UIDX_W + MAX_L * (SLOT_W + 1) + 1;
  localparam int unsigned LOG_D = 2 * MAX_N;
  localparam int unsigned LOG_A_W = $clog2(LOG_D);
  localparam int unsigned PARENT_LSB = UIDX_W;
  localparam int unsigned BIT_LSB = UIDX_W + MAX_L * SLOT_W;
  localparam int unsigned HAS_BIT = LOG_W - 1;

  logic [ LOG_A_W:0] forks_q;
  logic [ LOG_A_W:0] trace_left_q;
  logic [ LOG_A_W:0] trace_idx_q;
  logic              trace_rd_q;
  logic [SLOT_W-1:0] trace_slot_q;
  logic [ LOG_W-1:0] log_wdata;
  logic [ LOG_W-1:0] log_rdata;
  logic              trace_re;

  // A fork step inside a Rate-1 or single-parity-check node logs parents
  // only, and each information u bit of such a node logs the bits of every
  // slot with each slot its own parent.
  logic              log_we;
  logic [ MAX_L-1:0] u_now;

  for (genvar l = 0; l < MAX_L; l++) begin : g_u_now
    assign u_now[l] = g_path[l].u_bit;
  end

  assign log_we = (op.fork_valid || ubit_info) && (state_q == S_RUN);

  always_comb begin
    log_wdata = '0;
    if (ubit_info) begin
      log_wdata[UIDX_W-1:0] = op.bit_addr;
      log_wdata[HAS_BIT]    = 1'b1;
      for (int unsigned l = 0; l < MAX_L; l++) begin
        log_wdata[PARENT_LSB+l*SLOT_W+:SLOT_W] = SLOT_W'(l);
        log_wdata[BIT_LSB+l]                   = u_now[l];
      end
    end else begin
      log_wdata[UIDX_W-1:0] = node_addr_q;
      log_wdata[HAS_BIT]    = !node_spec_q;
      for (int unsigned l = 0; l < MAX_L; l++) begin
        log_wdata[PARENT_LSB+l*SLOT_W+:SLOT_W] = op.fork_parent[l];
        log_wdata[BIT_LSB+l]                   = op.fork_bit[l];
      end
    end
  end

  assign trace_re   = (state_q == S_TRACE) && (trace_left_q != '0);
  assign trace_we   = trace_rd_q && log_rdata[HAS_BIT];
  assign trace_addr = log_rdata[UIDX_W-1:0];
  assign trace_bit  = log_rdata[BIT_LSB+32'(trace_slot_q)];

  // The traceback writes the bank a cycle after the fork log read, to keep
  // the bank's write decode off the macro's read data. The last write lands
  // before S_REQ, ahead of the first bank read in S_DATA_RD. A read that
  // returns after an abort is not written, so no write follows the report.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      trace_we_q <= 1'b0;
    end else begin
      trace_we_q <= trace_we && (state_q == S_TRACE);
    end
  end

  always_ff @(posedge clk_i) begin
    trace_addr_q <= trace_addr;
    trace_bit_q  <= trace_bit;
  end

  mrn_ram_1r1w #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_D)
  ) u_fork_log (
      .clk_i  (clk_i),
      .we_i   (log_we),
      .waddr_i(forks_q[LOG_A_W-1:0]),
      .wdata_i(log_wdata),
      .wmask_i('1),
      .re_i   (trace_re),
      .raddr_i(trace_idx_q[LOG_A_W-1:0]),
      .rdata_o(log_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      forks_q      <= '0;
      trace_left_q <= '0;
      trace_idx_q  <= '0;
      trace_rd_q   <= 1'b0;
      trace_slot_q <= '0;
    end else begin
      trace_rd_q <= trace_re;
      if (fire && (op.kind == DOP_START)) begin
        forks_q <= '0;
      end else if (log_we) begin
        forks_q <= forks_q + 1'b1;
      end

      if (state_q == S_CHOOSE) begin
        trace_left_q <= forks_q;
        trace_idx_q  <= forks_q - 1'b1;
      end else if (trace_re) begin
        trace_left_q <= trace_left_q - 1'b1;
        trace_idx_q  <= trace_idx_q - 1'b1;
      end

      if ((state_q == S_CHOOSE) && (better || (scan_q == '0))) begin
        trace_slot_q <= scan_q;
      end else if (trace_rd_q) begin
        trace_slot_q <= log_rdata[PARENT_LSB+32'(trace_slot_q)*SLOT_W+:SLOT_W];
      end
    end
  end

  // ===========================================================================
  // Payload write and report
  // ===========================================================================
  logic    [      ALEN_W:0] a_bytes;
  logic    [  BITMEM_W-1:0] beat_bits;
  logic    [AXI_STRB_W-1:0] beat_strb;
  status_e                  status_q;
  logic    [  METRIC_W-1:0] metric_q;
  logic                     abort_hit;

  // A job whose queue is aborted before its payload request is reported at
  // once. A request already presented is kept, because it may not be
  // withdrawn.
  assign abort_hit  = op.abort_q[job_q.queue_id];
  assign a_bytes    = ({1'b0, job_q.a_len} + 12'd7) >> 3;
  assign beats_last = BEAT_A_W'((job_q.a_len - 1'b1) >> BIT_A_W);

  always_comb begin
    for (int unsigned i = 0; i < BITMEM_W; i++) begin
      beat_bits[i] = bitmem_rdata[i] && ((32'(beat_q) * BITMEM_W + i) < 32'(job_q.a_len));
    end
    for (int unsigned j = 0; j < AXI_STRB_W; j++) begin
      beat_strb[j] = (32'(beat_q) * AXI_STRB_W + j) < 32'(a_bytes);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= S_IDLE;
      job_q         <= '0;
      active_q      <= '0;
      cycles_q      <= '0;
      cycles_ones_q <= 1'b0;
      scan_q        <= '0;
      best_pass_q   <= 1'b0;
      best_metric_q <= '0;
      beat_q        <= '0;
      status_q      <= ST_OK;
      metric_q      <= '0;
    end else begin
      // The count is cleared all through S_IDLE rather than on the start,
      // which keeps the stream handshake off its adder. The upper half steps
      // on a registered flag that the lower half is all ones, so no carry
      // runs through all 32 bits in one cycle.
      if (state_q == S_IDLE) begin
        cycles_q      <= '0;
        cycles_ones_q <= 1'b0;
      end else if (state_q != S_RPT) begin
        cycles_q[HALF_W-1:0] <= cycles_q[HALF_W-1:0] + 1'b1;
        if (cycles_ones_q) cycles_q[CYCLE_W-1:HALF_W] <= cycles_q[CYCLE_W-1:HALF_W] + 1'b1;
        cycles_ones_q <= (cycles_q[HALF_W-1:0] == {{(HALF_W - 1) {1'b1}}, 1'b0});
      end

      case (state_q)
        S_IDLE: begin
          if (fire && (op.kind == DOP_START)) begin
            job_q    <= op.job;
            active_q <= op.active;
            state_q  <= S_RUN;
          end else if (fire && (op.kind == DOP_SKIP)) begin
            job_q    <= op.job;
            active_q <= '0;
            status_q <= op.job.status;
            metric_q <= '0;
            state_q  <= S_RPT;
          end
        end

        // An aborted decode ends with DOP_SKIP and writes no payload.
        S_RUN: begin
          if (fire && (op.kind == DOP_SKIP)) begin
            status_q <= op.job.status;
            metric_q <= '0;
            state_q  <= S_RPT;
          end else if (fire && (op.kind == DOP_END)) begin
            scan_q        <= '0;
            best_pass_q   <= 1'b0;
            best_metric_q <= '1;
            state_q       <= S_CHOOSE;
          end
        end

        S_CHOOSE: begin
          if (abort_hit) begin
            status_q <= ST_ABORTED;
            metric_q <= '0;
            state_q  <= S_RPT;
          end else if (scan_q == SLOT_W'(MAX_L - 1)) begin
            beat_q  <= '0;
            state_q <= (forks_q != '0) ? S_TRACE : S_REQ;
          end else begin
            scan_q <= scan_q + 1'b1;
          end
          if (better || (scan_q == '0)) begin
            best_pass_q   <= pass[scan_q];
            best_metric_q <= op.metric[scan_q];
          end
        end

        // The winner's bits go into the bank.
        S_TRACE: begin
          if (abort_hit) begin
            status_q <= ST_ABORTED;
            metric_q <= '0;
            state_q  <= S_RPT;
          end else if ((trace_left_q == '0) && !trace_rd_q) begin
            state_q <= S_REQ;
          end
        end

        S_REQ: if (wr.req_ready) state_q <= S_DATA_RD;

        S_DATA_RD: state_q <= S_DATA;

        S_DATA: begin
          if (wr.dat_ready) begin
            if (beat_q == beats_last) begin
              state_q <= S_RSP;
            end else begin
              beat_q  <= beat_q + 1'b1;
              state_q <= S_DATA_RD;
            end
          end
        end

        S_RSP: begin
          if (wr.rsp_valid) begin
            status_q <= wr.rsp_err ? ST_AXI_ERR : (best_pass_q ? ST_OK : ST_CRC_FAIL);
            metric_q <= best_metric_q;
            state_q  <= S_RPT;
          end
        end

        S_RPT: if (rpt.ready) state_q <= S_IDLE;

        default: state_q <= S_IDLE;
      endcase
    end
  end

  assign wr.req_valid = (state_q == S_REQ);
  assign wr.req_addr  = job_q.out_addr;
  assign wr.req_beats = 11'(beats_last) + 11'd1;
  assign wr.dat_valid = (state_q == S_DATA);
  assign wr.dat_data  = beat_bits;
  assign wr.dat_strb  = beat_strb;
  assign wr.dat_last  = (beat_q == beats_last);

  assign rpt.valid    = (state_q == S_RPT);
  assign rpt.job_id   = job_q.job_id;
  assign rpt.status   = status_q;
  assign rpt.metric   = metric_q;
  assign rpt.cycles   = cycles_q;

  assign op.ready_sel = rst_ni && ((state_q == S_IDLE) || (state_q == S_RUN));
  assign op.idle_sel  = !node_pend_q && !g1_valid_q && !g2_valid_q;

endmodule
