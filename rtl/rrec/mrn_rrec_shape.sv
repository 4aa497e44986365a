// =============================================================================
// mrn_rrec_shape.sv
// Input LLR shift and 6-bit saturation
// =============================================================================

module mrn_rrec_shape
  import mrn_pkg::*;
#(
  localparam int unsigned LANES = LLR_PER_WORD
) (
  input  logic [2:0]                 shift_i,
  input  logic [LANES*LLR_IN_W-1:0]  in_data_i,
  output logic [LANES*LLR_CH_W-1:0]  out_data_o
);

  localparam logic signed [LLR_IN_W-1:0] LLR_MAX = LLR_IN_W'(2 ** (LLR_CH_W - 1) - 1);
  localparam logic signed [LLR_IN_W-1:0] LLR_MIN = LLR_IN_W'(-(2 ** (LLR_CH_W - 1)));

  logic signed [LLR_IN_W-1:0] shifted [LANES];

  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      shifted[i] = $signed(in_data_i[LLR_IN_W*i+:LLR_IN_W]) >>> shift_i;
      if (shifted[i] > LLR_MAX) begin
        out_data_o[LLR_CH_W*i+:LLR_CH_W] = LLR_CH_W'(LLR_MAX);
      end else if (shifted[i] < LLR_MIN) begin
        out_data_o[LLR_CH_W*i+:LLR_CH_W] = LLR_CH_W'(LLR_MIN);
      end else begin
        out_data_o[LLR_CH_W*i+:LLR_CH_W] = shifted[i][LLR_CH_W-1:0];
      end
    end
  end

endmodule
