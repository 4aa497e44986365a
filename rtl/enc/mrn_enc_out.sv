// =============================================================================
// mrn_enc_out.sv
// Encoder output stage: rate matching, interleaving, codeword write
// =============================================================================

module mrn_enc_out
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic [CYCLE_W-1:0] now_i,

    input  logic                in_valid_i,
    output logic                in_ready_o,
    input  job_t                in_job_i,
    input  code_t               in_code_i,
    input  logic                in_err_i,
    input  logic  [CYCLE_W-1:0] in_start_i,
    input  logic  [  MAX_N-1:0] in_x_i,

    mrn_wr_if.client wr,
    mrn_rpt_if.src   rpt
);

  localparam int unsigned LANES = 16;
  localparam int unsigned BEAT_W = AXI_DATA_W;
  localparam int unsigned ACC_W = 2 * BEAT_W;
  localparam int unsigned FILL_W = $clog2(ACC_W + 1);
  localparam int unsigned POS_W = ELEN_W + 1;
  localparam int unsigned SIDE_W = 8;
  localparam int unsigned CNT_W = $clog2(LANES + 1);
  localparam int unsigned HALF_W = CYCLE_W / 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_WR_REQ,
    ST_STREAM,
    ST_WAIT_RSP,
    ST_FAILED,
    ST_REPORT
  } state_e;

  // Only a few fields of the job and code are read here
  state_e               state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  job_t                 job_q;
  code_t                code_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 err_q;
  logic   [CYCLE_W-1:0] start_q;
  logic   [CYCLE_W-1:0] cycles_q;
  logic   [CYCLE_W-1:0] cycles_next;
  logic   [  MAX_N-1:0] x_q;

  // Triangle side of the channel interleaver
  logic   [ SIDE_W-1:0] side_low_q;
  logic   [        2:0] side_bit_q;
  logic   [ SIDE_W-1:0] side;
  logic   [ SIDE_W-1:0] side_try;

  // Generator
  logic                 gen_run_q;
  logic                 gen_last;
  logic   [  POS_W-1:0] gen_k_q;
  logic   [ SIDE_W-1:0] gen_col_q;
  logic   [  POS_W-1:0] gen_src_q;
  logic   [ SIDE_W-1:0] side_q;
  logic   [ SIDE_W-1:0] height_q;
  logic   [ SIDE_W-1:0] room_q;
  logic   [ SIDE_W-1:0] col_height_q;
  logic   [  POS_W-1:0] lane_src     [LANES];
  logic   [  CNT_W-1:0] lane_room;
  logic                 col_more;

  // Pipeline
  logic                 advance;
  logic                 p1_valid_q;
  logic   [  POS_W-1:0] p1_src_q     [LANES];
  logic   [  CNT_W-1:0] p1_room_q;
  logic   [  LANES-1:0] p1_ok;
  logic   [  CNT_W-1:0] p1_count;
  logic                 p2_valid_q;
  logic   [        9:0] p2_index_q   [LANES];
  logic   [  CNT_W-1:0] p2_count_q;
  logic                 p3_valid_q;
  logic   [  LANES-1:0] p3_bits_q;
  logic   [  CNT_W-1:0] p3_count_q;

  // Beat assembly
  logic   [  ACC_W-1:0] acc_q;
  logic   [ FILL_W-1:0] fill_q;
  logic   [  POS_W-1:0] appended_q;
  logic   [        6:0] beats_q;
  logic   [        6:0] total_beats;
  logic   [        4:0] last_bytes;
  logic                 all_in;
  logic                 beat_valid;
  logic                 beat_accept;
  logic   [  ACC_W-1:0] acc_shift;
  logic   [ FILL_W-1:0] fill_shift;

  logic   [ NLOG_W-1:0] n_log;
  logic   [  POS_W-1:0] n_full;
  logic   [  POS_W-1:0] offset_q;
  logic   [        2:0] sub_shift;

  assign n_log      = code_q.n_log;
  assign n_full     = POS_W'('d1) << n_log;
  assign sub_shift  = 3'(n_log - NLOG_W'('d5));

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  assign in_ready_o = (state_q == ST_IDLE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      err_q   <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (in_valid_i) begin
            err_q   <= in_err_i;
            state_q <= (in_code_i.bad || in_err_i) ? ST_FAILED : ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (!code_q.ch_ilv || (side_bit_q == 3'd0)) state_q <= ST_WR_REQ;
        end
        ST_WR_REQ: begin
          if (wr.req_ready) state_q <= ST_STREAM;
        end
        ST_STREAM: begin
          if (beat_accept && wr.dat_last) state_q <= ST_WAIT_RSP;
        end
        ST_WAIT_RSP: begin
          if (wr.rsp_valid) begin
            if (wr.rsp_err) err_q <= 1'b1;
            state_q <= ST_REPORT;
          end
        end
        // One cycle in which the count is formed from this job's start, for
        // a job that fails before it is encoded
        ST_FAILED: begin
          state_q <= ST_REPORT;
        end
        ST_REPORT: begin
          if (rpt.ready) state_q <= ST_IDLE;
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == ST_IDLE) && in_valid_i) begin
      job_q   <= in_job_i;
      code_q  <= in_code_i;
      start_q <= in_start_i;
      x_q     <= in_x_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Triangle side T, smallest with T(T+1)/2 >= E, by binary search
  // ---------------------------------------------------------------------------
  assign side_try = side_low_q | (SIDE_W'('d1) << side_bit_q);
  assign side     = side_low_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (state_q == ST_IDLE) begin
      side_low_q <= '0;
      side_bit_q <= 3'd7;
    end else if (state_q == ST_SETUP) begin
      if (17'(side_try) * 17'(side_try + 1'b1) < 17'({code_q.e_len, 1'b0})) side_low_q <= side_try;
      if (side_bit_q != 3'd0) side_bit_q <= side_bit_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Source index generator, sixteen codeword bits a cycle
  // ---------------------------------------------------------------------------
  // The channel interleaver reads the triangle by columns. Sources grow down
  // a column and the empty cells sit at its end, so the usable lanes of a
  // cycle are always a prefix. Lane r reads gen_src + r*height - r(r-1)/2,
  // with height = T - row. The run ends on the last column, because its one
  // cell (source T - 1) is below E whenever T is the smallest side.
  for (genvar r = 0; r < LANES; r++) begin : g_lane
    always_comb begin
      if (code_q.ch_ilv) begin
        lane_src[r] = gen_src_q + POS_W'(r) * POS_W'(height_q) - POS_W'(r * (r - 1) / 2);
      end else begin
        lane_src[r] = gen_k_q + POS_W'(r);
      end
    end
  end

  assign lane_room = (!code_q.ch_ilv || (room_q >= SIDE_W'(LANES))) ? CNT_W'(LANES)
                                                                    : CNT_W'(room_q);
  assign col_more = (room_q > SIDE_W'(LANES)) && (lane_src[LANES-1] < POS_W'(code_q.e_len));
  assign gen_last  = code_q.ch_ilv ? (!col_more && (col_height_q == SIDE_W'('d1)))
                                   : (gen_k_q + POS_W'(LANES) >= POS_W'(code_q.e_len));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_run_q <= 1'b0;
    end else if ((state_q == ST_WR_REQ) && wr.req_ready) begin
      gen_run_q <= 1'b1;
    end else if (advance && gen_run_q && gen_last) begin
      gen_run_q <= 1'b0;
    end
  end

  // The triangle side is final from ST_WR_REQ on, and the run starts there
  always_ff @(posedge clk_i) begin
    if ((state_q == ST_SETUP) || (state_q == ST_WR_REQ)) begin
      gen_k_q      <= '0;
      gen_col_q    <= '0;
      gen_src_q    <= '0;
      side_q       <= side;
      height_q     <= side;
      room_q       <= side;
      col_height_q <= side;
      offset_q     <= (code_q.rm_mode == RM_PUNCT) ? n_full - POS_W'(code_q.e_len) : '0;
    end else if (advance && gen_run_q) begin
      gen_k_q <= gen_k_q + POS_W'(LANES);
      if (col_more) begin
        height_q <= height_q - SIDE_W'(LANES);
        room_q <= room_q - SIDE_W'(LANES);
        gen_src_q <= gen_src_q + POS_W'(height_q) * POS_W'(LANES) - POS_W'(LANES * (LANES - 1) / 2);
      end else begin
        gen_col_q    <= gen_col_q + 1'b1;
        gen_src_q    <= POS_W'(gen_col_q) + 1'b1;
        height_q     <= side_q;
        room_q       <= col_height_q - 1'b1;
        col_height_q <= col_height_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline: source, subblock position, bit
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_q == ST_IDLE)) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else if (advance) begin
      p1_valid_q <= gen_run_q;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
    end
  end

  // Lanes past the column end or at an empty cell are dropped here
  for (genvar r = 0; r < LANES; r++) begin : g_ok
    assign p1_ok[r] = p1_valid_q && (CNT_W'(r) < p1_room_q) && (p1_src_q[r] < POS_W'(code_q.e_len));
  end

  always_comb begin
    p1_count = '0;
    for (int r = 0; r < LANES; r++) p1_count = p1_count + CNT_W'(p1_ok[r]);
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      p1_src_q   <= lane_src;
      p1_room_q  <= lane_room;
      p2_count_q <= p1_count;
      p3_count_q <= p2_count_q;
      for (int r = 0; r < LANES; r++) begin
        logic [POS_W-1:0] position;
        logic [      9:0] sub;
        logic [      4:0] block;
        position = (p1_src_q[r] + offset_q) & (n_full - 1'b1);
        block = 5'(position >> sub_shift);
        sub           = 10'((10'(mrn_tables_pkg::SUB_PAT[block]) << sub_shift) |
                            (10'(position) & ((10'('d1) << sub_shift) - 1'b1)));
        p2_index_q[r] <= sub;
        p3_bits_q[r]  <= (CNT_W'(r) < p2_count_q) ? x_q[p2_index_q[r]] : 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Beat assembly and write
  // ---------------------------------------------------------------------------
  assign total_beats = 7'((code_q.e_len + ELEN_W'(BEAT_W - 1)) >> 7);
  assign last_bytes = 5'(((code_q.e_len + ELEN_W'('d7)) >> 3) - (ELEN_W'(total_beats - 1'b1) << 4));
  assign all_in = (appended_q == POS_W'(code_q.e_len));
  assign beat_valid  = (state_q == ST_STREAM) &&
                       ((fill_q >= FILL_W'(BEAT_W)) || (all_in && (fill_q != '0)));
  assign beat_accept = beat_valid && wr.dat_ready;
  assign advance = (fill_q < FILL_W'(BEAT_W)) || beat_accept;

  assign acc_shift = beat_accept ? (acc_q >> BEAT_W) : acc_q;
  assign fill_shift = beat_accept ? ((fill_q >= FILL_W'(BEAT_W)) ? fill_q - FILL_W'(BEAT_W) : '0)
                                  : fill_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || (state_q == ST_IDLE)) begin
      acc_q      <= '0;
      fill_q     <= '0;
      appended_q <= '0;
      beats_q    <= '0;
    end else begin
      if (beat_accept) beats_q <= beats_q + 1'b1;
      if (advance && p3_valid_q) begin
        acc_q      <= acc_shift | (ACC_W'(p3_bits_q) << fill_shift);
        fill_q     <= fill_shift + FILL_W'(p3_count_q);
        appended_q <= appended_q + POS_W'(p3_count_q);
      end else begin
        acc_q  <= acc_shift;
        fill_q <= fill_shift;
      end
    end
  end

  assign wr.req_valid = (state_q == ST_WR_REQ);
  assign wr.req_addr = job_q.out_addr;
  assign wr.req_beats = 11'(total_beats);
  assign wr.dat_valid = beat_valid;
  assign wr.dat_data = acc_q[BEAT_W-1:0];
  assign wr.dat_last = (beats_q == total_beats - 1'b1);
  assign wr.dat_strb = wr.dat_last ? AXI_STRB_W'((17'('d1) << last_bytes) - 1'b1) : '1;

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------
  assign rpt.valid = (state_q == ST_REPORT);
  assign rpt.job_id = job_q.job_id;
  assign rpt.metric = '0;
  assign rpt.cycles = cycles_q;

  // The count now - start + 1 is built from two halves, with the upper half
  // ready for each of the three carries the lower half can give, so no carry
  // runs across all 32 bits in the cycle. The half sums are registered one
  // cycle ahead, for now + 1, and the carry select follows in the next cycle.
  // The start of a job being taken is used in its own cycle, so the count is
  // right from the cycle after the start is registered.
  logic                 start_load;
  logic [CYCLE_W-1:0]   start_sel;
  logic [CYCLE_W-1:0]   start_n;
  logic [HALF_W+1:0]    count_low_q;
  logic [HALF_W-1:0]    count_high_q [3];

  assign start_load = (state_q == ST_IDLE) && in_valid_i;
  assign start_sel  = start_load ? in_start_i : start_q;
  assign start_n    = ~start_sel;

  always_ff @(posedge clk_i) begin
    count_low_q <= (HALF_W + 2)'(now_i[HALF_W-1:0]) + (HALF_W + 2)'(start_n[HALF_W-1:0])
                   + (HALF_W + 2)'('d3);
    for (int c = 0; c < 3; c++) begin
      count_high_q[c] <= now_i[CYCLE_W-1:HALF_W] + start_n[CYCLE_W-1:HALF_W] + HALF_W'(c);
    end
  end

  always_comb begin
    if (count_low_q[HALF_W+1]) cycles_next = {count_high_q[2], count_low_q[HALF_W-1:0]};
    else if (count_low_q[HALF_W]) cycles_next = {count_high_q[1], count_low_q[HALF_W-1:0]};
    else cycles_next = {count_high_q[0], count_low_q[HALF_W-1:0]};
  end

  // Count frozen on entry to the report so the payload holds under backpressure
  always_ff @(posedge clk_i) begin
    if (state_q != ST_REPORT) cycles_q <= cycles_next;
  end

  always_comb begin
    if (code_q.bad) rpt.status = ST_BAD_DESC;
    else if (err_q) rpt.status = ST_AXI_ERR;
    else rpt.status = ST_OK;
  end

endmodule
