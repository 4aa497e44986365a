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
    output logic [PEN_W-1:0] pen_zero_o,
    output logic [PEN_W-1:0] pen_one_o,
    output logic             dec_valid_o,
    output logic             dec_bit_o,

    // Rate-1 and single-parity-check nodes
    output logic                              spec_valid_o,
    output logic [PE_PER_PATH-1:0]            spec_hd_o,
    output logic                              spec_odd_o,
    output logic [      MAX_L-1:0][LOG_P-1:0] spec_pos_o,
    output logic [      MAX_L-1:0][MAG_W-1:0] spec_mag_o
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

  // ===========================================================================
  // Least reliable positions, three cycles
  // ===========================================================================
  // Lanes are ranked by (|a|, lane) with the lanes outside the node last, and
  // the first MAX_L ranks are kept with their magnitudes.
  localparam int unsigned KEY_W = MAG_W + 1;

  logic                              e1_valid_q;
  logic                              e2_valid_q;
  logic                              e3_valid_q;
  logic [PE_PER_PATH-1:0][KEY_W-1:0] e1_key_q;
  logic [PE_PER_PATH-1:0]            e1_hd_q;
  logic [PE_PER_PATH-1:0][KEY_W-1:0] e2_key_q;
  logic [PE_PER_PATH-1:0][LOG_P-1:0] e2_rank_q;
  logic [PE_PER_PATH-1:0]            e2_hd_q;
  logic [PE_PER_PATH-1:0]            e3_hd_q;
  logic                              e3_odd_q;
  logic [      MAX_L-1:0][LOG_P-1:0] e3_pos_q;
  logic [      MAX_L-1:0][MAG_W-1:0] e3_mag_q;
  logic                              spec_in;

  assign spec_in = valid_i && ((kind_i == NK_RATE1) || (kind_i == NK_SPC));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= spec_in;
      e2_valid_q <= e1_valid_q;
      e3_valid_q <= e2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spec_in) begin
      for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
        logic in_node;
        in_node = (i < (1 << stage_i));
        e1_key_q[i] <= {!in_node, mag8(llr_i[i])};
        e1_hd_q[i]  <= in_node && llr_i[i][LLR_W-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e1_valid_q) begin
      e2_key_q <= e1_key_q;
      e2_hd_q  <= e1_hd_q;
      for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
        logic [LOG_P:0] rank;
        rank = '0;
        for (int unsigned j = 0; j < PE_PER_PATH; j++) begin
          if (j < i) rank = rank + (LOG_P + 1)'(e1_key_q[j] <= e1_key_q[i]);
          else if (j > i) rank = rank + (LOG_P + 1)'(e1_key_q[j] < e1_key_q[i]);
        end
        e2_rank_q[i] <= rank[LOG_P-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e2_valid_q) begin
      e3_hd_q  <= e2_hd_q;
      e3_odd_q <= ^e2_hd_q;
      for (int unsigned k = 0; k < MAX_L; k++) begin
        e3_pos_q[k] <= '0;
        e3_mag_q[k] <= '0;
        for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
          if (32'(e2_rank_q[i]) == k) begin
            e3_pos_q[k] <= LOG_P'(i);
            e3_mag_q[k] <= e2_key_q[i][MAG_W-1:0];
          end
        end
      end
    end
  end

  assign spec_valid_o = e3_valid_q;
  assign spec_hd_o    = e3_hd_q;
  assign spec_odd_o   = e3_odd_q;
  assign spec_pos_o   = e3_pos_q;
  assign spec_mag_o   = e3_mag_q;

  assign busy_o       = (|valid_q) || e1_valid_q || e2_valid_q || e3_valid_q;
  assign pen_valid_o  = valid_q[LOG_P];
  assign pen_o        = decision ? one_q[LOG_P][0] : zero_q[LOG_P][0];
  assign pen_zero_o   = zero_q[LOG_P][0];
  assign pen_one_o    = one_q[LOG_P][0];
  assign dec_valid_o  = valid_q[LOG_P] && last_q[LOG_P];
  assign dec_bit_o    = decision;

endmodule
