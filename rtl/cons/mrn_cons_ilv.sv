// =============================================================================
// mrn_cons_ilv.sv
// Input interleaver pattern for K bits
// =============================================================================

module mrn_cons_ilv #(
    parameter int unsigned LANES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       start_i,
    input  logic [7:0] k_len_i,
    output logic       done_o,

    input  logic [7:0] read_index_i,
    output logic [7:0] read_data_o,
    output logic [7:0] head_o      [2]
);

  localparam int unsigned IL_MAX = 164;
  localparam int unsigned STEPS = (IL_MAX + LANES - 1) / LANES;
  localparam int unsigned STEP_W = $clog2(STEPS + 1);
  localparam int unsigned LANE_W = $clog2(LANES + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_FLUSH,
    ST_DONE
  } state_e;

  state_e              state_q;
  logic   [STEP_W-1:0] step_q;
  logic   [       7:0] count_q;
  logic   [       7:0] pattern_q    [IL_MAX];
  logic   [       7:0] offset;
  logic   [ LANES-1:0] keep;
  logic   [       7:0] value        [ LANES];
  logic   [LANE_W-1:0] prefix       [ LANES];
  logic   [LANE_W-1:0] keep_count;

  // Compaction pipeline register
  logic   [ LANES-1:0] keep_q;
  logic   [       7:0] value_q      [ LANES];
  logic   [LANE_W-1:0] prefix_q     [ LANES];
  logic   [LANE_W-1:0] keep_count_q;

  assign offset = 8'(IL_MAX) - k_len_i;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      step_q  <= '0;
      count_q <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            state_q <= ST_RUN;
            step_q  <= '0;
            count_q <= '0;
          end
        end
        ST_RUN: begin
          step_q  <= step_q + 1'b1;
          count_q <= count_q + 8'(keep_count_q);
          if (step_q == STEP_W'(STEPS - 1)) state_q <= ST_FLUSH;
        end
        ST_FLUSH: begin
          state_q <= ST_DONE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign done_o = (state_q == ST_DONE);

  // ---------------------------------------------------------------------------
  // Compaction, entries below 164 - K are dropped
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int unsigned POS_W = $clog2(IL_MAX + LANES);
    logic [POS_W-1:0] position;
    logic [      7:0] entry;

    assign position = POS_W'(LANES * int'(step_q) + l);
    assign entry    = (position < POS_W'(IL_MAX)) ? mrn_tables_pkg::IN_ILV[position] : '0;
    assign keep[l]  = (state_q == ST_RUN) && (position < POS_W'(IL_MAX)) && (entry >= offset);
    assign value[l] = entry - offset;
  end

  always_comb begin
    keep_count = '0;
    for (int l = 0; l < LANES; l++) begin
      prefix[l]  = keep_count;
      keep_count = keep_count + LANE_W'(keep[l]);
    end
  end

  // Lanes are registered ahead of the write to keep the table read and the
  // prefix count out of the write address path
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      keep_q <= '0;
    end else begin
      keep_q <= keep;
    end
  end

  always_ff @(posedge clk_i) begin
    value_q      <= value;
    prefix_q     <= prefix;
    keep_count_q <= keep_count;
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LANES; l++) begin
      if (keep_q[l]) pattern_q[count_q+8'(prefix_q[l])] <= value_q[l];
    end
  end

  assign read_data_o = (read_index_i < 8'(IL_MAX)) ? pattern_q[read_index_i] : '0;
  assign head_o[0]   = pattern_q[0];
  assign head_o[1]   = pattern_q[1];

endmodule
