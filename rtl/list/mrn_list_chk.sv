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
    input logic                                         pen_valid,
    input logic [MAX_L-1:0][  METRIC_W-1:0]             metric,
    input logic [MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] llr_ptr,
    input logic [MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] ps_ptr
);

  logic ptr_in_range;
  logic ptr_single;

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
