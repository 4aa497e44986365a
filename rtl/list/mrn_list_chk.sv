// =============================================================================
// mrn_list_chk.sv
// Assertions on path metrics and pointer tables
// =============================================================================

module mrn_list_chk
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [MAX_L-1:0]                             active,
    input logic [MAX_L-1:0]                             live,
    input logic                                         fork_wait,
    input logic                                         fork_done,
    input logic [MAX_L-1:0][    SLOT_W-1:0]             surv_parent,
    input logic [MAX_L-1:0][  METRIC_W-1:0]             surv_metric,
    input logic [MAX_L-1:0]                             surv_live,
    input logic                                         pen_valid,
    input logic [MAX_L-1:0][  METRIC_W-1:0]             metric,
    input logic [MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] llr_ptr,
    input logic [MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] ps_ptr
);

  logic ptr_in_range;
  logic ptr_single;
  logic live_prefix;
  logic surv_ordered;
  logic surv_from_live;

  always_comb begin
    live_prefix    = ((live & ~active) == '0);
    surv_ordered   = 1'b1;
    surv_from_live = 1'b1;
    for (int unsigned l = 1; l < MAX_L; l++) begin
      if (live[l] && !live[l-1]) live_prefix = 1'b0;
      if (surv_live[l] && (surv_metric[l] < surv_metric[l-1])) surv_ordered = 1'b0;
    end
    for (int unsigned l = 0; l < MAX_L; l++) begin
      if (surv_live[l] && !live[surv_parent[l]]) surv_from_live = 1'b0;
    end
  end

  a_live_prefix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_prefix)
  else $error("live slots are not a prefix of the list");

  a_fork_awaited :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fork_done |-> fork_wait)
  else $error("fork step without a fork operation");

  a_surv_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fork_done |-> surv_ordered)
  else $error("survivors out of metric order");

  a_surv_parent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fork_done |-> surv_from_live)
  else $error("survivor taken from a slot without a path");

  always_comb begin
    ptr_in_range = 1'b1;
    ptr_single   = 1'b1;
    for (int unsigned l = 0; l < MAX_L; l++) begin
      for (int unsigned s = 0; s < NUM_STAGES; s++) begin
        if ((32'(llr_ptr[l][s]) >= MAX_L) || (32'(ps_ptr[l][s]) >= MAX_L)) ptr_in_range = 1'b0;
      end
    end
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      if ((llr_ptr[0][s] != '0) || (ps_ptr[0][s] != '0)) ptr_single = 1'b0;
    end
  end

  a_ptr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_in_range)
  else $error("pointer outside the list");

  // With one path every stage of slot 0 lives in its own bank.
  a_ptr_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (active == MAX_L'(1)) |-> ptr_single)
  else $error("slot 0 points at another bank with one path");

  a_metric_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pen_valid && active[0] |=> (metric[0] >= $past(
      metric[0]
  )))
  else $error("path metric decreased");

endmodule
