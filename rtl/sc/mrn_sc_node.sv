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
  // LOG_P - s, because the levels above it would only add zero lanes. Level k
  // holds P/2^k lanes, and its penalty sums grow by one bit a level.
  logic [        LOG_P:0]            level_valid;
  logic [PE_PER_PATH-1:0][MAG_W-1:0] zero_in;
  logic [PE_PER_PATH-1:0][MAG_W-1:0] one_in;
  logic [    STAGE_W-1:0]            entry;

  assign entry = (stage_i >= STAGE_W'(LOG_P)) ? '0 : STAGE_W'(LOG_P) - stage_i;

  always_comb begin
    for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
      zero_in[i] = llr_i[i][LLR_W-1] ? mag8(llr_i[i]) : '0;
      one_in[i]  = llr_i[i][LLR_W-1] ? '0 : mag8(llr_i[i]);
    end
  end

  for (genvar k = 0; k <= LOG_P; k++) begin : g_level
    localparam int unsigned LANES = PE_PER_PATH >> k;
    localparam int unsigned SUM_W = MAG_W + k;

    logic                        enter;
    logic                        valid_q;
    logic                        last_q;
    nk_e                         kind_q;
    logic [LANES-1:0][LLR_W-1:0] fold_q;
    logic [LANES-1:0][SUM_W-1:0] zero_q;
    logic [LANES-1:0][SUM_W-1:0] one_q;

    assign enter          = valid_i && (entry == STAGE_W'(k));
    assign level_valid[k] = valid_q;

    if (k == 0) begin : g_first
      always_ff @(posedge clk_i) begin
        if (!rst_ni) valid_q <= 1'b0;
        else valid_q <= enter;
      end

      always_ff @(posedge clk_i) begin
        last_q <= last_i;
        kind_q <= kind_i;
        fold_q <= llr_i;
        zero_q <= zero_in;
        one_q  <= one_in;
      end
    end else begin : g_next
      always_ff @(posedge clk_i) begin
        if (!rst_ni) valid_q <= 1'b0;
        else valid_q <= enter || g_level[k-1].valid_q;
      end

      always_ff @(posedge clk_i) begin
        if (enter) begin
          last_q <= last_i;
          kind_q <= kind_i;
          for (int unsigned i = 0; i < LANES; i++) begin
            fold_q[i] <= llr_i[i];
            zero_q[i] <= SUM_W'(zero_in[i]);
            one_q[i]  <= SUM_W'(one_in[i]);
          end
        end else begin
          last_q <= g_level[k-1].last_q;
          kind_q <= g_level[k-1].kind_q;
          for (int unsigned i = 0; i < LANES; i++) begin
            fold_q[i] <= sat8(
                {g_level[k-1].fold_q[i][LLR_W-1], g_level[k-1].fold_q[i]}
                + {g_level[k-1].fold_q[i+LANES][LLR_W-1], g_level[k-1].fold_q[i+LANES]}
            );
            zero_q[i] <= SUM_W'(g_level[k-1].zero_q[i]) + SUM_W'(g_level[k-1].zero_q[i+LANES]);
            one_q[i]  <= SUM_W'(g_level[k-1].one_q[i]) + SUM_W'(g_level[k-1].one_q[i+LANES]);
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
    case (g_level[LOG_P].kind_q)
      NK_REP:  decision = g_level[LOG_P].fold_q[0][LLR_W-1];
      NK_PC:   decision = pc_bit_i;
      default: decision = 1'b0;
    endcase
  end

  // ===========================================================================
  // Least reliable positions
  // ===========================================================================
  // Lanes are ordered by (|a|, lane) with the lanes outside the node last, and
  // the first MAX_L of that order are kept with their magnitudes. Groups of
  // MAX_L lanes are sorted first, and each later round merges two sorted
  // groups into the lower half of their union.
  localparam int unsigned GROUP = (MAX_L < PE_PER_PATH) ? MAX_L : PE_PER_PATH;
  localparam int unsigned GROUPS = PE_PER_PATH / GROUP;
  localparam int unsigned ROUNDS = (GROUPS > 1) ? $clog2(GROUPS) : 0;
  localparam int unsigned KEY_W = 1 + MAG_W + LOG_P;

  typedef logic [GROUP-1:0][KEY_W-1:0] group_t;

  // bitonic sort, ascending
  function automatic group_t sort_group(group_t keys);
    group_t     value;
    logic [KEY_W-1:0] low;
    value = keys;
    for (int unsigned size = 2; size <= GROUP; size = size * 2) begin
      for (int unsigned stride = size / 2; stride > 0; stride = stride / 2) begin
        for (int unsigned i = 0; i < GROUP; i++) begin
          if (((i ^ stride) > i) && ((value[i] > value[i^stride]) == ((i & size) == 0))) begin
            low               = value[i^stride];
            value[i^stride] = value[i];
            value[i]          = low;
          end
        end
      end
    end
    return value;
  endfunction

  // lower half of two ascending groups, ascending
  function automatic group_t merge_low(group_t first, group_t second);
    group_t     value;
    logic [KEY_W-1:0] low;
    for (int unsigned i = 0; i < GROUP; i++) begin
      value[i] = (first[i] < second[GROUP-1-i]) ? first[i] : second[GROUP-1-i];
    end
    for (int unsigned stride = GROUP / 2; stride > 0; stride = stride / 2) begin
      for (int unsigned i = 0; i < GROUP; i++) begin
        if (((i ^ stride) > i) && (value[i] > value[i^stride])) begin
          low               = value[i^stride];
          value[i^stride] = value[i];
          value[i]          = low;
        end
      end
    end
    return value;
  endfunction

  logic                        spec_in;
  logic                        e1_valid_q;
  logic [GROUPS-1:0][ GROUP-1:0][KEY_W-1:0] e1_key_q;
  logic [PE_PER_PATH-1:0]      e1_hd_q;
  logic                        e2_valid_q;
  logic [GROUPS-1:0][ GROUP-1:0][KEY_W-1:0] e2_key_q;
  logic [PE_PER_PATH-1:0]      e2_hd_q;
  logic                        e2_odd_q;
  logic [       ROUNDS:0]      round_valid;

  assign spec_in = valid_i && ((kind_i == NK_RATE1) || (kind_i == NK_SPC));

  // keys and hard decisions
  always_ff @(posedge clk_i) begin
    if (!rst_ni) e1_valid_q <= 1'b0;
    else e1_valid_q <= spec_in;
  end

  always_ff @(posedge clk_i) begin
    if (spec_in) begin
      for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
        logic in_node;
        in_node                        = (i < (1 << stage_i));
        e1_key_q[i/GROUP][i%GROUP] <= {!in_node, mag8(llr_i[i]), LOG_P'(i)};
        e1_hd_q[i]                     <= in_node && llr_i[i][LLR_W-1];
      end
    end
  end

  // group sort
  always_ff @(posedge clk_i) begin
    if (!rst_ni) e2_valid_q <= 1'b0;
    else e2_valid_q <= e1_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (e1_valid_q) begin
      e2_hd_q  <= e1_hd_q;
      e2_odd_q <= ^e1_hd_q;
      for (int unsigned g = 0; g < GROUPS; g++) e2_key_q[g] <= sort_group(e1_key_q[g]);
    end
  end

  // merge rounds, one a cycle
  for (genvar r = 0; r <= ROUNDS; r++) begin : g_round
    localparam int unsigned WIDTH = GROUPS >> r;

    logic                                 valid_q;
    logic [WIDTH-1:0][GROUP-1:0][KEY_W-1:0] key_q;
    logic [PE_PER_PATH-1:0]               hd_q;
    logic                                 odd_q;

    assign round_valid[r] = valid_q;

    if (r == 0) begin : g_sorted
      assign valid_q = e2_valid_q;
      assign key_q   = e2_key_q;
      assign hd_q    = e2_hd_q;
      assign odd_q   = e2_odd_q;
    end else begin : g_merge
      always_ff @(posedge clk_i) begin
        if (!rst_ni) valid_q <= 1'b0;
        else valid_q <= g_round[r-1].valid_q;
      end

      always_ff @(posedge clk_i) begin
        if (g_round[r-1].valid_q) begin
          hd_q  <= g_round[r-1].hd_q;
          odd_q <= g_round[r-1].odd_q;
          for (int unsigned g = 0; g < WIDTH; g++) begin
            key_q[g] <= merge_low(g_round[r-1].key_q[2*g], g_round[r-1].key_q[2*g+1]);
          end
        end
      end
    end
  end

  // outputs, the first MAX_L of the order
  always_comb begin
    for (int unsigned k = 0; k < MAX_L; k++) begin
      spec_pos_o[k] = '0;
      spec_mag_o[k] = '0;
      if (k < GROUP) begin
        spec_pos_o[k] = g_round[ROUNDS].key_q[0][k][LOG_P-1:0];
        spec_mag_o[k] = g_round[ROUNDS].key_q[0][k][LOG_P+:MAG_W];
      end
    end
  end

  assign spec_valid_o = round_valid[ROUNDS];
  assign spec_hd_o    = g_round[ROUNDS].hd_q;
  assign spec_odd_o   = g_round[ROUNDS].odd_q;

  assign busy_o       = (|level_valid) || e1_valid_q || (|round_valid);
  assign pen_valid_o  = level_valid[LOG_P];
  assign pen_o        = decision ? g_level[LOG_P].one_q[0] : g_level[LOG_P].zero_q[0];
  assign pen_zero_o   = g_level[LOG_P].zero_q[0];
  assign pen_one_o    = g_level[LOG_P].one_q[0];
  assign dec_valid_o  = level_valid[LOG_P] && g_level[LOG_P].last_q;
  assign dec_bit_o    = decision;

endmodule
