// =============================================================================
// mrn_sc_dp_chk.sv
// Assertions on the early operand selects of the datapath
// =============================================================================

module mrn_sc_dp_chk
  import mrn_cfg_pkg::*;
  import mrn_eng_pkg::*;
#(
    parameter int unsigned GROUPS = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                           s1_valid,
    input logic [STAGE_W-1:0]                             s1_stage,
    input logic                                           s1_channel,
    input logic [  MAX_L-1:0][    GROUPS-1:0][ MAX_L-1:0] bank,
    input logic [  MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] llr_ptr
);

  logic bank_match;

  // every copy names the bank of the path's pointer
  always_comb begin
    bank_match = 1'b0;
    for (int unsigned s = 0; s < NUM_STAGES; s++) begin
      if (s1_stage == STAGE_W'(s)) begin
        bank_match = 1'b1;
        for (int unsigned l = 0; l < MAX_L; l++) begin
          for (int unsigned g = 0; g < GROUPS; g++) begin
            if (bank[l][g] != (MAX_L'(1) << llr_ptr[l][s])) bank_match = 1'b0;
          end
        end
      end
    end
  end

  // The pointer is taken in the cycle of the handshake. mrn_list must not
  // change the stage's pointer before the bank read in the next cycle.
  a_pointer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s1_valid && !s1_channel |-> bank_match)
  else $error("bank select differs from the LLR pointer of the stage");

endmodule
