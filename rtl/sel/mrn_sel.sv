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

  typedef enum logic [2:0] {
    S_IDLE,
    S_RUN,
    S_CHOOSE,
    S_REQ,
    S_DATA_RD,
    S_DATA,
    S_RSP,
    S_RPT
  } state_e;

  state_e                 state_q;

  // Status is taken from the operation itself when a job is skipped.
  // verilator lint_off UNUSEDSIGNAL
  eng_job_t               job_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     [  MAX_L-1:0] active_q;
  logic     [CYCLE_W-1:0] cycles_q;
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      node_pend_q <= 1'b0;
    end else if (fire && (op.kind == DOP_NODE) && op.last) begin
      node_pend_q <= 1'b1;
    end else if (bits.dec_valid) begin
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
    logic [    PSUM_W-1:0]             xmem_read;
    // verilator lint_on UNUSEDSIGNAL
    logic [NUM_STAGES-1:0][XSUM_W-1:0] combine_val;
    logic [    XSUM_W-1:0]             store_src;
    logic [   STAGE_W-1:0]             store_stage;
    logic [NUM_STAGES-1:0][PSUM_W-1:0] store_val;
    logic [NUM_STAGES-1:0][PSUM_W-1:0] store_mask;
    logic                              decision;

    assign xmem_read   = xmem_q[op.ps_ptr[l][op.stage]];
    assign decision    = bits.dec_bit[l];
    assign store_src   = bits.dec_valid ? {XSUM_W{decision}} : combine_val[op.stage];
    assign store_stage = bits.dec_valid ? node_stage_q : op.stage + 1'b1;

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
      end else if (bits.dec_valid && active_q[l]) begin
        logic [4:0] pc_next;
        pc_next = rotate(pc_q[l], pc_rotation(node_stage_q[1:0]));
        xcur_q[l] <= {XSUM_W{decision}};
        if (node_store_q) begin
          xmem_q[l] <= (xmem_q[l] & ~store_mask[store_stage]) | store_val[store_stage];
        end
        if (node_kind_q == NK_REP) begin
          pc_next[0] = pc_next[0] ^ decision;
          if (job_q.is_dci) begin
            crc_q[l] <= crc_q[l] ^ (decision ? node_col_q : '0);
          end else begin
            crc_q[l] <= crc_shift(crc_q[l][10:0], decision, job_q.crc_kind);
          end
        end
        pc_q[l] <= pc_next;
      end else if (fire && (op.kind == DOP_COMBINE) && active_q[l]) begin
        xcur_q[l] <= combine_val[op.stage];
        if (op.store && (store_stage < STAGE_W'(NUM_STAGES))) begin
          xmem_q[l] <= (xmem_q[l] & ~store_mask[store_stage]) | store_val[store_stage];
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
        g1_xmem_q[l] <= xmem_q[op.ps_ptr[l][op.stage-1'b1]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < MAX_L; l++) begin
      logic [MAX_N_LOG-1:0] base;
      base = (MAX_N_LOG'(1) << g1_stage_q) + (MAX_N_LOG'(g1_chunk_q) << LOG_P);
      psum_q[l] <= g1_xmem_q[l][base+:PE_PER_PATH];
    end
  end

  assign bits.psum = psum_q;

  // ===========================================================================
  // Path bit memory, one write-once bank a slot
  // ===========================================================================
  logic [BEAT_A_W-1:0]               beat_q;
  logic [BEAT_A_W-1:0]               beats_last;
  logic [   MAX_L-1:0][BITMEM_W-1:0] bitmem_rdata;
  logic [  SLOT_W-1:0]               winner_q;
  logic                              bit_we;
  logic [BEAT_A_W-1:0]               bit_word;
  logic [BITMEM_W-1:0]               bit_mask;

  assign bit_we   = bits.dec_valid && (node_kind_q == NK_REP);
  assign bit_word = node_addr_q[BIT_A_W+:BEAT_A_W];
  assign bit_mask = BITMEM_W'(1) << node_addr_q[BIT_A_W-1:0];

  for (genvar l = 0; l < MAX_L; l++) begin : g_bitmem
    mrn_ram_1r1w #(
        .WIDTH(BITMEM_W),
        .DEPTH(BITMEM_D)
    ) u_bits (
        .clk_i  (clk_i),
        .we_i   (bit_we && active_q[l]),
        .waddr_i(bit_word),
        .wdata_i({BITMEM_W{bits.dec_bit[l]}}),
        .wmask_i(bit_mask),
        .re_i   (state_q == S_DATA_RD),
        .raddr_i(beat_q),
        .rdata_o(bitmem_rdata[l])
    );
  end

  // ===========================================================================
  // Final choice
  // ===========================================================================
  // Smallest metric among passing slots, lowest slot on a tie, else the
  // smallest metric overall. One slot is compared a cycle.
  logic [  SLOT_W-1:0] scan_q;
  logic                best_pass_q;
  logic [METRIC_W-1:0] best_metric_q;
  logic                better;

  assign better = active_q[scan_q]
               && ((pass[scan_q] && !best_pass_q)
                || ((pass[scan_q] == best_pass_q) && (op.metric[scan_q] < best_metric_q)));

  // ===========================================================================
  // Payload write and report
  // ===========================================================================
  logic    [      ALEN_W:0] a_bytes;
  logic    [  BITMEM_W-1:0] beat_bits;
  logic    [AXI_STRB_W-1:0] beat_strb;
  status_e                  status_q;
  logic    [  METRIC_W-1:0] metric_q;

  assign a_bytes    = ({1'b0, job_q.a_len} + 12'd7) >> 3;
  assign beats_last = BEAT_A_W'((job_q.a_len - 1'b1) >> BIT_A_W);

  always_comb begin
    for (int unsigned i = 0; i < BITMEM_W; i++) begin
      beat_bits[i] = bitmem_rdata[winner_q][i] && ((32'(beat_q) * BITMEM_W + i) < 32'(job_q.a_len));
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
      scan_q        <= '0;
      winner_q      <= '0;
      best_pass_q   <= 1'b0;
      best_metric_q <= '0;
      beat_q        <= '0;
      status_q      <= ST_OK;
      metric_q      <= '0;
    end else begin
      if ((state_q != S_IDLE) && (state_q != S_RPT)) cycles_q <= cycles_q + 1'b1;

      case (state_q)
        S_IDLE: begin
          if (fire && (op.kind == DOP_START)) begin
            job_q    <= op.job;
            active_q <= op.active;
            cycles_q <= '0;
            state_q  <= S_RUN;
          end else if (fire && (op.kind == DOP_SKIP)) begin
            job_q    <= op.job;
            active_q <= '0;
            cycles_q <= '0;
            status_q <= op.job.status;
            metric_q <= '0;
            state_q  <= S_RPT;
          end
        end

        S_RUN: begin
          if (fire && (op.kind == DOP_END)) begin
            scan_q        <= '0;
            winner_q      <= '0;
            best_pass_q   <= 1'b0;
            best_metric_q <= '1;
            state_q       <= S_CHOOSE;
          end
        end

        S_CHOOSE: begin
          if (better || (scan_q == '0)) begin
            winner_q      <= scan_q;
            best_pass_q   <= pass[scan_q];
            best_metric_q <= op.metric[scan_q];
          end
          if (scan_q == SLOT_W'(MAX_L - 1)) begin
            beat_q  <= '0;
            state_q <= S_REQ;
          end else begin
            scan_q <= scan_q + 1'b1;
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

  assign wr.req_valid    = (state_q == S_REQ);
  assign wr.req_addr     = job_q.out_addr;
  assign wr.req_beats    = 11'(beats_last) + 11'd1;
  assign wr.dat_valid    = (state_q == S_DATA);
  assign wr.dat_data     = beat_bits;
  assign wr.dat_strb     = beat_strb;
  assign wr.dat_last     = (beat_q == beats_last);

  assign rpt.valid       = (state_q == S_RPT);
  assign rpt.job_id      = job_q.job_id;
  assign rpt.status      = status_q;
  assign rpt.metric      = metric_q;
  assign rpt.cycles      = cycles_q;

  assign op.ready_sel    = rst_ni && ((state_q == S_IDLE) || (state_q == S_RUN));
  assign op.idle_sel     = !node_pend_q && !g1_valid_q && !g2_valid_q;
  assign bits.job_active = (state_q != S_IDLE);

endmodule
