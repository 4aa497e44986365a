// =============================================================================
// mrn_cons_node.sv
// Node map built bottom-up one tree level per step
// =============================================================================

module mrn_cons_node
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              load_i,
    input logic              reduce_i,
    input logic              capture_i,
    input logic [ MAX_N-1:0] frozen_i,
    input logic [ MAX_N-1:0] info_i,
    input logic              list_gt1_i,
    input logic [NLOG_W-1:0] n_log_i,

    input  logic [           4:0] word_i,
    output logic [    NLOG_W-1:0] level_o,
    output logic [TBL_DATA_W-1:0] word_data_o,
    output logic [TBL_DATA_W-1:0] root_word_o
);

  localparam int unsigned WIDTH = MAX_N / 2;
  localparam int unsigned SPECIAL_LOG = $clog2(PE_PER_PATH);

  // Per-node flags of the current level, node i of the level at bit i
  logic [     WIDTH-1:0] rate0_q;
  logic [     WIDTH-1:0] rate1_q;
  logic [     WIDTH-1:0] rep_q;
  logic [     WIDTH-1:0] spc_q;
  logic [    NLOG_W-1:0] level_q;
  logic [TBL_DATA_W-1:0] root_q;

  logic                  special_ok;
  logic [    NLOG_W-1:0] nodes_log;

  function automatic node_e node_type(logic rate0, logic rate1, logic rep, logic spc, logic special,
                                      logic list_gt1);
    if (rate0) return NODE_RATE0;
    if (special && rep) return NODE_REP;
    if (special && list_gt1 && rate1) return NODE_RATE1;
    if (special && list_gt1 && spc) return NODE_SPC;
    return NODE_OTHER;
  endfunction

  assign special_ok = (level_q <= NLOG_W'(SPECIAL_LOG));
  assign nodes_log  = n_log_i - level_q;
  assign level_o    = level_q;

  // ---------------------------------------------------------------------------
  // Level flags
  // ---------------------------------------------------------------------------
  // A PC leaf is neither frozen nor information, so every node above it
  // fails all four tests and stays OTHER.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (load_i) begin
      level_q <= NLOG_W'('d1);
    end else if (reduce_i) begin
      level_q <= level_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int i = 0; i < WIDTH; i++) begin
        rate0_q[i] <= frozen_i[2*i] && frozen_i[2*i+1];
        rate1_q[i] <= info_i[2*i] && info_i[2*i+1];
        rep_q[i]   <= frozen_i[2*i] && info_i[2*i+1];
        spc_q[i]   <= frozen_i[2*i] && info_i[2*i+1];
      end
    end else if (reduce_i) begin
      for (int i = 0; i < WIDTH / 2; i++) begin
        rate0_q[i] <= rate0_q[2*i] && rate0_q[2*i+1];
        rate1_q[i] <= rate1_q[2*i] && rate1_q[2*i+1];
        rep_q[i]   <= rate0_q[2*i] && rep_q[2*i+1];
        spc_q[i]   <= spc_q[2*i] && rate1_q[2*i+1];
      end
      rate0_q[WIDTH-1:WIDTH/2] <= '0;
      rate1_q[WIDTH-1:WIDTH/2] <= '0;
      rep_q[WIDTH-1:WIDTH/2]   <= '0;
      spc_q[WIDTH-1:WIDTH/2]   <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Word of sixteen nodes of a wide level
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int k = 0; k < NODES_PER_WORD; k++) begin
      word_data_o[4*k+:4] = node_type(
        rate0_q[NODES_PER_WORD*int'(word_i)+k],
        rate1_q[NODES_PER_WORD*int'(word_i)+k],
        rep_q[NODES_PER_WORD*int'(word_i)+k],
        spc_q[NODES_PER_WORD*int'(word_i)+k],
        special_ok,
        list_gt1_i
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Root word, ids 1 to 15 from the narrow levels
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || load_i) begin
      root_q <= '0;
    end else if (capture_i) begin
      for (int i = 0; i < NODES_PER_WORD / 2; i++) begin
        if (i < (1 << nodes_log)) begin
          root_q[4*((1<<nodes_log)+i)+:4] <=
              node_type(rate0_q[i], rate1_q[i], rep_q[i], spc_q[i], special_ok, list_gt1_i);
        end
      end
    end
  end

  assign root_word_o = root_q;

endmodule
