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
  input  logic [1:0]    prio_i [NQ],
  input  logic [15:0]   age_limit_i,
  input  logic          take_i,

  output logic          grant_valid_o,
  output logic [QW-1:0] grant_queue_o
);

  localparam int unsigned NUM_LEVELS = 4;

  logic [15:0]   age_q      [NQ];
  logic [NQ-1:0] promoted_q;
  logic [NQ-1:0] older_q    [NQ];
  logic [QW-1:0] rr_ptr_q   [NUM_LEVELS];

  logic [NQ-1:0] promote_now;
  logic [NQ-1:0] promoted_elig;
  logic [NQ-1:0] level_mask [NUM_LEVELS];
  logic [NQ-1:0] served;
  logic          pick_promoted;
  logic [QW-1:0] oldest_queue;
  logic [1:0]    top_level;
  logic [QW-1:0] rr_queue;

  // ---------------------------------------------------------------------------
  // Round-robin pick, first set bit at or above ptr
  // ---------------------------------------------------------------------------
  function automatic logic [QW-1:0] rr_pick(logic [NQ-1:0] mask, logic [QW-1:0] ptr);
    logic [QW-1:0] first_any;
    logic [QW-1:0] first_hi;
    logic          found_any;
    logic          found_hi;
    first_any = '0;
    first_hi  = '0;
    found_any = 1'b0;
    found_hi  = 1'b0;
    for (int unsigned i = 0; i < NQ; i++) begin
      if (mask[i] && !found_any) begin
        first_any = QW'(i);
        found_any = 1'b1;
      end
      if (mask[i] && !found_hi && (i >= 32'(ptr))) begin
        first_hi = QW'(i);
        found_hi = 1'b1;
      end
    end
    return found_hi ? first_hi : first_any;
  endfunction

  // ---------------------------------------------------------------------------
  // Promotion
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      promote_now[q] = waiting_i[q] && !promoted_q[q] && !served[q] &&
                       (age_limit_i != '0) && (age_q[q] > age_limit_i);
    end
  end

  assign promoted_elig = promoted_q & eligible_i;

  // oldest promoted queue, exactly one has no older promoted queue
  always_comb begin
    oldest_queue = '0;
    for (int unsigned a = 0; a < NQ; a++) begin
      if (promoted_elig[a] && ((promoted_elig & older_q[a]) == '0)) oldest_queue = QW'(a);
    end
  end

  // ---------------------------------------------------------------------------
  // Priority levels
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        level_mask[l][q] = eligible_i[q] && (prio_i[q] == 2'(l));
      end
    end
    top_level = '0;
    for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
      if (level_mask[l] != '0) top_level = 2'(l);
    end
  end

  assign rr_queue      = rr_pick(level_mask[top_level], rr_ptr_q[top_level]);
  assign pick_promoted = (promoted_elig != '0);
  assign grant_valid_o = (eligible_i != '0);
  assign grant_queue_o = pick_promoted ? oldest_queue : rr_queue;

  always_comb begin
    served = '0;
    if (grant_valid_o && take_i) served[grant_queue_o] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Age counters and promotion order
  // ---------------------------------------------------------------------------
  // older_q[b][a] is set when queue a was promoted before queue b.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      promoted_q <= '0;
      for (int unsigned q = 0; q < NQ; q++) begin
        age_q[q]   <= '0;
        older_q[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        if (served[q] || !waiting_i[q]) begin
          age_q[q]      <= '0;
          promoted_q[q] <= 1'b0;
        end else begin
          if (age_q[q] != '1) age_q[q] <= age_q[q] + 16'd1;
          if (promote_now[q]) promoted_q[q] <= 1'b1;
        end
      end
      for (int unsigned b = 0; b < NQ; b++) begin
        for (int unsigned a = 0; a < NQ; a++) begin
          if (promote_now[b]) older_q[b][a] <= promoted_q[a] || (promote_now[a] && a < b);
          else if (promote_now[a]) older_q[b][a] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Round-robin pointers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < NUM_LEVELS; l++) rr_ptr_q[l] <= '0;
    end else if (grant_valid_o && take_i && !pick_promoted) begin
      rr_ptr_q[top_level] <= (32'(rr_queue) == NQ - 1) ? '0 : rr_queue + 1'b1;
    end
  end

endmodule
