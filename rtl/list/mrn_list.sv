// =============================================================================
// mrn_list.sv
// Path metrics and lazy-copy pointer tables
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

  logic                                           fire;
  logic [  MAX_L-1:0]                             active_q;
  logic [  MAX_L-1:0][  METRIC_W-1:0]             metric_q;
  logic [  MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] llr_ptr_q;
  logic [  MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] ps_ptr_q;
  logic [STAGE_W-1:0]                             child;

  assign fire  = op.valid && op.ready_list && op.ready_sel;
  assign child = op.stage - 1'b1;

  // ===========================================================================
  // Path metrics
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= '0;
      metric_q <= '0;
    end else if (fire && (op.kind == DOP_START)) begin
      active_q <= op.active;
      metric_q <= '0;
    end else if (lane.pen_valid) begin
      for (int unsigned l = 0; l < MAX_L; l++) begin
        if (active_q[l]) begin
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
  // back at the path itself.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < MAX_L; l++) begin
        for (int unsigned s = 0; s < NUM_STAGES; s++) begin
          llr_ptr_q[l][s] <= SLOT_W'(l);
          ps_ptr_q[l][s]  <= SLOT_W'(l);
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

  assign lane.llr_ptr  = llr_ptr_q;
  assign op.ps_ptr     = ps_ptr_q;
  assign op.metric     = metric_q;
  assign op.ready_list = rst_ni;
  assign op.idle_list  = 1'b1;

endmodule
