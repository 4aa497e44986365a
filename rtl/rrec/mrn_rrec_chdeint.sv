// =============================================================================
// mrn_rrec_chdeint.sv
// UCI channel de-interleaver with skewed staging banks
// =============================================================================

module mrn_rrec_chdeint
  import mrn_pkg::*;
#(
  localparam int unsigned LANES  = LLR_PER_WORD,
  localparam int unsigned CNT_W  = $clog2(LANES + 1),
  localparam int unsigned LANE_W = $clog2(LANES)
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,

  // job
  input  logic                      start_i,
  input  logic [ELEN_W-1:0]         e_len_i,
  input  logic                      go_i,

  // transmission order, full beats but the last
  input  logic                      in_valid_i,
  output logic                      in_ready_o,
  input  logic [CNT_W-1:0]          in_cnt_i,
  input  logic [LANES*LLR_CH_W-1:0] in_data_i,

  // rate-matching order, one triangle row segment a beat
  output logic                      out_valid_o,
  output logic [CNT_W-1:0]          out_cnt_o,
  output logic [LANES*LLR_CH_W-1:0] out_data_o,
  output logic                      out_last_o,

  output logic                      busy_o
);

  // The triangle side T is at most 128 for E up to 8,192. Cell (i, j) sits in
  // bank (i + j) mod 16 of 16x16 tile (i/16, j/16), so a column segment and a
  // row segment of one tile each touch every bank once.
  localparam int unsigned SIDE_W     = 8;
  localparam int unsigned TILE_W     = 6;
  localparam int unsigned TILE_ROWS  = 8;
  localparam int unsigned TILES      = TILE_ROWS * (TILE_ROWS + 1) / 2;
  localparam int unsigned BANK_USED  = TILES * LANES;
  localparam int unsigned BANK_AW    = $clog2(BANK_USED);

  // Each bank is padded from 576 to 1,024 entries so that it maps to one RAM
  // macro. At 576 entries it would be 3,456 bits of flip-flops, which cost
  // more area than the macro for all 16 banks.
  localparam int unsigned BANK_DEPTH = 1 << BANK_AW;
  localparam int unsigned WIN        = 2 * LANES;
  localparam int unsigned WIN_W      = $clog2(WIN + 1);
  localparam int unsigned TRI_W      = 2 * SIDE_W;

  typedef enum logic [3:0] {
    CH_IDLE,
    CH_SIDE,
    CH_NULLS,
    CH_TAIL,
    CH_REM,
    CH_WRITE,
    CH_WAIT,
    CH_READ
  } ch_state_e;

  function automatic logic [TILE_W-1:0] tile_index(logic [2:0] row, logic [2:0] col);
    logic [TILE_W-1:0] r;
    r = TILE_W'(row);
    return (r << 3) - ((r * (r - 1'b1)) >> 1) + TILE_W'(col);
  endfunction

  function automatic logic [SIDE_W-1:0] min16(logic [SIDE_W-1:0] value);
    return (value > SIDE_W'(LANES)) ? SIDE_W'(LANES) : value;
  endfunction

  // ---------------------------------------------------------------------------
  // Triangle geometry
  // ---------------------------------------------------------------------------
  // T is the smallest side with T(T+1)/2 >= E, found by binary search. The
  // nulls = T(T+1)/2 - E cells close the last rows: h whole rows from the
  // bottom and rem more cells at the end of row T-1-h.
  ch_state_e         state_q;
  logic              side_phase_q;
  logic [3:0]        bit_q;
  logic [SIDE_W-1:0] side_q;
  logic [TRI_W-1:0]  side_tri2_q;
  logic [SIDE_W-1:0] try_q;
  logic [TRI_W-1:0]  try_tri2_q;
  logic [SIDE_W-1:0] nulls_q;
  logic [3:0]        hrows_q;
  logic [SIDE_W-1:0] rem_q;
  logic [ELEN_W-1:0] e_len_q;

  logic              side_fits;
  logic [SIDE_W-1:0] next_try;
  logic [SIDE_W-1:0] side_full;
  logic [TRI_W-1:0]  full_tri2;
  logic [3:0]        h_cand;
  logic [SIDE_W-1:0] h_tri;
  logic [SIDE_W-1:0] h_tri_final;

  // Each step of the side search takes two cycles, the product of the
  // candidate in the first and the compare in the second, because the
  // product and the compare together did not fit in one cycle. The next
  // candidate is formed in the second cycle, so the product starts from a
  // register.
  assign side_fits   = try_tri2_q < (TRI_W'(e_len_q) << 1);
  assign next_try    = (side_fits ? try_q : side_q) | (SIDE_W'(1'b1) << (bit_q - 1'b1));
  assign side_full   = side_q + 1'b1;
  assign full_tri2   = side_tri2_q + (TRI_W'(side_full) << 1);
  assign h_cand      = hrows_q | (4'(1'b1) << bit_q);
  assign h_tri       = (SIDE_W'(h_cand) * (SIDE_W'(h_cand) + 1'b1)) >> 1;
  assign h_tri_final = (SIDE_W'(hrows_q) * (SIDE_W'(hrows_q) + 1'b1)) >> 1;

  // ---------------------------------------------------------------------------
  // Write side: column segments from the input window
  // ---------------------------------------------------------------------------
  logic [LLR_CH_W-1:0] win_q [WIN];
  logic [WIN_W-1:0]    win_cnt_q;
  logic [SIDE_W-1:0]   col_q;
  logic [SIDE_W-1:0]   col_left_q;
  logic [2:0]          col_chunk_q;

  logic [SIDE_W-1:0]   wr_cnt_q;
  logic                wr_fire;
  logic                wr_col_end;
  logic                wr_end;
  logic [SIDE_W-1:0]   next_col;
  logic [SIDE_W-1:0]   next_col_len;
  logic [SIDE_W-1:0]   col_full_q;
  logic [SIDE_W-1:0]   cut_len_q;
  logic [SIDE_W-1:0]   cut_col_q;
  logic [SIDE_W-1:0]   cut_col_init;
  logic                next_past_cut_q;
  logic [SIDE_W-1:0]   next_cut;
  logic [WIN_W-1:0]    consume;
  logic                room_now;
  logic                room_after;
  logic                in_take;

  // The segment length is registered with the column count to keep the
  // window update, the deepest path of the unit, within the cycle.
  assign wr_fire      = (state_q == CH_WRITE) && (SIDE_W'(win_cnt_q) >= wr_cnt_q);
  assign wr_col_end   = (col_left_q <= SIDE_W'(LANES));
  assign wr_end       = wr_fire && wr_col_end && (col_q == side_q - 1'b1);
  assign next_col     = col_q + 1'b1;

  // Column j holds min(T - j, T - h - [j >= h + 1 - rem]) values. Both terms
  // come from registers so that the segment length is ready in one cycle.
  // The compare of the next column with the cut is also registered, because
  // the column count reaches it only through a long buffer chain.
  assign cut_col_init = SIDE_W'(hrows_q) + 1'b1 - (nulls_q - h_tri_final);
  assign next_cut     = cut_len_q - SIDE_W'(next_past_cut_q);
  assign next_col_len = (col_full_q - 1'b1 < next_cut) ? col_full_q - 1'b1 : next_cut;

  // The room after a segment write is compared beside the fire decision, not
  // behind it, because the ready runs on into the DMA's buffer pointers.
  assign consume      = wr_fire ? WIN_W'(wr_cnt_q) : '0;
  assign room_now     = (win_cnt_q <= WIN_W'(LANES));
  assign room_after   = (win_cnt_q - WIN_W'(wr_cnt_q) <= WIN_W'(LANES));
  assign in_ready_o   = (state_q == CH_WRITE) && (wr_fire ? room_after : room_now);
  assign in_take      = in_valid_i && in_ready_o;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      win_cnt_q <= '0;
    end else if (start_i) begin
      win_cnt_q <= '0;
    end else begin
      win_cnt_q <= win_cnt_q - consume + (in_take ? WIN_W'(in_cnt_i) : '0);
    end
  end

  // The beat is placed behind the values held and the window then shifts by
  // the segment written, so the insert does not wait for the segment length.
  // All 16 lanes of the input are placed in every cycle, taken or not,
  // because only lanes below win_cnt_q are ever written to the banks and a
  // lane at or above it is placed again before it falls below. This keeps
  // the handshake and the beat's count off the window update.
  localparam int unsigned EXT = 2 * WIN;

  logic [LLR_CH_W-1:0] win_ext [EXT];
  logic [LLR_CH_W-1:0] win_next [WIN];

  always_comb begin
    for (int unsigned i = 0; i < WIN; i++) win_ext[i] = win_q[i];
    for (int unsigned i = WIN; i < EXT; i++) win_ext[i] = '0;
    for (int unsigned i = 0; i < EXT; i++) begin
      logic [LANE_W-1:0] lane;
      lane = LANE_W'(i - 32'(win_cnt_q));
      if ((i >= 32'(win_cnt_q)) && (i < 32'(win_cnt_q) + LANES)) begin
        win_ext[i] = in_data_i[LLR_CH_W*lane+:LLR_CH_W];
      end
    end
    for (int unsigned i = 0; i < WIN; i++) win_next[i] = win_ext[WIN_W'(i)+consume];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      for (int unsigned i = 0; i < WIN; i++) win_q[i] <= '0;
    end else begin
      for (int unsigned i = 0; i < WIN; i++) win_q[i] <= win_next[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Read side: row segments in rate-matching order
  // ---------------------------------------------------------------------------
  logic [SIDE_W-1:0] row_q;
  logic [SIDE_W-1:0] row_left_q;
  logic [2:0]        row_chunk_q;
  logic [SIDE_W-1:0] last_row;
  logic [CNT_W-1:0]  rd_cnt;
  logic              rd_fire;
  logic              rd_row_end;
  logic              rd_end;
  logic [SIDE_W-1:0] next_row;
  logic [SIDE_W-1:0] next_row_len;

  assign last_row     = side_q - 1'b1 - SIDE_W'(hrows_q);
  assign rd_cnt       = CNT_W'(min16(row_left_q));
  assign rd_fire      = (state_q == CH_READ);
  assign rd_row_end   = (row_left_q <= SIDE_W'(LANES));
  assign rd_end       = rd_fire && rd_row_end && (row_q == last_row);
  assign next_row     = row_q + 1'b1;
  assign next_row_len = (next_row == last_row) ? SIDE_W'(hrows_q) + 1'b1 - rem_q : side_q - next_row;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= CH_IDLE;
    end else begin
      case (state_q)
        CH_IDLE: begin
          if (start_i) state_q <= CH_SIDE;
        end
        CH_SIDE: begin
          if (side_phase_q && (bit_q == 4'd0)) state_q <= CH_NULLS;
        end
        CH_NULLS: state_q <= CH_TAIL;
        CH_TAIL: begin
          if (bit_q == 4'd0) state_q <= CH_REM;
        end
        CH_REM: state_q <= CH_WRITE;
        CH_WRITE: begin
          if (wr_end) state_q <= CH_WAIT;
        end
        CH_WAIT: begin
          if (go_i) state_q <= CH_READ;
        end
        CH_READ: begin
          if (rd_end) state_q <= CH_IDLE;
        end
        default: state_q <= CH_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      side_phase_q <= 1'b0;
    end else begin
      side_phase_q <= (state_q == CH_SIDE) && !side_phase_q;
    end
  end

  // geometry and counters, all set up again by start_i
  always_ff @(posedge clk_i) begin
    case (state_q)
      CH_IDLE: begin
        if (start_i) begin
          e_len_q     <= e_len_i;
          side_q      <= '0;
          side_tri2_q <= '0;
          try_q       <= SIDE_W'(1'b1) << (SIDE_W - 1);
          hrows_q     <= '0;
          bit_q       <= 4'(SIDE_W - 1);
        end
      end
      CH_SIDE: begin
        if (!side_phase_q) begin
          try_tri2_q <= TRI_W'(try_q) * (TRI_W'(try_q) + 1'b1);
        end else begin
          if (side_fits) begin
            side_q      <= try_q;
            side_tri2_q <= try_tri2_q;
          end
          try_q <= next_try;
          bit_q <= bit_q - 1'b1;
        end
      end
      CH_NULLS: begin
        side_q  <= side_full;
        nulls_q <= SIDE_W'((full_tri2 >> 1) - TRI_W'(e_len_q));
        bit_q   <= 4'd3;
      end
      CH_TAIL: begin
        if (h_tri <= nulls_q) hrows_q <= h_cand;
        bit_q <= bit_q - 1'b1;
      end
      CH_REM: begin
        rem_q           <= nulls_q - h_tri_final;
        col_full_q      <= side_q;
        cut_len_q       <= side_q - SIDE_W'(hrows_q);
        cut_col_q       <= cut_col_init;
        next_past_cut_q <= (SIDE_W'(1'b1) >= cut_col_init);
        col_q           <= '0;
        col_chunk_q     <= '0;
        col_left_q      <= side_q - SIDE_W'(hrows_q);
        wr_cnt_q        <= min16(side_q - SIDE_W'(hrows_q));
        row_q           <= '0;
        row_chunk_q     <= '0;
      end
      CH_WRITE: begin
        if (wr_fire) begin
          if (wr_col_end) begin
            col_q           <= next_col;
            next_past_cut_q <= (col_q + SIDE_W'(2) >= cut_col_q);
            col_chunk_q     <= '0;
            col_full_q      <= col_full_q - 1'b1;
            col_left_q      <= next_col_len;
            wr_cnt_q        <= min16(next_col_len);
          end else begin
            col_chunk_q <= col_chunk_q + 1'b1;
            col_left_q  <= col_left_q - SIDE_W'(LANES);
            wr_cnt_q    <= min16(col_left_q - SIDE_W'(LANES));
          end
        end
      end
      CH_WAIT: begin
        row_left_q <= (last_row == '0) ? SIDE_W'(hrows_q) + 1'b1 - rem_q : side_q;
      end
      CH_READ: begin
        if (rd_row_end) begin
          row_q       <= next_row;
          row_chunk_q <= '0;
          row_left_q  <= next_row_len;
        end else begin
          row_chunk_q <= row_chunk_q + 1'b1;
          row_left_q  <= row_left_q - SIDE_W'(LANES);
        end
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Staging banks
  // ---------------------------------------------------------------------------
  logic [LLR_CH_W-1:0] bank_rdata [LANES];
  logic [TILE_W-1:0]   wr_tile;
  logic [TILE_W-1:0]   rd_tile;

  assign wr_tile = tile_index(col_chunk_q, col_q[6:4]);
  assign rd_tile = tile_index(row_q[6:4], row_chunk_q);

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    localparam logic [LANE_W-1:0] BANK = LANE_W'(b);

    logic [LANE_W-1:0]  row_in_tile;
    logic               bank_we;
    logic [BANK_AW-1:0] bank_waddr;
    logic [BANK_AW-1:0] bank_raddr;

    assign row_in_tile = BANK - col_q[LANE_W-1:0];
    assign bank_we     = wr_fire && (SIDE_W'(row_in_tile) < wr_cnt_q);
    assign bank_waddr  = {wr_tile, row_in_tile};
    assign bank_raddr  = {rd_tile, row_q[LANE_W-1:0]};

    mrn_ram_1r1w #(
      .WIDTH (LLR_CH_W),
      .DEPTH (BANK_DEPTH)
    ) u_ram (
      .clk_i   (clk_i),
      .we_i    (bank_we),
      .waddr_i (bank_waddr),
      .wdata_i (win_q[{1'b0, row_in_tile}]),
      .wmask_i ('1),
      .re_i    (rd_fire),
      .raddr_i (bank_raddr),
      .rdata_o (bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Read pipeline
  // ---------------------------------------------------------------------------
  logic               rd1_valid_q;
  logic               rd1_last_q;
  logic [LANE_W-1:0]  rd1_rot_q;
  logic [CNT_W-1:0]   rd1_cnt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd1_valid_q <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      rd1_valid_q <= rd_fire;
      out_valid_o <= rd1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rd1_last_q <= rd_end;
    rd1_rot_q  <= LANE_W'(row_q);
    rd1_cnt_q  <= rd_cnt;
    out_last_o <= rd1_valid_q && rd1_last_q;
    out_cnt_o  <= rd1_cnt_q;
    for (int unsigned q = 0; q < LANES; q++) begin
      out_data_o[LLR_CH_W*q+:LLR_CH_W] <= (CNT_W'(q) < rd1_cnt_q)
                                          ? bank_rdata[rd1_rot_q+LANE_W'(q)] : '0;
    end
  end

  assign busy_o = (state_q != CH_IDLE) || rd1_valid_q || out_valid_o;

endmodule
