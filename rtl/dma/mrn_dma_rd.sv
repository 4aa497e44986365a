// =============================================================================
// mrn_dma_rd.sv
// AXI read issue, per-client buffers and realignment
// =============================================================================

module mrn_dma_rd
  import mrn_pkg::*;
#(
  parameter int unsigned NUM = NUM_RD,
  localparam int unsigned WORD_W = AXI_ADDR_W - unsigned'($clog2(BEAT_BYTES)),
  localparam int unsigned LEN_W  = $clog2(MAX_BURST) + 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // clients
  input  logic [NUM-1:0]        req_valid_i,
  output logic [NUM-1:0]        req_ready_o,
  input  logic [AXI_ADDR_W-1:0] req_addr_i [NUM],
  input  logic [15:0]           req_len_i  [NUM],

  output logic [NUM-1:0]        dat_valid_o,
  input  logic [NUM-1:0]        dat_ready_i,
  output logic [AXI_DATA_W-1:0] dat_data_o  [NUM],
  output logic [4:0]            dat_bytes_o [NUM],
  output logic [NUM-1:0]        dat_last_o,
  output logic [NUM-1:0]        dat_err_o,

  // AXI read address
  output logic [AXI_ID_W-1:0]   arid_o,
  output logic [AXI_ADDR_W-1:0] araddr_o,
  output logic [7:0]            arlen_o,
  output logic                  arvalid_o,
  input  logic                  arready_i,

  // AXI read data
  input  logic [AXI_ID_W-1:0]   rid_i,
  input  logic [AXI_DATA_W-1:0] rdata_i,
  input  logic [1:0]            rresp_i,
  input  logic                  rlast_i,
  input  logic                  rvalid_i,
  output logic                  rready_o,

  // failed transactions
  output logic                  err_valid_o,
  output logic [AXI_ADDR_W-1:0] err_addr_o,
  output logic [AXI_ID_W-1:0]   err_id_o,
  input  logic                  err_ready_i
);

  // ===========================================================================
  // Sizing
  // ===========================================================================
  localparam int unsigned DESC_SLOTS = 4;
  localparam int unsigned FLOP_BITS  = 4096;

  // Data buffer per client in beats. The descriptor client keeps close to four
  // reads of four descriptors in flight, which the abort's tag reads need, in
  // 31 beats that still fit in flip-flops. Rate recovery streams long LLR
  // reads and gets room for a full burst on each of the 12 shared read slots,
  // which covers the memory round trip at one beat a cycle. That buffer is
  // above the flip-flop limit and is placed in SRAM macros.
  function automatic int unsigned buffer_depth(int unsigned client);
    case (client)
      RD_DESC: return 31;
      RD_RREC: return (MAX_RD_OUT - DESC_SLOTS) * MAX_BURST;
      default: return 16;
    endcase
  endfunction

  // Requests accepted ahead of their data. The descriptor client gets no more
  // than its buffer holds, so an accepted descriptor read is never queued
  // behind a full buffer.
  function automatic int unsigned info_depth(int unsigned client);
    return (client == RD_DESC) ? 4 : 8;
  endfunction

  function automatic int unsigned track_depth(int unsigned client);
    return (buffer_depth(client) < MAX_RD_OUT) ? buffer_depth(client) : MAX_RD_OUT;
  endfunction

  function automatic int unsigned largest_buffer();
    int unsigned largest = 0;
    for (int unsigned c = 0; c < NUM; c++) begin
      if (buffer_depth(c) > largest) largest = buffer_depth(c);
    end
    return largest;
  endfunction

  localparam int unsigned BEATS_W    = 11;
  localparam int unsigned CREDIT_W   = $clog2(largest_buffer() + 1);
  localparam int unsigned OUT_W      = $clog2(MAX_RD_OUT + 1);
  localparam int unsigned BUF_W      = AXI_DATA_W + 1;
  localparam int unsigned INFO_W     = 4 + 16 + 2;

  // ===========================================================================
  // Per-client request side
  // ===========================================================================
  logic [NUM-1:0]        split_ready;
  logic [NUM-1:0]        info_ready;
  logic [NUM-1:0]        info_valid;
  logic [NUM-1:0]        info_pop;
  logic [3:0]            info_offset [NUM];
  logic [15:0]           info_len    [NUM];
  logic [NUM-1:0]        info_fits;
  logic [NUM-1:0]        info_final;

  logic [NUM-1:0]        burst_valid;
  logic [WORD_W-1:0]     burst_word [NUM];
  logic [LEN_W-1:0]      burst_len  [NUM];
  logic [NUM-1:0]        burst_take;
  logic [NUM-1:0]        burst_last;

  logic [CREDIT_W-1:0]   credit_q [NUM];
  logic [NUM-1:0]        eligible;
  logic [NUM-1:0]        slot_free;
  logic [OUT_W-1:0]      desc_out_q;
  logic [NUM-1:0]        grant;
  logic                  grant_any;

  logic [NUM-1:0]        buf_push;
  logic [NUM-1:0]        buf_pop;
  logic [NUM-1:0]        buf_ready;
  logic [NUM-1:0]        buf_valid;
  logic [BUF_W-1:0]      buf_out [NUM];

  logic [NUM-1:0]        addr_push;
  logic [NUM-1:0]        addr_pop;
  logic [NUM-1:0]        addr_ready;
  logic [NUM-1:0]        addr_valid;
  logic [AXI_ADDR_W-1:0] addr_head [NUM];

  logic [NUM-1:0]        burst_err_q;

  logic                  ar_load;
  logic [OUT_W-1:0]      outstanding_q;
  logic                  r_beat;
  logic                  r_err;

  assign ar_load = !arvalid_o || arready_i;
  assign r_beat  = rvalid_i && rready_o;
  assign r_err   = rresp_i[1];

  for (genvar c = 0; c < NUM; c++) begin : g_client
    logic [BEATS_W-1:0]                     beats;
    logic                                   req_fits;
    logic                                   req_final;
    logic [$clog2(info_depth(c) + 1)-1:0]   info_count;
    logic [$clog2(track_depth(c) + 1)-1:0]  addr_count;

    // words covering the bytes, at least one
    assign beats = BEATS_W'(({1'b0, req_len_i[c]} + 17'(req_addr_i[c][3:0]) + 17'd15) >> 4);

    assign req_ready_o[c] = split_ready[c] && info_ready[c];

    // length compares of the realigner's first word, queued with the request
    assign req_fits  = ({1'b0, req_len_i[c]} + 17'(req_addr_i[c][3:0])) <= 17'd16;
    assign req_final = (req_len_i[c] <= 16'd16);

    // bursts never longer than the buffer, so every burst can get its credit
    mrn_dma_split #(
      .BEATS_W (BEATS_W),
      .MAX_LEN (track_depth(c))
    ) u_split (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i[c] && info_ready[c]),
      .req_ready_o   (split_ready[c]),
      .req_word_i    (req_addr_i[c][AXI_ADDR_W-1:4]),
      .req_beats_i   (beats),
      .burst_valid_o (burst_valid[c]),
      .burst_word_o  (burst_word[c]),
      .burst_len_o   (burst_len[c]),
      .burst_last_o  (burst_last[c]),
      .burst_take_i  (burst_take[c])
    );

    // request queue for the realigner
    mrn_fifo #(
      .WIDTH   (INFO_W),
      .DEPTH   (info_depth(c)),
      .RESET_W (INFO_W)
    ) u_info (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .in_valid_i  (req_valid_i[c] && split_ready[c]),
      .in_ready_o  (info_ready[c]),
      .in_data_i   ({req_addr_i[c][3:0], req_len_i[c], req_fits, req_final}),
      .out_valid_o (info_valid[c]),
      .out_ready_i (info_pop[c]),
      .out_data_o  ({info_offset[c], info_len[c], info_fits[c], info_final[c]}),
      .count_o     (info_count)
    );

    // Issue only into buffer space already free and below the total of 16
    // reads. The other clients hold at most 12 slots among themselves, so four
    // stay free for descriptor reads. The descriptor client may also take a
    // slot that the others leave free, for the second burst of a tag read
    // split at a 4 KB page.
    if (c == RD_DESC) begin : g_desc_slot
      assign slot_free[c] = (outstanding_q < OUT_W'(MAX_RD_OUT));
    end else begin : g_shared_slot
      assign slot_free[c] = (outstanding_q < OUT_W'(MAX_RD_OUT))
                            && ((outstanding_q - desc_out_q) < OUT_W'(MAX_RD_OUT - DESC_SLOTS));
    end

    assign eligible[c]   = burst_valid[c] && slot_free[c]
                           && (credit_q[c] >= CREDIT_W'(burst_len[c]));
    assign burst_take[c] = grant[c] && ar_load;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        credit_q[c] <= CREDIT_W'(buffer_depth(c));
      end else begin
        credit_q[c] <= credit_q[c] + CREDIT_W'(buf_pop[c])
                     - (burst_take[c] ? CREDIT_W'(burst_len[c]) : '0);
      end
    end

    // address of each burst in flight, for the error log
    assign addr_push[c] = burst_take[c];
    assign addr_pop[c]  = r_beat && rlast_i && (rid_i == AXI_ID_W'(unsigned'(c)));

    mrn_fifo #(
      .WIDTH (AXI_ADDR_W),
      .DEPTH (track_depth(c))
    ) u_addr (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .in_valid_i  (addr_push[c]),
      .in_ready_o  (addr_ready[c]),
      .in_data_i   ({burst_word[c], 4'h0}),
      .out_valid_o (addr_valid[c]),
      .out_ready_i (addr_pop[c]),
      .out_data_o  (addr_head[c]),
      .count_o     (addr_count)
    );

    // read data buffer, space reserved at issue
    assign buf_push[c] = r_beat && (rid_i == AXI_ID_W'(unsigned'(c)));

    if (buffer_depth(c) * BUF_W > FLOP_BITS) begin : g_ram_buffer
      // Data goes to the RAM and the error flags to a flip-flop FIFO beside
      // it, so that the 128-bit word fills four 32-bit macro columns.
      logic data_ready;
      logic data_valid;
      logic flag_ready;
      logic flag_valid;
      logic flag_out;
      logic [$clog2(buffer_depth(c) + 1)-1:0] flag_count;

      mrn_fifo_ram #(
        .WIDTH (AXI_DATA_W),
        .DEPTH (buffer_depth(c))
      ) u_buffer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .in_valid_i  (buf_push[c]),
        .in_ready_o  (data_ready),
        .in_data_i   (rdata_i),
        .out_valid_o (data_valid),
        .out_ready_i (buf_pop[c]),
        .out_data_o  (buf_out[c][AXI_DATA_W:1])
      );

      mrn_fifo #(
        .WIDTH   (1),
        .DEPTH   (buffer_depth(c)),
        .RESET_W (1)
      ) u_flags (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .in_valid_i  (buf_push[c]),
        .in_ready_o  (flag_ready),
        .in_data_i   (r_err),
        .out_valid_o (flag_valid),
        .out_ready_i (buf_pop[c]),
        .out_data_o  (flag_out),
        .count_o     (flag_count)
      );

      // The flag of a word is always written before the word leaves the RAM.
      // The RAM frees a word as it moves to the skid buffer, ahead of the
      // flag FIFO, so the flag FIFO is full first and gives the ready alone.
      assign buf_ready[c]  = flag_ready;
      assign buf_valid[c]  = data_valid;
      assign buf_out[c][0] = flag_out;

      logic unused_flags;
      assign unused_flags = ^{flag_valid, flag_count, data_ready};

    end else begin : g_flop_buffer
      logic [$clog2(buffer_depth(c) + 1)-1:0] buf_count;

      mrn_fifo #(
        .WIDTH   (BUF_W),
        .DEPTH   (buffer_depth(c)),
        .RESET_W (1)
      ) u_buffer (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .in_valid_i  (buf_push[c]),
        .in_ready_o  (buf_ready[c]),
        .in_data_i   ({rdata_i, r_err}),
        .out_valid_o (buf_valid[c]),
        .out_ready_i (buf_pop[c]),
        .out_data_o  (buf_out[c]),
        .count_o     (buf_count)
      );

      logic unused_count;
      assign unused_count = ^buf_count;
    end

    mrn_dma_realign u_realign (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .info_valid_i  (info_valid[c]),
      .info_offset_i (info_offset[c]),
      .info_len_i    (info_len[c]),
      .info_fits_i   (info_fits[c]),
      .info_final_i  (info_final[c]),
      .info_pop_o    (info_pop[c]),
      .in_valid_i    (buf_valid[c]),
      .in_data_i     (buf_out[c][AXI_DATA_W:1]),
      .in_err_i      (buf_out[c][0]),
      .in_pop_o      (buf_pop[c]),
      .dat_valid_o   (dat_valid_o[c]),
      .dat_ready_i   (dat_ready_i[c]),
      .dat_data_o    (dat_data_o[c]),
      .dat_bytes_o   (dat_bytes_o[c]),
      .dat_last_o    (dat_last_o[c]),
      .dat_err_o     (dat_err_o[c])
    );

    logic unused_count;
    assign unused_count = ^{info_count, addr_count};

    // error seen on any beat of the current burst
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        burst_err_q[c] <= 1'b0;
      end else if (buf_push[c]) begin
        burst_err_q[c] <= !rlast_i && (burst_err_q[c] || r_err);
      end
    end
  end

  // ===========================================================================
  // Arbitration and AR register
  // ===========================================================================
  mrn_dma_arb #(
    .NUM (NUM)
  ) u_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (eligible),
    .take_i  (|burst_take),
    .grant_o (grant),
    .any_o   (grant_any)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      arvalid_o <= 1'b0;
      arid_o    <= '0;
      araddr_o  <= '0;
      arlen_o   <= '0;
    end else if (ar_load) begin
      arvalid_o <= |burst_take;
      for (int unsigned c = 0; c < NUM; c++) begin
        if (burst_take[c]) begin
          arid_o   <= AXI_ID_W'(c);
          araddr_o <= {burst_word[c], 4'h0};
          arlen_o  <= 8'(burst_len[c] - 1'b1);
        end
      end
    end
  end

  // transactions issued and not yet finished
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      desc_out_q    <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUT_W'(|burst_take) - OUT_W'(r_beat && rlast_i);
      desc_out_q    <= desc_out_q + OUT_W'(burst_take[RD_DESC]) - OUT_W'(addr_pop[RD_DESC]);
    end
  end

  // ===========================================================================
  // Read data and error report
  // ===========================================================================
  // RREADY only drops while an error report is waiting, so data of a client
  // that holds dat_ready low never blocks the channel.
  logic                  err_pend_q;
  logic [AXI_ADDR_W-1:0] err_addr_q;
  logic [AXI_ID_W-1:0]   err_id_q;
  logic                  err_new;
  logic [AXI_ADDR_W-1:0] err_addr_new;

  assign rready_o = !err_pend_q || err_ready_i;

  always_comb begin
    err_new      = 1'b0;
    err_addr_new = '0;
    for (int unsigned c = 0; c < NUM; c++) begin
      if (buf_push[c] && rlast_i && (burst_err_q[c] || r_err)) begin
        err_new      = 1'b1;
        err_addr_new = addr_head[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_pend_q <= 1'b0;
      err_addr_q <= '0;
      err_id_q   <= '0;
    end else if (!err_pend_q || err_ready_i) begin
      err_pend_q <= err_new;
      if (err_new) begin
        err_addr_q <= err_addr_new;
        err_id_q   <= rid_i;
      end
    end
  end

  assign err_valid_o = err_pend_q;
  assign err_addr_o  = err_addr_q;
  assign err_id_o    = err_id_q;

  logic unused;
  assign unused = ^{grant_any, rresp_i[0], buf_ready, burst_last, addr_ready, addr_valid};

endmodule
