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
    input logic [PE_PER_PATH-1:0]            lanes_i,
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
  // holds P/2^k lanes, and its penalty sums grow by one bit a level. Level 0
  // is the input itself, so a node of P lanes is folded once on its way in.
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

    if (k == 0) begin : g_input
      assign valid_q = enter;
      assign last_q  = last_i;
      assign kind_q  = kind_i;
      assign fold_q  = llr_i;
      assign zero_q  = zero_in;
      assign one_q   = one_in;
    end else begin : g_next
      logic                        valid_d;
      logic                        last_d;
      nk_e                         kind_d;
      logic [LANES-1:0][LLR_W-1:0] fold_d;
      logic [LANES-1:0][SUM_W-1:0] zero_d;
      logic [LANES-1:0][SUM_W-1:0] one_d;

      assign valid_d = enter || g_level[k-1].valid_q;

      always_comb begin
        if (enter) begin
          last_d = last_i;
          kind_d = kind_i;
          for (int unsigned i = 0; i < LANES; i++) begin
            fold_d[i] = llr_i[i];
            zero_d[i] = SUM_W'(zero_in[i]);
            one_d[i]  = SUM_W'(one_in[i]);
          end
        end else begin
          last_d = g_level[k-1].last_q;
          kind_d = g_level[k-1].kind_q;
          for (int unsigned i = 0; i < LANES; i++) begin
            fold_d[i] = sat8({g_level[k-1].fold_q[i][LLR_W-1], g_level[k-1].fold_q[i]}
                + {g_level[k-1].fold_q[i+LANES][LLR_W-1], g_level[k-1].fold_q[i+LANES]});
            zero_d[i] = SUM_W'(g_level[k-1].zero_q[i]) + SUM_W'(g_level[k-1].zero_q[i+LANES]);
            one_d[i] = SUM_W'(g_level[k-1].one_q[i]) + SUM_W'(g_level[k-1].one_q[i+LANES]);
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (!rst_ni) valid_q <= 1'b0;
        else valid_q <= valid_d;
      end

      always_ff @(posedge clk_i) begin
        last_q <= last_d;
        kind_q <= kind_d;
        fold_q <= fold_d;
        zero_q <= zero_d;
        one_q  <= one_d;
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
  // the first MAX_L of that order are kept with their magnitudes. Every lane
  // starts as a sorted list of one. Each round merges pairs of sorted lists
  // and keeps at most MAX_L of the lowest. The first round is registered
  // alone, because it follows the magnitudes and keys in the entry cycle, and
  // the later rounds in pairs. The last round always ends at a register, so
  // an even round count (P = 16) takes one cycle more than the pairing alone.
  //
  // The first list of a merge holds lower lanes than the second, so a tie of
  // the magnitude keys goes to the first list and the lane bits are left out
  // of the comparison.
  //
  // A merge needs one comparison per pair of entries and no adder. With
  // before[i][j] set when b[j] < a[i], row i is a run of ones followed by
  // zeros and column j a run of zeros followed by ones, so a[i] lands at
  // place k exactly when row i changes from one to zero at k - i, and b[j]
  // when column j changes from zero to one at k - j.
  localparam int unsigned GROUP = (MAX_L < PE_PER_PATH) ? MAX_L : PE_PER_PATH;
  localparam int unsigned ROUNDS = LOG_P;
  localparam int unsigned KEY_W = 1 + MAG_W + LOG_P;

  logic                   spec_in;
  logic [PE_PER_PATH-1:0] spec_hd;
  logic [PE_PER_PATH-1:0] hd_q;
  logic                   odd_q;
  logic [       ROUNDS:0] round_valid;

  assign spec_in = valid_i && ((kind_i == NK_RATE1) || (kind_i == NK_SPC));

  // Hard decisions are held once for the whole search, because no operation
  // enters before the node unit is idle again.
  always_comb begin
    for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
      spec_hd[i] = lanes_i[i] && llr_i[i][LLR_W-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (spec_in) begin
      hd_q  <= spec_hd;
      odd_q <= ^spec_hd;
    end
  end

  // merge rounds
  for (genvar r = 0; r <= ROUNDS; r++) begin : g_round
    localparam int unsigned LISTS = PE_PER_PATH >> r;
    localparam int unsigned SIZE = ((1 << r) < GROUP) ? (1 << r) : GROUP;

    logic                                  valid_q;
    logic [LISTS-1:0][SIZE-1:0][KEY_W-1:0] key_q;

    assign round_valid[r] = valid_q;

    // keys of the input lanes
    if (r == 0) begin : g_lanes
      assign valid_q = spec_in;
      for (genvar i = 0; i < PE_PER_PATH; i++) begin : g_lane
        assign key_q[i][0] = {!lanes_i[i], mag8(llr_i[i]), LOG_P'(i)};
      end
    end else begin : g_merge
      localparam int unsigned HALF = ((1 << (r - 1)) < GROUP) ? (1 << (r - 1)) : GROUP;

      logic [LISTS-1:0][SIZE-1:0][KEY_W-1:0] merged;

      always_comb begin
        for (int unsigned m = 0; m < LISTS; m++) begin
          logic [HALF-1:0][KEY_W-1:0] first;
          logic [HALF-1:0][KEY_W-1:0] second;
          logic [HALF-1:0][ HALF-1:0] lower;
          logic [HALF-1:0][ 2*HALF:0] first_at;
          logic [HALF-1:0][ 2*HALF:0] second_at;
          first  = g_round[r-1].key_q[2*m];
          second = g_round[r-1].key_q[2*m+1];
          for (int unsigned i = 0; i < HALF; i++) begin
            for (int unsigned j = 0; j < HALF; j++) begin
              lower[i][j] = (second[j][KEY_W-1:LOG_P] < first[i][KEY_W-1:LOG_P]);
            end
          end

          // one-hot place of every entry in the merged list
          for (int unsigned i = 0; i < HALF; i++) begin
            logic [HALF+1:0] row;
            logic [  HALF:0] place;
            row         = {1'b0, lower[i], 1'b1};
            place       = row[HALF:0] & ~row[HALF+1:1];
            first_at[i] = (2 * HALF + 1)'(place) << i;
          end
          for (int unsigned j = 0; j < HALF; j++) begin
            logic [HALF+1:0] column;
            logic [  HALF:0] place;
            column[0]      = 1'b0;
            column[HALF+1] = 1'b1;
            for (int unsigned i = 0; i < HALF; i++) column[i+1] = lower[i][j];
            place        = ~column[HALF:0] & column[HALF+1:1];
            second_at[j] = (2 * HALF + 1)'(place) << j;
          end

          for (int unsigned k = 0; k < SIZE; k++) begin
            merged[m][k] = '0;
            for (int unsigned i = 0; i < HALF; i++) begin
              if (first_at[i][k]) merged[m][k] = merged[m][k] | first[i];
              if (second_at[i][k]) merged[m][k] = merged[m][k] | second[i];
            end
          end
        end
      end

      if ((r % 2 == 1) || (r == ROUNDS)) begin : g_reg
        always_ff @(posedge clk_i) begin
          if (!rst_ni) valid_q <= 1'b0;
          else valid_q <= g_round[r-1].valid_q;
        end

        always_ff @(posedge clk_i) begin
          if (g_round[r-1].valid_q) key_q <= merged;
        end
      end else begin : g_wire
        assign valid_q = g_round[r-1].valid_q;
        assign key_q   = merged;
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
  assign spec_hd_o    = hd_q;
  assign spec_odd_o   = odd_q;

  assign busy_o       = (|level_valid) || (|round_valid);
  assign pen_valid_o  = level_valid[LOG_P];
  assign pen_o        = decision ? g_level[LOG_P].one_q[0] : g_level[LOG_P].zero_q[0];
  assign pen_zero_o   = g_level[LOG_P].zero_q[0];
  assign pen_one_o    = g_level[LOG_P].one_q[0];
  assign dec_valid_o  = level_valid[LOG_P] && g_level[LOG_P].last_q;
  assign dec_bit_o    = decision;

endmodule
