// =============================================================================
// mrn_list.sv
// Path metrics, list selection and lazy-copy pointer tables
// =============================================================================

module mrn_list
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mrn_dec_op_if.list  op,
    mrn_dec_llr_if.list lane
);

  localparam int unsigned CANDS = 2 * MAX_L;
  localparam int unsigned RANK_W = $clog2(CANDS);
  localparam int unsigned KEY_W = METRIC_W + 1;

  logic                                           fire;
  logic [  MAX_L-1:0]                             active_q;
  logic [  MAX_L-1:0]                             live_q;
  logic [  MAX_L-1:0][  METRIC_W-1:0]             metric_q;
  logic [  MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] llr_ptr_q;
  logic [  MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] ps_ptr_q;
  logic [STAGE_W-1:0]                             child;

  logic [  MAX_L-1:0][    SLOT_W-1:0]             surv_parent_q;
  logic [  MAX_L-1:0]                             surv_bit_q;
  logic [  MAX_L-1:0][  METRIC_W-1:0]             surv_metric_q;
  logic [  MAX_L-1:0]                             surv_live_q;

  assign fire  = op.valid && op.ready_list && op.ready_sel;
  assign child = op.stage - 1'b1;

  // ===========================================================================
  // Fork step tracking
  // ===========================================================================
  logic               fork_wait_q;
  logic               fork_done_q;
  logic [STAGE_W-1:0] node_stage_q;
  logic               node_store_q;
  logic               spec_q;
  logic               spc_q;
  logic               spec_more;
  logic               spec_go_q;
  logic               cand_go;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fork_wait_q <= 1'b0;
    end else if (fire && (op.kind == DOP_NODE) && op.fork_step && op.last) begin
      fork_wait_q <= 1'b1;
    end else if (fork_done_q && !spec_more) begin
      fork_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire && (op.kind == DOP_NODE)) begin
      node_stage_q <= op.stage;
      node_store_q <= op.store;
      spec_q       <= (op.node_kind == NK_RATE1) || (op.node_kind == NK_SPC);
      spc_q        <= (op.node_kind == NK_SPC);
    end
  end

  // ===========================================================================
  // Rate-1 and single-parity-check fork steps
  // ===========================================================================
  // Every slot keeps its own copy of the node's least reliable positions and
  // magnitudes and its decisions so far, and a survivor copies its parent's.
  // A Rate-1 node takes min(L - 1, size) steps from position 0, a
  // single-parity-check node min(L, size) - 1 steps from position 1, where a
  // flip also flips the least reliable position to keep the parity even.
  logic [MAX_L-1:0][      MAX_L-1:0][LOG_P-1:0] slot_pos_q;
  logic [MAX_L-1:0][      MAX_L-1:0][MAG_W-1:0] slot_mag_q;
  logic [MAX_L-1:0]                             weak_q;
  logic [MAX_L-1:0][PE_PER_PATH-1:0]            beta_q;
  logic [ SLOT_W:0]                             step_q;
  logic [ SLOT_W:0]                             step_last;
  logic [ SLOT_W:0]                             list_size;
  logic [  LOG_P:0]                             node_size;
  logic [  LOG_P:0]                             size_wide;
  logic [MAX_L-1:0][      PEN_W-1:0]            spec_pen;

  always_comb begin
    list_size = '0;
    for (int unsigned l = 0; l < MAX_L; l++) list_size = list_size + (SLOT_W + 1)'(active_q[l]);
  end

  // last step: min(L - 2, size - 1) for Rate-1, min(L - 1, size - 1) for SPC
  always_comb begin
    node_size = '0;
    if (node_stage_q <= STAGE_W'(LOG_P)) node_size = (LOG_P + 1)'(1) << node_stage_q;
    size_wide = (LOG_P + 1)'(list_size) - (spc_q ? '0 : (LOG_P + 1)'(1));
    if (size_wide < node_size) step_last = (SLOT_W + 1)'(size_wide - 1'b1);
    else step_last = (SLOT_W + 1)'(node_size - 1'b1);
  end

  assign spec_more = spec_q && (step_q != step_last);

  // penalty of the flip candidate of every slot at the current step
  always_comb begin
    for (int unsigned l = 0; l < MAX_L; l++) begin
      logic [MAG_W-1:0] mag;
      logic [MAG_W-1:0] weakest;
      mag     = slot_mag_q[l][step_q[SLOT_W-1:0]];
      weakest = slot_mag_q[l][0];
      if (!spc_q) spec_pen[l] = PEN_W'(mag);
      else if (weak_q[l]) spec_pen[l] = PEN_W'(mag) - PEN_W'(weakest);
      else spec_pen[l] = PEN_W'(mag) + PEN_W'(weakest);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) spec_go_q <= 1'b0;
    else spec_go_q <= (lane.spec_valid && fork_wait_q) || (fork_done_q && spec_more);
  end

  always_ff @(posedge clk_i) begin
    if (lane.spec_valid && fork_wait_q) begin
      step_q <= spc_q ? (SLOT_W + 1)'(1) : '0;
      for (int unsigned l = 0; l < MAX_L; l++) begin
        logic [PE_PER_PATH-1:0] weakest_mask;
        weakest_mask = PE_PER_PATH'(1) << lane.spec_pos[l][0];
        slot_pos_q[l] <= lane.spec_pos[l];
        slot_mag_q[l] <= lane.spec_mag[l];
        weak_q[l]     <= lane.spec_odd[l];
        beta_q[l]     <= lane.spec_hd[l] ^ ((spc_q && lane.spec_odd[l]) ? weakest_mask : '0);
      end
    end else if (fork_done_q && spec_q) begin
      step_q <= step_q + 1'b1;
      for (int unsigned l = 0; l < MAX_L; l++) begin
        logic [PE_PER_PATH-1:0] flip_mask;
        logic [     SLOT_W-1:0] parent;
        parent    = surv_parent_q[l];
        flip_mask = PE_PER_PATH'(1) << slot_pos_q[parent][step_q[SLOT_W-1:0]];
        if (spc_q) flip_mask = flip_mask ^ (PE_PER_PATH'(1) << slot_pos_q[parent][0]);
        slot_pos_q[l] <= slot_pos_q[parent];
        slot_mag_q[l] <= slot_mag_q[parent];
        weak_q[l]     <= weak_q[parent] ^ (surv_bit_q[l] && spc_q);
        beta_q[l]     <= beta_q[parent] ^ (surv_bit_q[l] ? flip_mask : '0);
      end
    end
  end

  // ===========================================================================
  // Candidates, one register stage after the penalties
  // ===========================================================================
  // Candidate c is bit (c mod 2) of parent slot c/2, so candidate order is
  // (parent slot, bit value). A candidate of a slot without a path is dead
  // and sorts behind every live one.
  logic                        cand_valid_q;
  logic [CANDS-1:0][KEY_W-1:0] cand_key_q;

  assign cand_go = (lane.pen_valid && fork_wait_q && !spec_q) || spec_go_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) cand_valid_q <= 1'b0;
    else cand_valid_q <= cand_go;
  end

  always_ff @(posedge clk_i) begin
    if (cand_go) begin
      for (int unsigned c = 0; c < CANDS; c++) begin
        logic [METRIC_W:0] sum;
        logic [ PEN_W-1:0] pen;
        if (spec_q) pen = (c % 2 == 1) ? spec_pen[c/2] : '0;
        else pen = (c % 2 == 1) ? lane.pen_one[c/2] : lane.pen_zero[c/2];
        sum = {1'b0, metric_q[c/2]} + (METRIC_W + 1)'(pen);
        // A dead candidate gets a fixed key, because the lanes of a slot
        // without a path may hold unknown values in simulation.
        if (!live_q[c/2]) cand_key_q[c] <= '1;
        else cand_key_q[c] <= {1'b0, (sum[METRIC_W] ? {METRIC_W{1'b1}} : sum[METRIC_W-1:0])};
      end
    end
  end

  // ===========================================================================
  // Selection stage 1, pairwise order
  // ===========================================================================
  // ahead_q[c][d] is set when candidate d sorts before candidate c. Keys tie
  // only on equal metrics, and then the lower candidate index goes first.
  logic                        order_valid_q;
  logic [CANDS-1:0][CANDS-1:0] ahead_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) order_valid_q <= 1'b0;
    else order_valid_q <= cand_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (cand_valid_q) begin
      for (int unsigned c = 0; c < CANDS; c++) begin
        for (int unsigned d = 0; d < CANDS; d++) begin
          if (d < c) ahead_q[c][d] <= (cand_key_q[d] <= cand_key_q[c]);
          else if (d > c) ahead_q[c][d] <= (cand_key_q[d] < cand_key_q[c]);
          else ahead_q[c][d] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Selection stage 2, rank and survivor placement
  // ===========================================================================
  // The candidate of rank r fills slot r. Ranks are distinct, so each slot
  // takes exactly one candidate.
  logic [CANDS-1:0][RANK_W-1:0] rank;


  always_comb begin
    for (int unsigned c = 0; c < CANDS; c++) begin
      rank[c] = '0;
      for (int unsigned d = 0; d < CANDS; d++) rank[c] = rank[c] + RANK_W'(ahead_q[c][d]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) fork_done_q <= 1'b0;
    else fork_done_q <= order_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (order_valid_q) begin
      for (int unsigned r = 0; r < MAX_L; r++) begin
        surv_parent_q[r] <= SLOT_W'(r);
        surv_bit_q[r]    <= 1'b0;
        surv_metric_q[r] <= '1;
        for (int unsigned c = 0; c < CANDS; c++) begin
          if (rank[c] == RANK_W'(r)) begin
            surv_parent_q[r] <= SLOT_W'(c / 2);
            surv_bit_q[r]    <= 1'(c % 2);
            surv_metric_q[r] <= cand_key_q[c][METRIC_W-1:0];
          end
        end
        // Live slots form a prefix, so c live slots fill slots below 2c,
        // capped at the list size.
        surv_live_q[r] <= live_q[r/2] && active_q[r];
      end
    end
  end

  // ===========================================================================
  // Path metrics
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= '0;
      live_q   <= '0;
      metric_q <= '0;
    end else if (fire && (op.kind == DOP_START)) begin
      active_q <= op.active;
      live_q   <= MAX_L'(1);
      metric_q <= '0;
    end else if (fork_done_q) begin
      live_q   <= surv_live_q;
      metric_q <= surv_metric_q;
    end else if (lane.spec_valid && fork_wait_q && spc_q) begin
      for (int unsigned l = 0; l < MAX_L; l++) begin
        if (live_q[l] && lane.spec_odd[l]) begin
          logic [METRIC_W:0] sum;
          sum = {1'b0, metric_q[l]} + (METRIC_W + 1)'(lane.spec_mag[l][0]);
          metric_q[l] <= sum[METRIC_W] ? '1 : sum[METRIC_W-1:0];
        end
      end
    end else if (lane.pen_valid && !fork_wait_q) begin
      for (int unsigned l = 0; l < MAX_L; l++) begin
        if (live_q[l]) begin
          logic [METRIC_W:0] sum;
          sum = {1'b0, metric_q[l]} + (METRIC_W + 1)'(lane.pen[l]);
          metric_q[l] <= sum[METRIC_W] ? '1 : sum[METRIC_W-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Pointer tables
  // ===========================================================================
  // A path always writes its own bank, so a write points the written stage
  // back at the path itself. A fork step copies the parent's rows, and the
  // stage its node stored then points at the new slot, whose own bank
  // received the decision.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < MAX_L; l++) begin
        for (int unsigned s = 0; s < NUM_STAGES; s++) begin
          llr_ptr_q[l][s] <= SLOT_W'(l);
          ps_ptr_q[l][s]  <= SLOT_W'(l);
        end
      end
    end else if (fork_done_q) begin
      for (int unsigned l = 0; l < MAX_L; l++) begin
        llr_ptr_q[l] <= llr_ptr_q[surv_parent_q[l]];
        ps_ptr_q[l]  <= ps_ptr_q[surv_parent_q[l]];
        if (node_store_q && (node_stage_q < STAGE_W'(NUM_STAGES))) begin
          ps_ptr_q[l][node_stage_q] <= SLOT_W'(l);
        end
      end
    end else if (fire) begin
      for (int unsigned l = 0; l < MAX_L; l++) begin
        if (op.kind == DOP_START) begin
          for (int unsigned s = 0; s < NUM_STAGES; s++) begin
            llr_ptr_q[l][s] <= SLOT_W'(l);
            ps_ptr_q[l][s]  <= SLOT_W'(l);
          end
        end else if (op.active[l] || active_q[l]) begin
          if (((op.kind == DOP_F) || (op.kind == DOP_G)) && (child < STAGE_W'(NUM_STAGES))) begin
            llr_ptr_q[l][child] <= SLOT_W'(l);
          end
          if ((op.kind == DOP_NODE) && op.store && (op.stage < STAGE_W'(NUM_STAGES))) begin
            ps_ptr_q[l][op.stage] <= SLOT_W'(l);
          end
          if ((op.kind == DOP_COMBINE) && op.store && (op.stage < STAGE_W'(NUM_STAGES - 1))) begin
            ps_ptr_q[l][op.stage+1'b1] <= SLOT_W'(l);
          end
        end
      end
    end
  end

  assign lane.llr_ptr   = llr_ptr_q;
  assign op.ps_ptr      = ps_ptr_q;
  assign op.metric      = metric_q;
  assign op.live        = live_q;
  assign op.fork_valid  = fork_done_q;
  assign op.fork_parent = surv_parent_q;
  assign op.fork_bit    = surv_bit_q;
  assign op.spec_beta   = beta_q;
  assign op.ready_list  = rst_ni;
  assign op.idle_list   = !fork_wait_q;

endmodule
