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
  localparam int unsigned DIFF_W = KLEN_W + 2;
  localparam int unsigned SHIFTS = MAX_N_LOG - 4;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  typedef struct packed {
    logic             hit;
    logic [POP_W-1:0] pop;
    logic [U_W-1:0]   u;
  } weight_t;

  state_e               state_q;
  logic    [STEP_W-1:0] step_q;
  logic                 issue;
  logic                 issue_last;
  logic                 busy;

  logic                 v1_q;
  logic    [STEP_W-1:0] step1_q;
  logic    [   U_W-1:0] u1_q         [LANES];
  logic    [   U_W-1:0] sub1_q       [LANES];
  logic                 v2_q;
  logic    [STEP_W-1:0] step2_q;
  logic    [ LANES-1:0] elig2_q;
  logic    [   U_W-1:0] u2_q         [LANES];
  logic                 v3_q;
  logic    [STEP_W-1:0] step3_q;
  logic    [ LANES-1:0] elig3_q;
  logic    [LANE_W-1:0] prefix3_q    [LANES];
  logic    [LANE_W-1:0] count3_q;
  logic    [   U_W-1:0] u3_q         [LANES];
  logic    [ POP_W-1:0] pop3_q       [LANES];
  logic                 v4_q;
  logic    [STEP_W-1:0] step4_q;
  logic    [ LANES-1:0] take4_q;
  logic    [ LANES-1:0] pc4_q;
  logic    [ LANES-1:0] cand4_q;
  logic    [   U_W-1:0] u4_q         [LANES];
  logic    [ POP_W-1:0] pop4_q       [LANES];
  logic                 v5_q;
  weight_t              lane_best5_q;

  logic    [KLEN_W-1:0] base_q;
  logic    [ MAX_N-1:0] sel_q;
  logic    [ MAX_N-1:0] pc_q;
  logic    [ POP_W-1:0] best_pop_q;
  logic    [   U_W-1:0] best_u_q;

  logic    [ LANES-1:0] elig;
  logic    [SHIFTS-1:0] shift_hot_q;
  logic    [ELEN_W-1:0] n_full_q;
  logic    [ELEN_W-1:0] punct_room_q;
  logic    [LANE_W-1:0] prefix       [LANES];
  logic    [LANE_W-1:0] elig_count;
  logic    [LANE_W-1:0] take_room;
  logic    [LANE_W-1:0] cand_room;
  logic    [LANE_W-1:0] pc_floor;
  logic    [ STEPS-1:0] step4_hit;
  weight_t              lane_best;

  // Clamp a signed distance from base_q to the lane prefix range 0 to LANES
  function automatic logic [LANE_W-1:0] clamp_lanes(logic signed [DIFF_W-1:0] distance);
    if (distance < 0) return '0;
    if (distance > $signed(DIFF_W'(LANES))) return LANE_W'(LANES);
    return LANE_W'(distance);
  endfunction

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  // Issue stops once enough survivors are ranked; entries still in flight
  // then rank past the total and are dropped.
  assign issue      = (state_q == ST_RUN);
  assign issue_last = (step_q == STEP_W'(STEPS - 1)) || (base_q >= sel_total_i);
  assign busy       = v1_q || v2_q || v3_q || v4_q || v5_q;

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
          if (!busy) state_q <= ST_FINISH;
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
      v5_q <= 1'b0;
    end else begin
      v1_q <= issue;
      v2_q <= v1_q;
      v3_q <= v2_q;
      v4_q <= v3_q;
      v5_q <= v4_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Job constants
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i && (state_q == ST_IDLE)) begin
      shift_hot_q  <= SHIFTS'(1) << (n_log_i - NLOG_W'('d5));
      n_full_q     <= ELEN_W'('d1) << n_log_i;
      punct_room_q <= (ELEN_W'('d1) << n_log_i) - e_len_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1, table read from the most reliable end, subblock position
  // ---------------------------------------------------------------------------
  // The subblock position of u is found by inverting J(n) lane by lane:
  // the top five bits of u go through the inverse pattern, the rest pass.
  // Each code length has a candidate of its own with a fixed shift, picked by
  // a one-hot job register, so that no register bit steers the shifters of
  // all lanes. Synthesis of the whole block buffered such a bit as a long
  // chain of inverters.
  always_ff @(posedge clk_i) begin
    if (issue) step1_q <= step_q;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_read
    logic [U_W-1:0] u;
    logic [U_W-1:0] sub;

    assign u = mrn_tables_pkg::REL_SEQ[MAX_N-1-LANES*int'(step_q)-l];

    always_comb begin
      sub = '0;
      for (int s = 0; s < SHIFTS; s++) begin
        sub = sub | ({U_W{shift_hot_q[s]}} &
                     ((U_W'(mrn_tables_pkg::SUB_INV[5'(u >> s)]) << s) | (u & U_W'((1 << s) - 1))));
      end
    end

    always_ff @(posedge clk_i) begin
      if (issue) begin
        u1_q[l]   <= u;
        sub1_q[l] <= sub;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2, pre-frozen check
  // ---------------------------------------------------------------------------
  // Punctured: sub + E < N is sub < N - E
  for (genvar l = 0; l < LANES; l++) begin : g_elig
    logic in_range;
    logic frozen;

    assign in_range = (ELEN_W'(u1_q[l]) < n_full_q);

    always_comb begin
      frozen = 1'b0;
      if (rm_mode_i == RM_PUNCT) begin
        frozen = (KLEN_W'(u1_q[l]) < pf_limit_i) || (ELEN_W'(sub1_q[l]) < punct_room_q);
      end else if (rm_mode_i == RM_SHORTEN) begin
        frozen = (ELEN_W'(sub1_q[l]) >= e_len_i);
      end
    end

    assign elig[l] = in_range && !frozen;
  end

  always_ff @(posedge clk_i) begin
    if (v1_q) begin
      step2_q <= step1_q;
      elig2_q <= elig;
      u2_q    <= u1_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3, prefix count of the eligible lanes
  // ---------------------------------------------------------------------------
  // Each prefix is its own population count, so no lane waits on the one below
  for (genvar l = 0; l < LANES; l++) begin : g_prefix
    localparam logic [LANES-1:0] BELOW = LANES'((1 << l) - 1);
    assign prefix[l] = LANE_W'($countones(elig2_q & BELOW));
  end

  assign elig_count = prefix[LANES-1] + LANE_W'(elig2_q[LANES-1]);

  always_ff @(posedge clk_i) begin
    if (v2_q) begin
      step3_q   <= step2_q;
      elig3_q   <= elig2_q;
      prefix3_q <= prefix;
      count3_q  <= elig_count;
      u3_q      <= u2_q;
      for (int l = 0; l < LANES; l++) pop3_q[l] <= POP_W'($countones(u2_q[l]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4, ranking
  // ---------------------------------------------------------------------------
  // Rank base + prefix is compared as prefix against the room left above
  // base_q, so the lane compares do not wait for the 11-bit add.
  assign take_room = clamp_lanes(DIFF_W'(sel_total_i) - DIFF_W'(base_q));
  assign cand_room = clamp_lanes(DIFF_W'(k_len_i) - DIFF_W'(base_q));
  assign pc_floor  = clamp_lanes(DIFF_W'(k_len_i) + DIFF_W'(n_pc_wm_i) - DIFF_W'(base_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (start_i && (state_q == ST_IDLE)) begin
      base_q <= '0;
    end else if (v3_q) begin
      base_q <= base_q + KLEN_W'(count3_q);
    end
  end

  // The last nPC - nPC_wm survivors are PC bits, the K most reliable are the
  // candidates for the minimum-weight PC bit.
  always_ff @(posedge clk_i) begin
    if (v3_q) begin
      for (int l = 0; l < LANES; l++) begin
        take4_q[l] <= elig3_q[l] && (prefix3_q[l] < take_room);
        pc4_q[l]   <= elig3_q[l] && (prefix3_q[l] < take_room) && (prefix3_q[l] >= pc_floor);
        cand4_q[l] <= elig3_q[l] && (prefix3_q[l] < cand_room);
      end
      step4_q <= step3_q;
      u4_q    <= u3_q;
      pop4_q  <= pop3_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5, bitmaps and lane minimum row weight
  // ---------------------------------------------------------------------------
  // Lane l of step s always reads table entry MAX_N - 1 - LANES*s - l, so
  // every bitmap bit has exactly one lane and step that can set it. The write
  // is a constant wire per bit instead of sixteen decoded indices.
  always_comb begin
    step4_hit = '0;
    step4_hit[step4_q] = v4_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sel_q <= '0;
      pc_q  <= '0;
    end else if (start_i && (state_q == ST_IDLE)) begin
      sel_q <= '0;
      pc_q  <= '0;
    end else begin
      for (int s = 0; s < STEPS; s++) begin
        for (int l = 0; l < LANES; l++) begin
          if (step4_hit[s] && take4_q[l]) sel_q[mrn_tables_pkg::REL_SEQ[MAX_N-1-LANES*s-l]] <= 1'b1;
          if (step4_hit[s] && pc4_q[l]) pc_q[mrn_tables_pkg::REL_SEQ[MAX_N-1-LANES*s-l]] <= 1'b1;
        end
      end
      if ((state_q == ST_DRAIN) && !busy && n_pc_wm_i) pc_q[best_u_q] <= 1'b1;
    end
  end

  // Comparator tree, the lower lane wins a tie as in a serial scan
  always_comb begin
    weight_t node[2*LANES-1];
    for (int l = 0; l < LANES; l++) begin
      node[LANES-1+l].hit = cand4_q[l];
      node[LANES-1+l].pop = pop4_q[l];
      node[LANES-1+l].u   = u4_q[l];
    end
    for (int n = LANES - 2; n >= 0; n--) begin
      if (node[2*n+2].hit && (!node[2*n+1].hit || (node[2*n+2].pop < node[2*n+1].pop))) begin
        node[n] = node[2*n+2];
      end else begin
        node[n] = node[2*n+1];
      end
    end
    lane_best = node[0];
  end

  always_ff @(posedge clk_i) begin
    if (v4_q) lane_best5_q <= lane_best;
  end

  // ---------------------------------------------------------------------------
  // Stage 6, running minimum
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      best_pop_q <= '1;
      best_u_q   <= '0;
    end else if (start_i && (state_q == ST_IDLE)) begin
      best_pop_q <= '1;
      best_u_q   <= '0;
    end else if (v5_q && lane_best5_q.hit && (lane_best5_q.pop < best_pop_q)) begin
      best_pop_q <= lane_best5_q.pop;
      best_u_q   <= lane_best5_q.u;
    end
  end

endmodule
