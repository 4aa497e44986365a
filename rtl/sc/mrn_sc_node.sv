// =============================================================================
// mrn_sc_node.sv
// Node decision and penalty reduction for one path
// =============================================================================

module mrn_sc_node
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                              valid_i,
    input logic                              last_i,
    input nk_e                               kind_i,
    input logic [    STAGE_W-1:0]            stage_i,
    input logic [PE_PER_PATH-1:0][LLR_W-1:0] llr_i,
    input logic                              pc_bit_i,

    output logic             busy_o,
    output logic             pen_valid_o,
    output logic [PEN_W-1:0] pen_o,
    output logic             dec_valid_o,
    output logic             dec_bit_o
);

  // ===========================================================================
  // Reduction tree, one level a cycle
  // ===========================================================================
  // Level k+1 pairs lane i with lane i + P/2^(k+1), the order the g operations
  // of a repetition node use. A node of 2^s lanes below P enters at level
  // LOG_P - s, because the levels above it would only add zero lanes.
  logic [        LOG_P:0]                             valid_q;
  logic [        LOG_P:0]                             last_q;
  nk_e                                                kind_q  [LOG_P+1];
  logic [        LOG_P:0][PE_PER_PATH-1:0][LLR_W-1:0] fold_q;
  logic [        LOG_P:0][PE_PER_PATH-1:0][PEN_W-1:0] zero_q;
  logic [        LOG_P:0][PE_PER_PATH-1:0][PEN_W-1:0] one_q;
  logic [PE_PER_PATH-1:0][      PEN_W-1:0]            zero_in;
  logic [PE_PER_PATH-1:0][      PEN_W-1:0]            one_in;
  logic [    STAGE_W-1:0]                             entry;

  assign entry = (stage_i >= STAGE_W'(LOG_P)) ? '0 : STAGE_W'(LOG_P) - stage_i;

  always_comb begin
    for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
      zero_in[i] = llr_i[i][LLR_W-1] ? PEN_W'(mag8(llr_i[i])) : '0;
      one_in[i]  = llr_i[i][LLR_W-1] ? '0 : PEN_W'(mag8(llr_i[i]));
    end
  end

  for (genvar k = 0; k <= LOG_P; k++) begin : g_level
    logic enter;

    assign enter = valid_i && (entry == STAGE_W'(k));

    if (k == 0) begin : g_first
      always_ff @(posedge clk_i) begin
        if (!rst_ni) valid_q[k] <= 1'b0;
        else valid_q[k] <= enter;
      end

      always_ff @(posedge clk_i) begin
        last_q[k] <= last_i;
        kind_q[k] <= kind_i;
        fold_q[k] <= llr_i;
        zero_q[k] <= zero_in;
        one_q[k]  <= one_in;
      end
    end else begin : g_next
      localparam int unsigned HALF = PE_PER_PATH >> k;

      always_ff @(posedge clk_i) begin
        if (!rst_ni) valid_q[k] <= 1'b0;
        else valid_q[k] <= enter || valid_q[k-1];
      end

      always_ff @(posedge clk_i) begin
        if (enter) begin
          last_q[k] <= last_i;
          kind_q[k] <= kind_i;
          fold_q[k] <= llr_i;
          zero_q[k] <= zero_in;
          one_q[k]  <= one_in;
        end else begin
          last_q[k] <= last_q[k-1];
          kind_q[k] <= kind_q[k-1];
          fold_q[k] <= '0;
          zero_q[k] <= '0;
          one_q[k]  <= '0;
          for (int unsigned i = 0; i < HALF; i++) begin
            fold_q[k][i] <= sat8(
                {fold_q[k-1][i][LLR_W-1], fold_q[k-1][i]}
                                 + {fold_q[k-1][i+HALF][LLR_W-1], fold_q[k-1][i+HALF]}
            );
            zero_q[k][i] <= zero_q[k-1][i] + zero_q[k-1][i+HALF];
            one_q[k][i] <= one_q[k-1][i] + one_q[k-1][i+HALF];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Decision and penalty
  // ===========================================================================
  logic decision;

  always_comb begin
    case (kind_q[LOG_P])
      NK_REP:  decision = fold_q[LOG_P][0][LLR_W-1];
      NK_PC:   decision = pc_bit_i;
      default: decision = 1'b0;
    endcase
  end

  assign busy_o      = |valid_q;
  assign pen_valid_o = valid_q[LOG_P];
  assign pen_o       = decision ? one_q[LOG_P][0] : zero_q[LOG_P][0];
  assign dec_valid_o = valid_q[LOG_P] && last_q[LOG_P];
  assign dec_bit_o   = decision;

endmodule
