// =============================================================================
// mrn_cons_rel.sv
// Reliability stream and information set selection
// =============================================================================

module mrn_cons_rel
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  start_i,
    input logic     [NLOG_W-1:0] n_log_i,
    input logic     [ELEN_W-1:0] e_len_i,
    input rm_mode_e              rm_mode_i,
    input logic     [KLEN_W-1:0] k_len_i,
    input logic     [KLEN_W-1:0] sel_total_i,
    input logic                  n_pc_wm_i,
    input logic     [KLEN_W-1:0] pf_limit_i,

    output logic             done_o,
    output logic [MAX_N-1:0] sel_o,
    output logic [MAX_N-1:0] pc_o
);

  localparam int unsigned STEPS = MAX_N / LANES;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned U_W = MAX_N_LOG;
  localparam int unsigned LANE_W = $clog2(LANES + 1);
  localparam int unsigned POP_W = $clog2(U_W + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  state_e              state_q;
  logic   [STEP_W-1:0] step_q;
  logic                issue;
  logic                issue_last;

  logic                v1_q;
  logic   [   U_W-1:0] u1_q       [LANES];
  logic                v2_q;
  logic   [ LANES-1:0] elig2_q;
  logic   [   U_W-1:0] u2_q       [LANES];
  logic                v3_q;
  logic   [ LANES-1:0] take3_q;
  logic   [ LANES-1:0] pc3_q;
  logic   [ LANES-1:0] cand3_q;
  logic   [   U_W-1:0] u3_q       [LANES];
  logic   [ POP_W-1:0] pop3_q     [LANES];

  logic   [KLEN_W-1:0] base_q;
  logic   [ MAX_N-1:0] sel_q;
  logic   [ MAX_N-1:0] pc_q;
  logic   [ POP_W-1:0] best_pop_q;
  logic   [   U_W-1:0] best_u_q;

  logic   [ LANES-1:0] elig;
  logic   [       2:0] shift;
  logic   [KLEN_W-1:0] rank       [LANES];
  logic   [LANE_W-1:0] prefix     [LANES];
  logic   [LANE_W-1:0] elig_count;
  logic   [ POP_W-1:0] lane_pop;
  logic   [   U_W-1:0] lane_u;
  logic                lane_hit;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  // Issue stops once enough survivors are ranked; entries still in flight
  // then rank past the total and are dropped.
  assign issue      = (state_q == ST_RUN);
  assign issue_last = (step_q == STEP_W'(STEPS - 1)) || (base_q >= sel_total_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      step_q  <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_RUN;
            step_q  <= '0;
          end
        end
        ST_RUN: begin
          step_q <= step_q + 1'b1;
          if (issue_last) state_q <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (!v1_q && !v2_q && !v3_q) state_q <= ST_FINISH;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign done_o = (state_q == ST_FINISH);
  assign sel_o  = sel_q;
  assign pc_o   = pc_q;

  // ---------------------------------------------------------------------------
  // Stage 1, table read from the most reliable end
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= issue;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_read
    always_ff @(posedge clk_i) begin
      if (issue) begin
        u1_q[l] <= mrn_tables_pkg::REL_SEQ[MAX_N-1-LANES*int'(step_q)-l];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, pre-frozen check
  // ---------------------------------------------------------------------------
  // The subblock position of u is found by inverting J(n) lane by lane:
  // the top five bits of u go through the inverse pattern, the rest pass.
  assign shift = 3'(n_log_i - NLOG_W'('d5));

  for (genvar l = 0; l < LANES; l++) begin : g_elig
    logic [    4:0] block;
    logic [U_W-1:0] low_mask;
    logic [U_W-1:0] sub_pos;
    logic           in_range;
    logic           frozen;

    assign block    = 5'(u1_q[l] >> shift);
    assign low_mask = (U_W'('d1) << shift) - U_W'('d1);
    assign sub_pos  = (U_W'(mrn_tables_pkg::SUB_INV[block]) << shift) | (u1_q[l] & low_mask);
    assign in_range = (ELEN_W'(u1_q[l]) < (ELEN_W'('d1) << n_log_i));

    always_comb begin
      frozen = 1'b0;
      if (rm_mode_i == RM_PUNCT) begin
        frozen = (KLEN_W'(u1_q[l]) < pf_limit_i) ||
                 (ELEN_W'(sub_pos) + e_len_i < (ELEN_W'('d1) << n_log_i));
      end else if (rm_mode_i == RM_SHORTEN) begin
        frozen = (ELEN_W'(sub_pos) >= e_len_i);
      end
    end

    assign elig[l] = in_range && !frozen;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_q) begin
      elig2_q <= elig;
      u2_q    <= u1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3, ranking
  // ---------------------------------------------------------------------------
  always_comb begin
    elig_count = '0;
    for (int l = 0; l < LANES; l++) begin
      prefix[l]  = elig_count;
      elig_count = elig_count + LANE_W'(elig2_q[l]);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_rank
    assign rank[l] = base_q + KLEN_W'(prefix[l]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v3_q   <= 1'b0;
      base_q <= '0;
    end else begin
      v3_q <= v2_q;
      if (start_i && (state_q == ST_IDLE)) begin
        base_q <= '0;
      end else if (v2_q) begin
        base_q <= base_q + KLEN_W'(elig_count);
      end
    end
  end

  // The last nPC - nPC_wm survivors are PC bits, the K most reliable are the
  // candidates for the minimum-weight PC bit.
  always_ff @(posedge clk_i) begin
    if (v2_q) begin
      for (int l = 0; l < LANES; l++) begin
        take3_q[l] <= elig2_q[l] && (rank[l] < sel_total_i);
        pc3_q[l]   <= elig2_q[l] && (rank[l] < sel_total_i) &&
                      (rank[l] >= k_len_i + KLEN_W'(n_pc_wm_i));
        cand3_q[l] <= elig2_q[l] && (rank[l] < k_len_i);
        pop3_q[l] <= POP_W'($countones(u2_q[l]));
      end
      u3_q <= u2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4, bitmaps and minimum row weight
  // ---------------------------------------------------------------------------
  always_comb begin
    lane_hit = 1'b0;
    lane_pop = '1;
    lane_u   = '0;
    for (int l = 0; l < LANES; l++) begin
      if (cand3_q[l] && (!lane_hit || (pop3_q[l] < lane_pop))) begin
        lane_hit = 1'b1;
        lane_pop = pop3_q[l];
        lane_u   = u3_q[l];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sel_q      <= '0;
      pc_q       <= '0;
      best_pop_q <= '1;
      best_u_q   <= '0;
    end else if (start_i && (state_q == ST_IDLE)) begin
      sel_q      <= '0;
      pc_q       <= '0;
      best_pop_q <= '1;
      best_u_q   <= '0;
    end else if (v3_q) begin
      for (int l = 0; l < LANES; l++) begin
        if (take3_q[l]) sel_q[u3_q[l]] <= 1'b1;
        if (pc3_q[l]) pc_q[u3_q[l]] <= 1'b1;
      end
      if (lane_hit && (lane_pop < best_pop_q)) begin
        best_pop_q <= lane_pop;
        best_u_q   <= lane_u;
      end
    end else if ((state_q == ST_DRAIN) && !v1_q && !v2_q && n_pc_wm_i) begin
      pc_q[best_u_q] <= 1'b1;
    end
  end

endmodule
