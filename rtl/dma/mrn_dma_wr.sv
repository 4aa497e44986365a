// =============================================================================
// mrn_dma_wr.sv
// AXI write issue, data ordering and responses
// =============================================================================

module mrn_dma_wr
  import mrn_pkg::*;
#(
  parameter int unsigned NUM = NUM_WR,
  localparam int unsigned WORD_W = AXI_ADDR_W - unsigned'($clog2(BEAT_BYTES)),
  localparam int unsigned LEN_W  = $clog2(MAX_BURST) + 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // clients
  input  logic [NUM-1:0]        req_valid_i,
  output logic [NUM-1:0]        req_ready_o,
  input  logic [AXI_ADDR_W-1:0] req_addr_i  [NUM],
  input  logic [10:0]           req_beats_i [NUM],

  input  logic [NUM-1:0]        dat_valid_i,
  output logic [NUM-1:0]        dat_ready_o,
  input  logic [AXI_DATA_W-1:0] dat_data_i [NUM],
  input  logic [AXI_STRB_W-1:0] dat_strb_i [NUM],

  output logic [NUM-1:0]        rsp_valid_o,
  output logic [NUM-1:0]        rsp_err_o,

  // AXI write address
  output logic [AXI_ID_W-1:0]   awid_o,
  output logic [AXI_ADDR_W-1:0] awaddr_o,
  output logic [7:0]            awlen_o,
  output logic                  awvalid_o,
  input  logic                  awready_i,

  // AXI write data
  output logic [AXI_DATA_W-1:0] wdata_o,
  output logic [AXI_STRB_W-1:0] wstrb_o,
  output logic                  wlast_o,
  output logic                  wvalid_o,
  input  logic                  wready_i,

  // AXI write response
  input  logic [AXI_ID_W-1:0]   bid_i,
  input  logic [1:0]            bresp_i,
  input  logic                  bvalid_i,
  output logic                  bready_o,

  // failed transactions
  output logic                  err_valid_o,
  output logic [AXI_ADDR_W-1:0] err_addr_o,
  output logic [AXI_ID_W-1:0]   err_id_o,
  input  logic                  err_ready_i
);

  localparam int unsigned CLIENT_W = (NUM > 1) ? $clog2(NUM) : 1;
  localparam int unsigned OUT_W    = $clog2(MAX_WR_OUT + 1);
  localparam int unsigned ORDER_W  = CLIENT_W + LEN_W;
  localparam int unsigned TRACK_W  = AXI_ADDR_W + 1;

  // ===========================================================================
  // Splitters and arbitration
  // ===========================================================================
  logic [NUM-1:0]        burst_valid;
  logic [WORD_W-1:0]     burst_word [NUM];
  logic [LEN_W-1:0]      burst_len  [NUM];
  logic [NUM-1:0]        burst_last;
  logic [NUM-1:0]        burst_take;
  logic [NUM-1:0]        eligible;
  logic [NUM-1:0]        grant;
  logic                  grant_any;

  logic                  aw_load;
  logic                  aw_done;
  logic [OUT_W-1:0]      outstanding_q;
  logic [LEN_W-1:0]      aw_beats_q;

  logic                  b_beat;
  logic [NUM-1:0]        track_pop;
  logic [NUM-1:0]        track_ready;
  logic [NUM-1:0]        track_valid;
  logic [TRACK_W-1:0]    track_head [NUM];

  assign aw_load = !awvalid_o || awready_i;
  assign aw_done = awvalid_o && awready_i;
  assign b_beat  = bvalid_i && bready_o;

  for (genvar c = 0; c < NUM; c++) begin : g_client
    logic [OUT_W-1:0] track_count;

    mrn_dma_split #(
      .BEATS_W (11)
    ) u_split (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (req_valid_i[c]),
      .req_ready_o   (req_ready_o[c]),
      .req_word_i    (req_addr_i[c][AXI_ADDR_W-1:4]),
      .req_beats_i   (req_beats_i[c]),
      .burst_valid_o (burst_valid[c]),
      .burst_word_o  (burst_word[c]),
      .burst_len_o   (burst_len[c]),
      .burst_last_o  (burst_last[c]),
      .burst_take_i  (burst_take[c])
    );

    // A burst is issued once its first beat is offered, so an idle client
    // does not hold the W channel for the others.
    assign eligible[c]   = burst_valid[c] && dat_valid_i[c];
    assign burst_take[c] = grant[c] && aw_load && (outstanding_q < OUT_W'(MAX_WR_OUT));

    // address and request end of each burst awaiting B
    assign track_pop[c] = b_beat && (bid_i == AXI_ID_W'(unsigned'(c)));

    // The request-end flag steers rsp_valid_o and rsp_err_o, so it sits in
    // the bit that reset clears.
    mrn_fifo #(
      .WIDTH   (TRACK_W),
      .DEPTH   (MAX_WR_OUT),
      .RESET_W (1)
    ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .in_valid_i  (burst_take[c]),
      .in_ready_o  (track_ready[c]),
      .in_data_i   ({burst_word[c], 4'h0, burst_last[c]}),
      .out_valid_o (track_valid[c]),
      .out_ready_i (track_pop[c]),
      .out_data_o  (track_head[c]),
      .count_o     (track_count)
    );

    logic unused_count;
    assign unused_count = ^track_count;
  end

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

  // AW register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awvalid_o  <= 1'b0;
      awid_o     <= '0;
      awaddr_o   <= '0;
      awlen_o    <= '0;
      aw_beats_q <= '0;
    end else if (aw_load) begin
      awvalid_o <= |burst_take;
      for (int unsigned c = 0; c < NUM; c++) begin
        if (burst_take[c]) begin
          awid_o     <= AXI_ID_W'(c);
          awaddr_o   <= {burst_word[c], 4'h0};
          awlen_o    <= 8'(burst_len[c] - 1'b1);
          aw_beats_q <= burst_len[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUT_W'(|burst_take) - OUT_W'(b_beat);
    end
  end

  // ===========================================================================
  // W channel in AW order
  // ===========================================================================
  // Data of a burst follows its AW handshake, so the order queue never holds
  // more than the outstanding bursts.
  logic                  order_valid;
  logic                  order_ready;
  logic [OUT_W-1:0]      order_count;
  logic                  order_pop;
  logic [CLIENT_W-1:0]   order_client;
  logic [LEN_W-1:0]      order_len;
  logic [LEN_W-1:0]      beat_q;
  logic                  w_load;
  logic                  w_take;
  logic                  w_final;

  mrn_fifo #(
    .WIDTH   (ORDER_W),
    .DEPTH   (MAX_WR_OUT),
    .RESET_W (ORDER_W)
  ) u_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .in_valid_i  (aw_done),
    .in_ready_o  (order_ready),
    .in_data_i   ({CLIENT_W'(awid_o), aw_beats_q}),
    .out_valid_o (order_valid),
    .out_ready_i (order_pop),
    .out_data_o  ({order_client, order_len}),
    .count_o     (order_count)
  );

  // one-hot select of the client at the queue head
  logic [NUM-1:0]        order_hot;
  logic                  head_valid;
  logic [AXI_DATA_W-1:0] head_data;
  logic [AXI_STRB_W-1:0] head_strb;

  always_comb begin
    head_data = '0;
    head_strb = '0;
    for (int unsigned c = 0; c < NUM; c++) begin
      order_hot[c] = order_valid && (order_client == CLIENT_W'(c));
      if (order_hot[c]) begin
        head_data = head_data | dat_data_i[c];
        head_strb = head_strb | dat_strb_i[c];
      end
    end
  end

  assign head_valid  = (order_hot & dat_valid_i) != '0;
  assign w_load      = !wvalid_o || wready_i;
  assign w_take      = w_load && head_valid;
  assign w_final     = (beat_q == order_len - 1'b1);
  assign order_pop   = w_take && w_final;
  assign dat_ready_o = w_load ? order_hot : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (w_take) begin
      beat_q <= w_final ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wvalid_o <= 1'b0;
      wlast_o  <= 1'b0;
    end else if (w_load) begin
      wvalid_o <= w_take;
      wlast_o  <= w_take && w_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take) begin
      wdata_o <= head_data;
      wstrb_o <= head_strb;
    end
  end

  // ===========================================================================
  // Responses per client request
  // ===========================================================================
  logic [NUM-1:0]        acc_err_q;
  logic                  b_err;
  logic                  b_last;
  logic [AXI_ADDR_W-1:0] b_addr;
  logic                  err_pend_q;
  logic [AXI_ADDR_W-1:0] err_addr_q;
  logic [AXI_ID_W-1:0]   err_id_q;

  assign b_err = bresp_i[1];

  always_comb begin
    b_last = 1'b0;
    b_addr = '0;
    for (int unsigned c = 0; c < NUM; c++) begin
      if (track_pop[c]) begin
        b_last = track_head[c][0];
        b_addr = track_head[c][TRACK_W-1:1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_err_q   <= '0;
      rsp_valid_o <= '0;
      rsp_err_o   <= '0;
    end else begin
      rsp_valid_o <= '0;
      for (int unsigned c = 0; c < NUM; c++) begin
        if (track_pop[c]) begin
          if (b_last) begin
            rsp_valid_o[c] <= 1'b1;
            rsp_err_o[c]   <= acc_err_q[c] || b_err;
            acc_err_q[c]   <= 1'b0;
          end else begin
            acc_err_q[c] <= acc_err_q[c] || b_err;
          end
        end
      end
    end
  end

  // BREADY only drops while an error report is waiting
  assign bready_o = !err_pend_q || err_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_pend_q <= 1'b0;
      err_addr_q <= '0;
      err_id_q   <= '0;
    end else if (!err_pend_q || err_ready_i) begin
      err_pend_q <= b_beat && b_err;
      if (b_beat && b_err) begin
        err_addr_q <= b_addr;
        err_id_q   <= bid_i;
      end
    end
  end

  assign err_valid_o = err_pend_q;
  assign err_addr_o  = err_addr_q;
  assign err_id_o    = err_id_q;

  logic unused;
  assign unused = ^{grant_any, bresp_i[0], track_ready, track_valid, order_ready, order_count};

endmodule
