// =============================================================================
// mrn_sched_arb.sv
// Fetch arbiter with priority, round robin and aging
// =============================================================================

module mrn_sched_arb
  import mrn_cfg_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  input  logic [NQ-1:0] waiting_i,
  input  logic [NQ-1:0] eligible_i,
  input  logic [NQ-1:0] class_i,
  input  logic [1:0]    prio_i [NQ],
  input  logic [15:0]   age_limit_i,
  input  logic          take_i,

  // registered grant
  output logic          grant_valid_o,
  output logic [QW-1:0] grant_queue_o,
  output logic [NQ-1:0] grant_oh_o,
  output logic          grant_class_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  localparam int unsigned NUM_LEVELS = 4;

  logic [15:0]   age_q      [NQ];
  logic [NQ-1:0] promoted_q;
  logic [NQ-1:0] older_q    [NQ];
  logic [QW-1:0] rr_ptr_q   [NUM_LEVELS];

  logic [NQ-1:0] promote_now;
  logic [NQ-1:0] promoted_elig;
  logic [NQ-1:0] level_mask [NUM_LEVELS];
  logic [NUM_LEVELS-1:0] level_any;
  logic [NUM_LEVELS-1:0] level_top;
  logic [NQ-1:0] ptr_ge     [NUM_LEVELS];
  logic [NQ-1:0] mask_hi    [NUM_LEVELS];
  logic [NQ-1:0] first_hi   [NUM_LEVELS];
  logic [NQ-1:0] first_any  [NUM_LEVELS];
  logic [NQ-1:0] level_oh   [NUM_LEVELS];
  logic [NQ-1:0] rr_oh;
  logic [NQ-1:0] oldest_oh;
  logic [NQ-1:0] grant_oh;
  logic          pick;
  logic          pick_promoted;
  logic [1:0]    top_level;

  logic          grant_valid_q;
  logic [NQ-1:0] grant_oh_q;
  logic [NQ-1:0] class_q;
  logic          grant_promoted_q;
  logic [1:0]    grant_level_q;
  logic [QW-1:0] grant_queue;

  logic [15:0]   age_d      [NQ];
  logic [NQ-1:0] promoted_d;
  logic [NQ-1:0] older_d    [NQ];
  logic [QW-1:0] rr_ptr_d;

  logic [5:0]            upset;
  logic [NQ-1:0]         age_upset;
  logic [NQ-1:0]         older_upset;
  logic [NUM_LEVELS-1:0] rr_ptr_upset;

  // ---------------------------------------------------------------------------
  // Search helpers, built as trees
  // ---------------------------------------------------------------------------
  // Lowest set bit of a vector as a one-hot vector: a prefix OR of the lower
  // bits in log2(NQ) levels, so the depth does not grow with the queue count.
  function automatic logic [NQ-1:0] first_one(logic [NQ-1:0] v);
    logic [NQ-1:0] below;
    below = v << 1;
    for (int unsigned d = 1; d < NQ; d = d * 2) below = below | (below << d);
    return v & ~below;
  endfunction

  // index of a one-hot vector, an OR per index bit
  function automatic logic [QW-1:0] encode(logic [NQ-1:0] oh);
    logic [QW-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < NQ; i++) idx = idx | (oh[i] ? QW'(i) : '0);
    return idx;
  endfunction

  // ---------------------------------------------------------------------------
  // Promotion
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      // A queue served in this cycle is not promoted (the age block below
      // clears it), and the promotion order it may write is never read for a
      // queue that is not promoted, so the grant stays off this term.
      promote_now[q] = waiting_i[q] && !promoted_q[q] &&
                       (age_limit_i != '0) && (age_q[q] > age_limit_i);
    end
  end

  assign promoted_elig = promoted_q & eligible_i;

  // oldest promoted queue: exactly one has no older promoted queue, so every
  // bit is found in parallel
  always_comb begin
    for (int unsigned a = 0; a < NQ; a++) begin
      oldest_oh[a] = promoted_elig[a] && ((promoted_elig & older_q[a]) == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Priority levels
  // ---------------------------------------------------------------------------
  // Each level runs its own round robin in parallel, taking the lowest
  // eligible queue at or above its pointer, else the lowest one. The top
  // level, found as a one-hot vector, only selects among the results, which
  // keeps the level search and the round robin side by side on the pick path.
  always_comb begin
    for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        level_mask[l][q] = eligible_i[q] && (prio_i[q] == 2'(l));
        ptr_ge[l][q]     = (QW'(q) >= rr_ptr_q[l]);
      end
      level_any[l] = (level_mask[l] != '0);
      mask_hi[l]   = level_mask[l] & ptr_ge[l];
      first_hi[l]  = first_one(mask_hi[l]);
      first_any[l] = first_one(level_mask[l]);
      level_oh[l]  = (mask_hi[l] != '0) ? first_hi[l] : first_any[l];
    end
    for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
      level_top[l] = level_any[l] && ((level_any >> (l + 1)) == '0);
    end
    rr_oh     = '0;
    top_level = '0;
    for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
      rr_oh     = rr_oh | (level_top[l] ? level_oh[l] : '0);
      top_level = top_level | (level_top[l] ? 2'(l) : 2'd0);
    end
  end

  assign pick_promoted = (promoted_elig != '0);
  assign grant_oh      = pick_promoted ? oldest_oh : rr_oh;
  assign pick          = take_i && (eligible_i != '0);

  // ---------------------------------------------------------------------------
  // Grant register
  // ---------------------------------------------------------------------------
  // The pick ends here. Every state that the grant moves, here and outside,
  // is updated from this register in the next cycle. The index and the
  // class are formed from the registered one-hot grant, the class from the
  // classes of the pick cycle.
  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_grant_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (pick),
    .q_o    (grant_valid_q),
    .upset_o(upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_grant_oh (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (pick ? grant_oh : '0),
    .q_o    (grant_oh_q),
    .upset_o(upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_class (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (class_i),
    .q_o    (class_q),
    .upset_o(upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_grant_promoted (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (pick_promoted),
    .q_o    (grant_promoted_q),
    .upset_o(upset[3])
  );

  mrn_tmr_reg #(
    .WIDTH (2)
  ) u_grant_level (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (top_level),
    .q_o    (grant_level_q),
    .upset_o(upset[4])
  );

  assign grant_queue   = encode(grant_oh_q);
  assign grant_valid_o = grant_valid_q;
  assign grant_oh_o    = grant_oh_q;
  assign grant_queue_o = grant_queue;
  assign grant_class_o = ((grant_oh_q & class_q) != '0);

  // ---------------------------------------------------------------------------
  // Age counters and promotion order
  // ---------------------------------------------------------------------------
  // older_q[b][a] is set when queue a was promoted before queue b.
  always_comb begin
    promoted_d = promoted_q;
    age_d      = age_q;
    older_d    = older_q;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (grant_oh_q[q] || !waiting_i[q]) begin
        age_d[q]      = '0;
        promoted_d[q] = 1'b0;
      end else begin
        if (age_q[q] != '1) age_d[q] = age_q[q] + 16'd1;
        if (promote_now[q]) promoted_d[q] = 1'b1;
      end
    end
    for (int unsigned b = 0; b < NQ; b++) begin
      for (int unsigned a = 0; a < NQ; a++) begin
        if (promote_now[b]) older_d[b][a] = promoted_q[a] || (promote_now[a] && a < b);
        else if (promote_now[a]) older_d[b][a] = 1'b0;
      end
    end
  end

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_promoted (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (promoted_d),
    .q_o    (promoted_q),
    .upset_o(upset[5])
  );

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    mrn_tmr_reg #(
      .WIDTH (16)
    ) u_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (age_d[q]),
      .q_o    (age_q[q]),
      .upset_o(age_upset[q])
    );

    mrn_tmr_reg #(
      .WIDTH (NQ)
    ) u_older (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (older_d[q]),
      .q_o    (older_q[q]),
      .upset_o(older_upset[q])
    );
  end

  // ---------------------------------------------------------------------------
  // Round-robin pointers
  // ---------------------------------------------------------------------------
  assign rr_ptr_d = (32'(grant_queue) == NQ - 1) ? '0 : grant_queue + 1'b1;

  for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_level
    mrn_tmr_reg #(
      .WIDTH (QW)
    ) u_rr_ptr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (grant_valid_q && !grant_promoted_q && (grant_level_q == 2'(l))),
      .d_i    (rr_ptr_d),
      .q_o    (rr_ptr_q[l]),
      .upset_o(rr_ptr_upset[l])
    );
  end

  assign upset_o = (upset != '0) || (age_upset != '0) || (older_upset != '0) ||
                   (rr_ptr_upset != '0);

endmodule
