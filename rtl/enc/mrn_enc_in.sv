// =============================================================================
// mrn_enc_in.sv
// Encoder input stage: fetch, CRC, interleaving, u vector
// =============================================================================

module mrn_enc_in
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [CYCLE_W-1:0] now_i,

    // Job from the input FIFO
    input  logic  job_valid_i,
    output logic  job_ready_o,
    input  job_t  job_i,
    input  code_t code_i,

    mrn_rd_if.client rd,

    // Tables of the current half
    input  logic             tbl_ready_i,
    input  logic [MAX_N-1:0] frozen_i,
    input  logic [MAX_N-1:0] pc_i,
    output logic [      7:0] ilv_index_o  [4],
    input  logic [      7:0] ilv_data_i   [4],
    output logic             tbl_buf_o,
    output logic             tbl_release_o,

    // Handoff to the transform stage
    output logic                out_valid_o,
    input  logic                out_ready_i,
    output job_t                out_job_o,
    output code_t               out_code_o,
    output logic                out_err_o,
    output logic  [CYCLE_W-1:0] out_start_o,
    output logic  [  MAX_N-1:0] out_u_o
);

  localparam int unsigned CRC_W = 24;
  localparam int unsigned PAY_BITS = MAX_N;
  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned LANES = 8;
  localparam int unsigned IL_LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned STEP_W = $clog2(MAX_N / LANES);

  localparam logic [CRC_W-1:0] POLY_24C = 24'hB2B117;
  localparam logic [CRC_W-1:0] POLY_11 = 24'(11'h621) << 13;
  localparam logic [CRC_W-1:0] POLY_6 = 24'(6'h21) << 18;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_RD_REQ,
    ST_RD_DATA,
    ST_CRC,
    ST_CRC_LAST,
    ST_ASSEMBLE,
    ST_WAIT_TBL,
    ST_ILV,
    ST_ILV_LAST,
    ST_UBUILD,
    ST_UBUILD_LAST,
    ST_HANDOFF
  } state_e;

  // CRC24C register after the 24 leading ones of DCI
  function automatic logic [CRC_W-1:0] dci_init();
    logic [CRC_W-1:0] value;
    logic             feedback;
    value = '0;
    for (int i = 0; i < 24; i++) begin
      feedback = value[CRC_W-1] ^ 1'b1;
      value    = value << 1;
      if (feedback) value ^= POLY_24C;
    end
    return value;
  endfunction

  localparam logic [CRC_W-1:0] DCI_INIT = dci_init();

  // Rows of the eight-bit step of a polynomial: bit j of row i is set when
  // bit j of the register, with the byte already added into its top bits,
  // reaches bit i after eight shifts.
  function automatic logic [CRC_W-1:0][CRC_W-1:0] byte_rows(logic [CRC_W-1:0] poly);
    logic [CRC_W-1:0][CRC_W-1:0] rows;
    logic [CRC_W-1:0]            feedback;
    for (int i = 0; i < CRC_W; i++) rows[i] = CRC_W'(1) << i;
    for (int step = 0; step < 8; step++) begin
      feedback = rows[CRC_W-1];
      for (int i = CRC_W - 1; i > 0; i--) rows[i] = rows[i-1] ^ (poly[i] ? feedback : '0);
      rows[0] = poly[0] ? feedback : '0;
    end
    return rows;
  endfunction

  localparam logic [CRC_W-1:0][CRC_W-1:0] ROWS_24C = byte_rows(POLY_24C);
  localparam logic [CRC_W-1:0][CRC_W-1:0] ROWS_11 = byte_rows(POLY_11);
  localparam logic [CRC_W-1:0][CRC_W-1:0] ROWS_6 = byte_rows(POLY_6);

  state_e                state_q;
  job_t                  job_q;
  code_t                 code_q;
  logic                  err_q;
  logic                  buf_q;
  logic   [ CYCLE_W-1:0] start_q;
  logic   [PAY_BITS-1:0] pay_q;
  logic   [PAY_BITS-1:0] c_q;
  logic   [PAY_BITS-1:0] u_q;
  logic   [   CRC_W-1:0] crc_q;
  logic                  crc_run_q;
  logic                  crc_tail_q;
  logic   [         7:0] crc_byte_q;
  logic                  crc_bit_q;
  logic   [  ALEN_W-1:0] index_q;
  logic   [IL_LANES-1:0] gather_q;
  logic   [         7:0] gather_dst_q;
  logic   [         7:0] gather_src_q  [IL_LANES];
  logic   [         3:0] beat_q;
  logic   [         4:0] y_q;
  logic                  build_q;
  logic   [  STEP_W-1:0] build_step_q;
  logic   [   LANES-1:0] frozen_lane_q;
  logic   [   LANES-1:0] pc_lane_q;
  logic   [  LANE_W-1:0] lane_src_q    [   LANES];
  logic   [         3:0] info_count_q;

  logic   [  ALEN_W-1:0] a_len;
  logic   [         4:0] crc_len;
  logic   [   CRC_W-1:0] poly;
  logic                  crc_whole;
  logic   [  ALEN_W-1:0] crc_index_next;
  logic   [         7:0] crc_byte;
  logic   [   CRC_W-1:0] crc_word;
  logic   [   CRC_W-1:0] crc_byte_next;
  logic   [   CRC_W-1:0] crc_bit_next;
  logic   [   CRC_W-1:0] crc_next;
  logic   [   CRC_W-1:0] crc_vec;
  logic   [        31:0] crc_first;
  logic   [PAY_BITS-1:0] crc_placed;
  logic   [PAY_BITS-1:0] c_next;
  logic   [   LANES-1:0] u_lane;
  logic   [         4:0] y_next;
  logic   [         3:0] info_count;
  logic   [   LANES-1:0] frozen_lane;
  logic   [   LANES-1:0] pc_lane;
  logic   [  LANE_W-1:0] lane_src      [   LANES];
  logic   [  NLOG_W-1:0] n_log;
  logic   [  ALEN_W-1:0] u_steps;
  logic                  is_dci;

  assign a_len  = job_q.a_len;
  assign n_log  = code_q.n_log;
  assign is_dci = (job_q.op == OP_ENC_DCI);

  always_comb begin
    case (code_q.crc_kind)
      CRC_6: begin
        crc_len = 5'd6;
        poly    = POLY_6;
      end
      CRC_11: begin
        crc_len = 5'd11;
        poly    = POLY_11;
      end
      default: begin
        crc_len = 5'd24;
        poly    = POLY_24C;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  assign job_ready_o   = (state_q == ST_IDLE);
  assign tbl_buf_o     = buf_q;
  assign tbl_release_o = (state_q == ST_HANDOFF) && out_ready_i && !code_q.bad;
  assign u_steps       = ALEN_W'('d1) << (n_log - NLOG_W'('d3));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      buf_q   <= 1'b0;
      err_q   <= 1'b0;
      index_q <= '0;
      beat_q  <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (job_valid_i) begin
            err_q   <= 1'b0;
            index_q <= '0;
            beat_q  <= '0;
            state_q <= code_i.bad ? ST_HANDOFF : ST_RD_REQ;
          end
        end

        ST_RD_REQ: begin
          if (rd.req_ready) state_q <= ST_RD_DATA;
        end

        ST_RD_DATA: begin
          if (rd.dat_valid) begin
            beat_q <= beat_q + 1'b1;
            if (rd.dat_err) err_q <= 1'b1;
            if (rd.dat_last) state_q <= ST_CRC;
          end
        end

        ST_CRC: begin
          index_q <= crc_index_next;
          if (crc_index_next >= a_len) state_q <= ST_CRC_LAST;
        end

        ST_CRC_LAST: begin
          state_q <= ST_ASSEMBLE;
        end

        ST_ASSEMBLE: begin
          index_q <= '0;
          state_q <= ST_WAIT_TBL;
        end

        ST_WAIT_TBL: begin
          if (tbl_ready_i) state_q <= code_q.in_ilv ? ST_ILV : ST_UBUILD;
        end

        ST_ILV: begin
          index_q <= index_q + ALEN_W'(IL_LANES);
          if (index_q + ALEN_W'(IL_LANES) >= ALEN_W'(code_q.k_len)) begin
            index_q <= '0;
            state_q <= ST_ILV_LAST;
          end
        end

        ST_ILV_LAST: begin
          state_q <= ST_UBUILD;
        end

        ST_UBUILD: begin
          index_q <= index_q + 1'b1;
          if (index_q == u_steps - 1'b1) state_q <= ST_UBUILD_LAST;
        end

        ST_UBUILD_LAST: begin
          state_q <= ST_HANDOFF;
        end

        ST_HANDOFF: begin
          if (out_ready_i) begin
            state_q <= ST_IDLE;
            if (!code_q.bad) buf_q <= !buf_q;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == ST_IDLE) && job_valid_i) begin
      job_q   <= job_i;
      code_q  <= code_i;
      start_q <= now_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Payload read
  // ---------------------------------------------------------------------------
  assign rd.req_valid = (state_q == ST_RD_REQ);
  assign rd.req_addr  = job_q.in_addr;
  assign rd.req_len   = 16'(a_len >> 3) + 16'(a_len[2:0] != 3'd0);
  assign rd.dat_ready = (state_q == ST_RD_DATA);

  always_ff @(posedge clk_i) begin
    if ((state_q == ST_RD_DATA) && rd.dat_valid) begin
      pay_q[BEAT_W*int'(beat_q[2:0])+:BEAT_W] <= rd.dat_data;
    end else if (state_q == ST_ASSEMBLE) begin
      pay_q <= c_next;
    end
  end

  // ---------------------------------------------------------------------------
  // CRC, register left-aligned in 24 bits
  // ---------------------------------------------------------------------------
  // Whole bytes are taken eight bits a cycle and the last A mod 8 bits one a
  // cycle, so that the register's feedback is one constant XOR matrix or one
  // shift, picked by registers.
  assign crc_whole      = (index_q + ALEN_W'('d8) <= a_len);
  assign crc_index_next = index_q + (crc_whole ? ALEN_W'('d8) : ALEN_W'('d1));
  assign crc_byte       = pay_q[8*int'(index_q[9:3])+:8];

  // step, byte and bit registered a cycle ahead of the CRC step
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_run_q <= 1'b0;
    end else begin
      crc_run_q <= (state_q == ST_CRC) && (index_q < a_len);
    end
  end

  always_ff @(posedge clk_i) begin
    crc_tail_q <= !crc_whole;
    crc_byte_q <= crc_byte;
    crc_bit_q  <= crc_byte[index_q[2:0]];
  end

  // byte step, first payload bit into the top bit
  always_comb begin
    crc_word = crc_q;
    for (int b = 0; b < 8; b++) crc_word[CRC_W-1-b] = crc_q[CRC_W-1-b] ^ crc_byte_q[b];
    for (int i = 0; i < CRC_W; i++) begin
      case (code_q.crc_kind)
        CRC_6:   crc_byte_next[i] = ^(crc_word & ROWS_6[i]);
        CRC_11:  crc_byte_next[i] = ^(crc_word & ROWS_11[i]);
        default: crc_byte_next[i] = ^(crc_word & ROWS_24C[i]);
      endcase
    end
  end

  // bit step
  assign crc_bit_next = {crc_q[CRC_W-2:0], 1'b0} ^ ((crc_q[CRC_W-1] ^ crc_bit_q) ? poly : '0);
  assign crc_next     = crc_tail_q ? crc_bit_next : crc_byte_next;

  always_ff @(posedge clk_i) begin
    if ((state_q == ST_IDLE) && job_valid_i) begin
      crc_q <= (job_i.op == OP_ENC_DCI) ? DCI_INIT : '0;
    end else if (crc_run_q) begin
      crc_q <= crc_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Payload with CRC, first CRC bit at position A
  // ---------------------------------------------------------------------------
  // The RNTI masks the last 16 CRC bits, RNTI bit 15 on the first of them.
  always_comb begin
    crc_vec = crc_q;
    if (is_dci) crc_vec = crc_q ^ {8'h00, job_q.rnti};
    crc_first = '0;
    for (int b = 0; b < CRC_W; b++) crc_first[b] = crc_vec[CRC_W-1-b];
  end

  // One shifter places the CRC instead of an index subtraction per bit
  assign crc_placed = PAY_BITS'(crc_first) << a_len;

  always_comb begin
    for (int i = 0; i < PAY_BITS; i++) begin
      if (ALEN_W'(i) < a_len) begin
        c_next[i] = pay_q[i];
      end else if (ALEN_W'(i) < a_len + ALEN_W'(crc_len)) begin
        c_next[i] = crc_placed[i];
      end else begin
        c_next[i] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input interleaving, four bits a cycle, in place of c
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < IL_LANES; l++) begin : g_ilv
    assign ilv_index_o[l] = 8'(index_q) + 8'(l);
  end

  // The table read is registered ahead of the gather, so the last lanes are
  // written in ST_ILV_LAST. ILV gathers from pay_q, which holds c from
  // ST_ASSEMBLE on.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gather_q <= '0;
    end else begin
      for (int l = 0; l < IL_LANES; l++) begin
        gather_q[l] <= (state_q == ST_ILV) && (index_q + ALEN_W'(l) < ALEN_W'(code_q.k_len));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    gather_dst_q <= 8'(index_q);
    gather_src_q <= ilv_data_i;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_ASSEMBLE) begin
      c_q <= c_next;
    end else if (gather_q != '0) begin
      for (int l = 0; l < IL_LANES; l++) begin
        if (gather_q[l]) c_q[int'(gather_dst_q)+l] <= pay_q[10'(gather_src_q[l])];
      end
    end else if (build_q) begin
      c_q <= c_q >> info_count_q;
    end
  end

  // ---------------------------------------------------------------------------
  // u vector, eight positions a cycle with the PC register
  // ---------------------------------------------------------------------------
  // The lanes of a step are read a cycle ahead of the build, with the source
  // in c of each information lane and their count, so the build cycle holds
  // only the PC register chain and the shift of c
  assign frozen_lane = frozen_i[LANES*int'(index_q[STEP_W-1:0])+:LANES];
  assign pc_lane     = pc_i[LANES*int'(index_q[STEP_W-1:0])+:LANES];

  always_comb begin
    logic [3:0] taken;
    taken = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_src[l] = LANE_W'(taken);
      if (!frozen_lane[l] && !pc_lane[l]) taken = taken + 1'b1;
    end
    info_count = taken;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      build_q <= 1'b0;
    end else begin
      build_q <= (state_q == ST_UBUILD);
    end
  end

  always_ff @(posedge clk_i) begin
    build_step_q  <= index_q[STEP_W-1:0];
    frozen_lane_q <= frozen_lane;
    pc_lane_q     <= pc_lane;
    lane_src_q    <= lane_src;
    info_count_q  <= info_count;
  end

  // Build
  always_comb begin
    logic       temp;
    logic [4:0] y;
    y = y_q;
    for (int l = 0; l < LANES; l++) begin
      temp = y[0];
      y    = {temp, y[4:1]};
      if (frozen_lane_q[l]) begin
        u_lane[l] = 1'b0;
      end else if (pc_lane_q[l]) begin
        u_lane[l] = y[0];
      end else begin
        u_lane[l] = c_q[10'(lane_src_q[l])];
        y[0]      = y[0] ^ u_lane[l];
      end
    end
    y_next = y;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_WAIT_TBL) begin
      y_q <= '0;
      u_q <= '0;
    end else if (build_q) begin
      y_q <= y_next;
      u_q[LANES*int'(build_step_q)+:LANES] <= u_lane;
    end
  end

  // ---------------------------------------------------------------------------
  // Handoff
  // ---------------------------------------------------------------------------
  assign out_valid_o = (state_q == ST_HANDOFF);
  assign out_job_o   = job_q;
  assign out_code_o  = code_q;
  assign out_err_o   = err_q;
  assign out_start_o = start_q;
  assign out_u_o     = u_q;

endmodule
