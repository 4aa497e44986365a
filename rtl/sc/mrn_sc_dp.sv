// =============================================================================
// mrn_sc_dp.sv
// LLR memories and min-sum processing elements of every path
// =============================================================================

module mrn_sc_dp
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // operation taken this cycle
    input logic               fire_i,
    input dop_e               kind_i,
    input logic [STAGE_W-1:0] stage_i,
    input logic [CHUNK_W-1:0] chunk_i,
    input logic               last_i,
    input nk_e                node_kind_i,
    input logic [  MAX_L-1:0] active_i,
    input logic [ NLOG_W-1:0] n_log_i,

    // channel LLRs of the running buffer
    output logic                                 ch_re_o,
    output logic [1:0][         CH_BANK_A_W-1:0] ch_addr_o,
    input  logic [1:0][PE_PER_PATH*LLR_CH_W-1:0] ch_data_i,

    mrn_dec_llr_if.sc lane,
    mrn_dec_bit_if.sc bits,

    output logic idle_o
);

  localparam int unsigned WORD_W = PE_PER_PATH * LLR_W;

  typedef logic [PE_PER_PATH-1:0][LLR_W-1:0] word_t;

  // ===========================================================================
  // Lane helpers
  // ===========================================================================
  function automatic word_t widen(logic [PE_PER_PATH*LLR_CH_W-1:0] group);
    word_t result;
    for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
      result[i] = LLR_W'($signed(group[LLR_CH_W*i+:LLR_CH_W]));
    end
    return result;
  endfunction

  // ===========================================================================
  // Read addresses, cycle of the handshake
  // ===========================================================================
  logic                   is_fg;
  logic                   is_node;
  logic                   is_root;
  logic [BANK_ADDR_W-1:0] rd_addr_a;
  logic [BANK_ADDR_W-1:0] rd_addr_b;
  logic [      CHUNK_W:0] ch_group_a;
  logic [      CHUNK_W:0] ch_group_b;
  logic                   ch_swap;

  assign is_fg   = (kind_i == DOP_F) || (kind_i == DOP_G);
  assign is_node = (kind_i == DOP_NODE);
  assign is_root = (is_fg || is_node) && (stage_i == STAGE_W'(n_log_i));

  always_comb begin
    rd_addr_a = '0;
    rd_addr_b = '0;
    if (is_fg && (stage_i > STAGE_W'(LOG_P))) begin
      rd_addr_a = BANK_ADDR_W'((1 << (int'(stage_i) - 1 - LOG_P)) + chunk_i);
      rd_addr_b = rd_addr_a;
    end else if (is_node && (stage_i > STAGE_W'(LOG_P))) begin
      rd_addr_a = BANK_ADDR_W'((1 << (int'(stage_i) - 1 - LOG_P)) + chunk_i);
      rd_addr_b = BANK_ADDR_W'(chunk_i);
    end
  end

  // The two halves of the root sit in banks of opposite group parity. A node
  // at the root reads group chunk, which is the first of the two.
  always_comb begin
    ch_group_a = '0;
    ch_group_b = '0;
    if (stage_i > STAGE_W'(LOG_P)) begin
      ch_group_a = (CHUNK_W + 1)'(chunk_i);
      ch_group_b = (CHUNK_W + 1)'((1 << (int'(stage_i) - 1 - LOG_P)) + chunk_i);
    end
  end

  assign ch_swap      = ^ch_group_a;
  assign ch_re_o      = fire_i && is_root;
  assign ch_addr_o[0] = CH_BANK_A_W'((ch_swap ? ch_group_b : ch_group_a) >> 1);
  assign ch_addr_o[1] = CH_BANK_A_W'((ch_swap ? ch_group_a : ch_group_b) >> 1);

  // ===========================================================================
  // Operand selection, cycle of the handshake
  // ===========================================================================
  // The bank, pointer and lane selects of S1 are decoded here and registered
  // in copies, one per path and group of lanes, because a single register of
  // the stage would steer every lane of every path. The copies load the same
  // value and are kept apart in synthesis.
  localparam int unsigned GROUP_LANES = 8;
  localparam int unsigned GROUPS = PE_PER_PATH / GROUP_LANES;

  // operand selects of one path and group of lanes
  typedef struct packed {
    logic             channel;
    logic             node;
    logic             a_word;
    logic [LOG_P-1:0] a_down;
    logic             b_word;
    logic [LOG_P-1:0] b_down;
  } pick_t;

  // channel word selects of one group of lanes
  typedef struct packed {
    logic             a_second;
    logic             b_first;
    logic             b_second;
    logic [LOG_P-1:0] b_down;
  } ch_pick_t;

  logic                                  deep;
  logic     [    STAGE_W-1:0]            half_log;
  logic                                  node_in_b;
  pick_t                                 pick;
  logic     [PE_PER_PATH-1:0]            node_b_lanes;
  ch_pick_t                              ch_pick;
  logic     [      MAX_L-1:0][MAX_L-1:0] bank_pick;

  assign deep      = (stage_i > STAGE_W'(LOG_P));
  assign half_log  = stage_i - 1'b1;
  assign node_in_b = deep && (chunk_i >= CHUNK_W'(1 << (int'(stage_i) - 1 - LOG_P)));

  // Lanes outside a node are masked by the node unit, so a leaf takes the
  // whole word of bank A.
  always_comb begin
    pick = '0;
    if (is_root) begin
      pick.channel = 1'b1;
    end else if (is_node) begin
      pick.node = 1'b1;
      if (deep || (stage_i == '0)) begin
        pick.a_word = 1'b1;
      end else begin
        for (int unsigned k = 0; k < LOG_P; k++) pick.a_down[k] = (half_log == STAGE_W'(k));
      end
    end else if (deep) begin
      pick.a_word = 1'b1;
      pick.b_word = 1'b1;
    end else begin
      for (int unsigned k = 0; k < LOG_P; k++) begin
        pick.a_down[k] = (half_log == STAGE_W'(k));
        pick.b_down[k] = (half_log == STAGE_W'(k));
      end
    end
  end

  // lanes that a node below the root takes from bank B
  always_comb begin
    for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
      node_b_lanes[i] = deep ? node_in_b : ((i >= (1 << half_log)) && (i < (1 << stage_i)));
    end
  end

  // The root's halves come in bank order, swapped when the first group is odd.
  always_comb begin
    ch_pick          = '0;
    ch_pick.a_second = deep && ch_swap;
    ch_pick.b_first  = deep && ch_swap;
    ch_pick.b_second = deep && !ch_swap;
    for (int unsigned k = 0; k < LOG_P; k++) ch_pick.b_down[k] = !deep && (half_log == STAGE_W'(k));
  end

  // bank named by each path's pointer for the stage
  always_comb begin
    for (int unsigned l = 0; l < MAX_L; l++) begin
      logic [SLOT_W-1:0] ptr;
      ptr = lane.llr_ptr[l][NUM_STAGES-1];
      for (int unsigned s = 0; s < NUM_STAGES; s++) begin
        if (stage_i == STAGE_W'(s)) ptr = lane.llr_ptr[l][s];
      end
      for (int unsigned p = 0; p < MAX_L; p++) bank_pick[l][p] = (ptr == SLOT_W'(p));
    end
  end

  (* keep *) logic [MAX_L-1:0][GROUPS-1:0][MAX_L-1:0] bank_q;
  (* keep *) pick_t [MAX_L-1:0][GROUPS-1:0] pick_q;
  (* keep *) logic [MAX_L-1:0][PE_PER_PATH-1:0] node_b_lanes_q;
  (* keep *) ch_pick_t [GROUPS-1:0] ch_pick_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < MAX_L; l++) begin
      for (int unsigned g = 0; g < GROUPS; g++) begin
        bank_q[l][g] <= bank_pick[l];
        pick_q[l][g] <= pick;
      end
      node_b_lanes_q[l] <= node_b_lanes;
    end
    for (int unsigned g = 0; g < GROUPS; g++) ch_pick_q[g] <= ch_pick;
  end

  // ===========================================================================
  // Pipeline control
  // ===========================================================================
  logic                   s1_valid_q;
  logic                   s2_valid_q;
  dop_e                   s1_kind_q;
  dop_e                   s2_kind_q;
  logic [    STAGE_W-1:0] s1_stage_q;
  logic [    STAGE_W-1:0] s2_stage_q;
  logic [    CHUNK_W-1:0] s1_chunk_q;
  logic                   s1_last_q;
  logic                   s2_last_q;
  nk_e                    s1_nk_q;
  nk_e                    s2_nk_q;
  logic [      MAX_L-1:0] active_q;
  logic [PE_PER_PATH-1:0] s2_lanes_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= fire_i && (is_fg || is_node);
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_kind_q  <= kind_i;
    s1_stage_q <= stage_i;
    s1_chunk_q <= chunk_i;
    s1_last_q  <= last_i;
    s1_nk_q    <= node_kind_i;
    s2_kind_q  <= s1_kind_q;
    s2_stage_q <= s1_stage_q;
    s2_last_q  <= s1_last_q;
    for (int unsigned i = 0; i < PE_PER_PATH; i++) s2_lanes_q[i] <= (i < (1 << s1_stage_q));
    s2_nk_q <= s1_nk_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else if (fire_i && (kind_i == DOP_START)) begin
      active_q <= active_i;
    end
  end

  // ===========================================================================
  // Write placement and PE selects, S1
  // ===========================================================================
  // The placement of an F or G result and the PE and shifter selects are
  // decoded a cycle ahead and registered in copies per path, or per path and
  // group of lanes, for the same reason as the operand selects.

  // write placement of one path
  typedef struct packed {
    logic                   a_en;
    logic                   b_en;
    logic [BANK_ADDR_W-1:0] a_addr;
    logic [BANK_ADDR_W-1:0] b_addr;
  } put_t;

  // shifter selects of one path and group of lanes
  typedef struct packed {
    logic             whole;
    logic [LOG_P-1:0] up;
  } up_pick_t;

  logic     [    STAGE_W-1:0] child;
  put_t                       put;
  logic     [PE_PER_PATH-1:0] put_lanes;
  up_pick_t                   up_pick;

  assign child = s1_stage_q - 1'b1;

  // write placement of an F or G result into the child stage
  always_comb begin
    put       = '0;
    put_lanes = '0;
    if (s1_valid_q && ((s1_kind_q == DOP_F) || (s1_kind_q == DOP_G))) begin
      if (child == '0) begin
        put.a_en     = 1'b1;
        put_lanes[0] = 1'b1;
      end else if (child > STAGE_W'(LOG_P)) begin
        put_lanes = '1;
        if (s1_chunk_q >= CHUNK_W'(1 << (int'(child) - 1 - LOG_P))) begin
          put.b_en   = 1'b1;
          put.b_addr = BANK_ADDR_W'(s1_chunk_q);
        end else begin
          put.a_en   = 1'b1;
          put.a_addr = BANK_ADDR_W'((1 << (int'(child) - 1 - LOG_P)) + s1_chunk_q);
        end
      end else begin
        put.a_en = 1'b1;
        put.b_en = 1'b1;
        for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
          put_lanes[i] = (i >= (1 << (child - 1'b1))) && (i < (1 << child));
        end
      end
    end
  end

  // A child stage smaller than a word is moved up to its place in bank A.
  always_comb begin
    for (int unsigned k = 0; k < LOG_P; k++) up_pick.up[k] = (s1_stage_q == STAGE_W'(k + 2));
    up_pick.whole = (up_pick.up == '0);
  end

  (* keep *) put_t [MAX_L-1:0] put_q;
  (* keep *) logic [MAX_L-1:0][PE_PER_PATH-1:0] put_lanes_q;
  (* keep *) logic [MAX_L-1:0][GROUPS-1:0] pe_f_q;
  (* keep *) up_pick_t [MAX_L-1:0][GROUPS-1:0] up_pick_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < MAX_L; l++) begin
      put_q[l]       <= put;
      put_lanes_q[l] <= put_lanes;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        pe_f_q[l][g]    <= (s1_kind_q == DOP_F);
        up_pick_q[l][g] <= up_pick;
      end
    end
  end

  // ===========================================================================
  // Half-banks of every path
  // ===========================================================================
  // Stage s keeps element i below 2^(s-1) at bank A index 2^(s-1)+i and the
  // element 2^(s-1)+i at the same index of bank B. Stage 0 is bank A index 0.
  word_t [MAX_L-1:0] bank_a_rdata;
  word_t [MAX_L-1:0] bank_b_rdata;
  word_t [MAX_L-1:0] pe_out;

  for (genvar l = 0; l < MAX_L; l++) begin : g_bank
    word_t wdata_a;
    word_t wdata_b;
    word_t wmask;

    always_comb begin
      for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
        up_pick_t sel;
        sel        = up_pick_q[l][i/GROUP_LANES];
        wdata_a[i] = sel.whole ? pe_out[l][i] : '0;
        for (int unsigned k = 0; k < LOG_P; k++) begin
          if (sel.up[k] && (i >= (1 << k))) wdata_a[i] = wdata_a[i] | pe_out[l][i-(1<<k)];
        end
        wmask[i] = put_lanes_q[l][i] ? '1 : '0;
      end
    end

    assign wdata_b = pe_out[l];

    mrn_sc_bank #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_bank_a (
        .clk_i  (clk_i),
        .we_i   (put_q[l].a_en && active_q[l]),
        .waddr_i(put_q[l].a_addr),
        .wdata_i(wdata_a),
        .wmask_i(wmask),
        .re_i   (fire_i && !is_root),
        .raddr_i(rd_addr_a),
        .rdata_o(bank_a_rdata[l])
    );

    mrn_sc_bank #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_bank_b (
        .clk_i  (clk_i),
        .we_i   (put_q[l].b_en && active_q[l]),
        .waddr_i(put_q[l].b_addr),
        .wdata_i(wdata_b),
        .wmask_i(wmask),
        .re_i   (fire_i && !is_root),
        .raddr_i(rd_addr_b),
        .rdata_o(bank_b_rdata[l])
    );
  end

  // ===========================================================================
  // Operand alignment, S1
  // ===========================================================================
  word_t [MAX_L-1:0] s2_a_q;
  word_t [MAX_L-1:0] s2_b_q;
  word_t             ch_first;
  word_t             ch_second;
  word_t             ch_a;
  word_t             ch_b;

  assign ch_first  = widen(ch_data_i[0]);
  assign ch_second = widen(ch_data_i[1]);

  always_comb begin
    for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
      ch_pick_t sel;
      sel = ch_pick_q[i/GROUP_LANES];
      ch_a[i] = sel.a_second ? ch_second[i] : ch_first[i];
      ch_b[i] = '0;
      if (sel.b_first) ch_b[i] = ch_b[i] | ch_first[i];
      if (sel.b_second) ch_b[i] = ch_b[i] | ch_second[i];
      for (int unsigned k = 0; k < LOG_P; k++) begin
        if (sel.b_down[k] && (i + (1 << k) < PE_PER_PATH)) ch_b[i] = ch_b[i] | ch_first[i+(1<<k)];
      end
    end
  end

  for (genvar l = 0; l < MAX_L; l++) begin : g_align
    word_t word_a;
    word_t word_b;
    word_t next_a;
    word_t next_b;

    // bank of the path's pointer, one AND-OR level
    always_comb begin
      for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
        word_a[i] = '0;
        word_b[i] = '0;
        for (int unsigned p = 0; p < MAX_L; p++) begin
          if (bank_q[l][i/GROUP_LANES][p]) begin
            word_a[i] = word_a[i] | bank_a_rdata[p][i];
            word_b[i] = word_b[i] | bank_b_rdata[p][i];
          end
        end
      end
    end

    // A node at the root takes its lanes in channel order, as ch_a holds them.
    always_comb begin
      for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
        pick_t sel;
        sel       = pick_q[l][i/GROUP_LANES];
        next_a[i] = '0;
        next_b[i] = '0;
        if (sel.channel) begin
          next_a[i] = next_a[i] | ch_a[i];
          next_b[i] = next_b[i] | ch_b[i];
        end
        if (sel.a_word) next_a[i] = next_a[i] | word_a[i];
        if (sel.b_word) next_b[i] = next_b[i] | word_b[i];
        for (int unsigned k = 0; k < LOG_P; k++) begin
          if (i + (1 << k) < PE_PER_PATH) begin
            if (sel.a_down[k]) next_a[i] = next_a[i] | word_a[i+(1<<k)];
            if (sel.b_down[k]) next_b[i] = next_b[i] | word_b[i+(1<<k)];
          end
        end
        if (sel.node && node_b_lanes_q[l][i]) next_a[i] = word_b[i];
      end
    end

    always_ff @(posedge clk_i) begin
      s2_a_q[l] <= next_a;
      s2_b_q[l] <= next_b;
    end
  end

  // ===========================================================================
  // Processing elements and node reduction, S2
  // ===========================================================================
  word_t             node_lanes;

  // Paths run in lockstep, so the strobes of path 0 stand for every path.
  // verilator lint_off UNUSEDSIGNAL
  logic  [MAX_L-1:0] node_busy;
  logic  [MAX_L-1:0] pen_valid;
  logic  [MAX_L-1:0] dec_valid;
  logic  [MAX_L-1:0] spec_valid;
  // verilator lint_on UNUSEDSIGNAL

  // The lanes of a node are decoded a cycle early, because the stage would
  // otherwise fan out to every lane of every path ahead of the node unit.
  always_comb begin
    for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
      node_lanes[i] = s2_lanes_q[i] ? '1 : '0;
    end
  end

  for (genvar l = 0; l < MAX_L; l++) begin : g_pe
    logic [PEN_W-1:0] pen;
    logic [PEN_W-1:0] pen_zero;
    logic [PEN_W-1:0] pen_one;

    // Both g results are formed, so that the partial sum, which arrives late
    // from mrn_sel, only selects between them.
    always_comb begin
      for (int unsigned i = 0; i < PE_PER_PATH; i++) begin
        logic [LLR_W-1:0] a;
        logic [LLR_W-1:0] b;
        logic [LLR_W-2:0] mag_a;
        logic [LLR_W-2:0] mag_b;
        logic [LLR_W-2:0] mag_min;
        logic [LLR_W-1:0] f_out;
        logic [LLR_W-1:0] g_sum;
        logic [LLR_W-1:0] g_diff;
        a       = s2_a_q[l][i];
        b       = s2_b_q[l][i];
        mag_a   = mag8(a);
        mag_b   = mag8(b);
        mag_min = (mag_a < mag_b) ? mag_a : mag_b;
        f_out   = (a[LLR_W-1] ^ b[LLR_W-1]) ? -{1'b0, mag_min} : {1'b0, mag_min};
        g_sum   = sat8({b[LLR_W-1], b} + {a[LLR_W-1], a});
        g_diff  = sat8({b[LLR_W-1], b} - {a[LLR_W-1], a});
        if (pe_f_q[l][i/GROUP_LANES]) pe_out[l][i] = f_out;
        else if (bits.psum[l][i]) pe_out[l][i] = g_diff;
        else pe_out[l][i] = g_sum;
      end
    end

    mrn_sc_node u_node (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .valid_i     (s2_valid_q && (s2_kind_q == DOP_NODE)),
        .last_i      (s2_last_q),
        .kind_i      (s2_nk_q),
        .stage_i     (s2_stage_q),
        .lanes_i     (s2_lanes_q),
        .llr_i       (s2_a_q[l] & node_lanes),
        .pc_bit_i    (bits.pc_bit[l]),
        .busy_o      (node_busy[l]),
        .pen_valid_o (pen_valid[l]),
        .pen_o       (pen),
        .pen_zero_o  (pen_zero),
        .pen_one_o   (pen_one),
        .dec_valid_o (dec_valid[l]),
        .dec_bit_o   (bits.dec_bit[l]),
        .spec_valid_o(spec_valid[l]),
        .spec_hd_o   (lane.spec_hd[l]),
        .spec_odd_o  (lane.spec_odd[l]),
        .spec_pos_o  (lane.spec_pos[l]),
        .spec_mag_o  (lane.spec_mag[l])
    );

    assign lane.pen[l]      = active_q[l] ? pen : '0;
    assign lane.pen_zero[l] = active_q[l] ? pen_zero : '0;
    assign lane.pen_one[l]  = active_q[l] ? pen_one : '0;
  end

  assign lane.pen_valid  = pen_valid[0];
  assign bits.dec_valid  = dec_valid[0];
  assign lane.spec_valid = spec_valid[0];
  assign idle_o          = !s1_valid_q && !s2_valid_q && !node_busy[0];

endmodule
