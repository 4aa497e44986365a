// =============================================================================
// mrn_dma_chk.sv
// Protocol and ordering assertions for mrn_dma
// =============================================================================

module mrn_dma_chk
  import mrn_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // read clients
  input  logic [NUM_RD-1:0]     rd_req_valid,
  input  logic [NUM_RD-1:0]     rd_req_ready,
  input  logic [AXI_ADDR_W-1:0] rd_req_addr  [NUM_RD],
  input  logic [15:0]           rd_req_len   [NUM_RD],
  input  logic [NUM_RD-1:0]     rd_dat_valid,
  input  logic [NUM_RD-1:0]     rd_dat_ready,
  input  logic [AXI_DATA_W-1:0] rd_dat_data  [NUM_RD],
  input  logic [4:0]            rd_dat_bytes [NUM_RD],
  input  logic [NUM_RD-1:0]     rd_dat_last,
  input  logic [NUM_RD-1:0]     rd_dat_err,

  // write clients
  input  logic [NUM_WR-1:0]     wr_req_valid,
  input  logic [NUM_WR-1:0]     wr_req_ready,
  input  logic [10:0]           wr_req_beats [NUM_WR],
  input  logic [NUM_WR-1:0]     wr_dat_valid,
  input  logic [NUM_WR-1:0]     wr_dat_ready,
  input  logic [NUM_WR-1:0]     wr_dat_last,
  input  logic [NUM_WR-1:0]     wr_rsp_valid,

  // internal FIFO pushes refused for lack of space
  input  logic [NUM_RD-1:0]     rd_buf_overflow,
  input  logic [NUM_RD-1:0]     rd_addr_overflow,

  // read and write of one word of the rate-recovery buffer RAM
  input  logic                  rd_ram_same_word,

  // AXI port
  input  logic [AXI_ID_W-1:0]   m_axi_awid_o,
  input  logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
  input  logic [7:0]            m_axi_awlen_o,
  input  logic [2:0]            m_axi_awsize_o,
  input  logic [1:0]            m_axi_awburst_o,
  input  logic [3:0]            m_axi_awcache_o,
  input  logic [2:0]            m_axi_awprot_o,
  input  logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  input  logic [AXI_DATA_W-1:0] m_axi_wdata_o,
  input  logic [AXI_STRB_W-1:0] m_axi_wstrb_o,
  input  logic                  m_axi_wlast_o,
  input  logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  input  logic [AXI_ID_W-1:0]   m_axi_bid_i,
  input  logic                  m_axi_bvalid_i,
  input  logic                  m_axi_bready_o,
  input  logic [AXI_ID_W-1:0]   m_axi_arid_o,
  input  logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
  input  logic [7:0]            m_axi_arlen_o,
  input  logic [2:0]            m_axi_arsize_o,
  input  logic [1:0]            m_axi_arburst_o,
  input  logic [3:0]            m_axi_arcache_o,
  input  logic [2:0]            m_axi_arprot_o,
  input  logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  input  logic [AXI_ID_W-1:0]   m_axi_rid_i,
  input  logic                  m_axi_rlast_i,
  input  logic                  m_axi_rvalid_i,
  input  logic                  m_axi_rready_o
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  logic ar_hs;
  logic aw_hs;
  logic w_hs;
  logic r_hs;
  logic b_hs;

  assign ar_hs = m_axi_arvalid_o && m_axi_arready_i;
  assign aw_hs = m_axi_awvalid_o && m_axi_awready_i;
  assign w_hs  = m_axi_wvalid_o && m_axi_wready_i;
  assign r_hs  = m_axi_rvalid_i && m_axi_rready_o;
  assign b_hs  = m_axi_bvalid_i && m_axi_bready_o;

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_quiet_in_reset: assert property (@(posedge clk_i)
    !rst_ni |-> !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o
                && !m_axi_rready_o && !m_axi_bready_o);

  // WLAST is driven only with a beat, so a monitor that samples it outside a
  // handshake reads 0.
  a_wlast_beat: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !m_axi_wvalid_o |-> !m_axi_wlast_o);

  // ===========================================================================
  // Handshake stability
  // ===========================================================================
  a_ar_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o
      && $stable(m_axi_arid_o) && $stable(m_axi_araddr_o) && $stable(m_axi_arlen_o));

  a_aw_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o
      && $stable(m_axi_awid_o) && $stable(m_axi_awaddr_o) && $stable(m_axi_awlen_o));

  a_w_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o
      && $stable(m_axi_wdata_o) && $stable(m_axi_wstrb_o) && $stable(m_axi_wlast_o));

  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_stable
    // The stalled beat is kept in registers, because $stable on an element
    // of an unpacked array port gives false failures in Verilator 5.052.
    logic                  stall_q;
    logic [AXI_DATA_W-1:0] data_q;
    logic [4:0]            bytes_q;
    logic                  last_q;
    logic                  err_q;

    always_ff @(posedge clk_i) begin
      stall_q <= rst_ni && rd_dat_valid[c] && !rd_dat_ready[c];
      data_q  <= rd_dat_data[c];
      bytes_q <= rd_dat_bytes[c];
      last_q  <= rd_dat_last[c];
      err_q   <= rd_dat_err[c];
    end

    a_dat_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
      stall_q |-> rd_dat_valid[c] && rd_dat_data[c] == data_q && rd_dat_bytes[c] == bytes_q
        && rd_dat_last[c] == last_q && rd_dat_err[c] == err_q);

    a_req_len: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid[c] |-> rd_req_len[c] != '0 && rd_req_len[c] <= 16'd8192);
  end

  // ===========================================================================
  // Read credits cover every beat and burst in flight
  // ===========================================================================
  a_buffer_space: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_buf_overflow == '0);

  a_address_space: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_addr_overflow == '0);

  // The two-port macros return unknown data for a word read and written in
  // one cycle.
  a_buffer_ram_ports: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !rd_ram_same_word);

  // ===========================================================================
  // Burst shape
  // ===========================================================================
  a_ar_shape: assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_arvalid_o |-> m_axi_arlen_o < 8'(MAX_BURST) && m_axi_araddr_o[3:0] == '0
      && ({1'b0, m_axi_araddr_o[11:4]} + {1'b0, m_axi_arlen_o}) < 9'd256
      && m_axi_arsize_o == 3'd4 && m_axi_arburst_o == 2'd1
      && m_axi_arcache_o == '0 && m_axi_arprot_o == '0
      && m_axi_arid_o < AXI_ID_W'(NUM_RD));

  a_aw_shape: assert property (@(posedge clk_i) disable iff (!rst_ni)
    m_axi_awvalid_o |-> m_axi_awlen_o < 8'(MAX_BURST) && m_axi_awaddr_o[3:0] == '0
      && ({1'b0, m_axi_awaddr_o[11:4]} + {1'b0, m_axi_awlen_o}) < 9'd256
      && m_axi_awsize_o == 3'd4 && m_axi_awburst_o == 2'd1
      && m_axi_awcache_o == '0 && m_axi_awprot_o == '0
      && m_axi_awid_o < AXI_ID_W'(NUM_WR));

  // ===========================================================================
  // Outstanding transactions per ID and in total
  // ===========================================================================
  int unsigned rd_out_q [IDS];
  int unsigned wr_out_q [IDS];
  int unsigned rd_total;
  int unsigned wr_total;

  always_comb begin
    rd_total = 0;
    wr_total = 0;
    for (int unsigned id = 0; id < IDS; id++) begin
      rd_total += rd_out_q[id];
      wr_total += wr_out_q[id];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        rd_out_q[id] <= 0;
        wr_out_q[id] <= 0;
      end
    end else begin
      for (int unsigned id = 0; id < IDS; id++) begin
        rd_out_q[id] <= rd_out_q[id] + ((ar_hs && m_axi_arid_o == AXI_ID_W'(id)) ? 1 : 0)
                        - ((r_hs && m_axi_rlast_i && m_axi_rid_i == AXI_ID_W'(id)) ? 1 : 0);
        wr_out_q[id] <= wr_out_q[id] + ((aw_hs && m_axi_awid_o == AXI_ID_W'(id)) ? 1 : 0)
                        - ((b_hs && m_axi_bid_i == AXI_ID_W'(id)) ? 1 : 0);
      end
    end
  end

  a_rd_limit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_total <= MAX_RD_OUT);

  a_wr_limit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_total <= MAX_WR_OUT);

  // a further address handshake at the limit
  a_rd_no_issue_at_limit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_total == MAX_RD_OUT && !(r_hs && m_axi_rlast_i) |-> !ar_hs);

  a_wr_no_issue_at_limit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_total == MAX_WR_OUT && !b_hs |-> !aw_hs);

  c_rd_limit: cover property (@(posedge clk_i) disable iff (!rst_ni)
    rd_total == MAX_RD_OUT);

  c_wr_limit: cover property (@(posedge clk_i) disable iff (!rst_ni)
    wr_total == MAX_WR_OUT);

  // Responses only for IDs with a transaction in flight. These check the
  // memory side, so a failure points at the testbench or interconnect.
  a_r_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_hs |-> rd_out_q[m_axi_rid_i] != 0);

  a_b_expected: assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_hs |-> wr_out_q[m_axi_bid_i] != 0);

  // ===========================================================================
  // WLAST on the last beat of each burst, data after its address
  // ===========================================================================
  localparam int unsigned ORDER_DEPTH = 2 * MAX_WR_OUT;

  logic [7:0]  aw_len_q [ORDER_DEPTH];
  int unsigned aw_head_q;
  int unsigned aw_tail_q;
  int unsigned w_beat_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_head_q <= 0;
      aw_tail_q <= 0;
      w_beat_q  <= 0;
    end else begin
      if (aw_hs) begin
        aw_len_q[aw_tail_q % ORDER_DEPTH] <= m_axi_awlen_o;
        aw_tail_q <= aw_tail_q + 1;
      end
      if (w_hs) begin
        if (m_axi_wlast_o) begin
          w_beat_q  <= 0;
          aw_head_q <= aw_head_q + 1;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
    end
  end

  a_w_after_aw: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_hs |-> aw_tail_q != aw_head_q);

  a_wlast: assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_hs && aw_tail_q != aw_head_q
      |-> m_axi_wlast_o == (w_beat_q == 32'(aw_len_q[aw_head_q % ORDER_DEPTH])));

  // ===========================================================================
  // Per-client order and completion
  // ===========================================================================
  // Each read request returns exactly ceil(len / 16) beats, the last one
  // flagged and holding the remainder.
  localparam int unsigned REQ_DEPTH = 64;

  for (genvar c = 0; c < NUM_RD; c++) begin : g_rd_order
    logic [15:0] len_q [REQ_DEPTH];
    int unsigned head_q;
    int unsigned tail_q;
    int unsigned done_q;
    logic [15:0] head_len;
    logic        beat_last;
    logic [4:0]  beat_bytes;

    assign head_len   = len_q[head_q % REQ_DEPTH];
    assign beat_last  = (int'(head_len) - int'(done_q)) <= 32'sd16;
    assign beat_bytes = beat_last ? 5'(head_len - 16'(done_q)) : 5'd16;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        head_q <= 0;
        tail_q <= 0;
        done_q <= 0;
      end else begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          len_q[tail_q % REQ_DEPTH] <= rd_req_len[c];
          tail_q <= tail_q + 1;
        end
        if (rd_dat_valid[c] && rd_dat_ready[c]) begin
          if (rd_dat_last[c]) begin
            head_q <= head_q + 1;
            done_q <= 0;
          end else begin
            done_q <= done_q + 16;
          end
        end
      end
    end

    a_dat_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_dat_valid[c] |-> head_q != tail_q);

    a_dat_shape: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_dat_valid[c] && head_q != tail_q
        |-> rd_dat_last[c] == beat_last && rd_dat_bytes[c] == beat_bytes);
  end

  for (genvar c = 0; c < NUM_WR; c++) begin : g_wr_order
    int unsigned accepted_q;
    int unsigned answered_q;
    int unsigned beat_q;
    logic [10:0] beats_q [REQ_DEPTH];
    int unsigned data_head_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        accepted_q  <= 0;
        answered_q  <= 0;
        beat_q      <= 0;
        data_head_q <= 0;
      end else begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          beats_q[accepted_q % REQ_DEPTH] <= wr_req_beats[c];
          accepted_q <= accepted_q + 1;
        end
        if (wr_rsp_valid[c]) answered_q <= answered_q + 1;
        if (wr_dat_valid[c] && wr_dat_ready[c]) begin
          if (beat_q + 1 == 32'(beats_q[data_head_q % REQ_DEPTH])) begin
            beat_q      <= 0;
            data_head_q <= data_head_q + 1;
          end else begin
            beat_q <= beat_q + 1;
          end
        end
      end
    end

    a_rsp_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid[c] |-> answered_q < accepted_q);

    a_rsp_after_data: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid[c] |-> answered_q < data_head_q);

    a_req_beats: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid[c] |-> wr_req_beats[c] != '0);

    a_data_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_dat_valid[c] && wr_dat_ready[c] |-> data_head_q < accepted_q);

    a_client_last: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_dat_valid[c] && wr_dat_ready[c] && data_head_q < accepted_q
        |-> wr_dat_last[c] == (beat_q + 1 == 32'(beats_q[data_head_q % REQ_DEPTH])));
  end

  // ===========================================================================
  // Descriptor timing
  // ===========================================================================
  // With its dat_ready held high, the descriptor client sees the last beat
  // of an aligned read two cycles after the R beat that ends the request.
  // An abort reads up to four descriptors at once for their tags, and such a
  // read is split into two bursts at a 4 KB page, so the end of the request
  // is found by counting its words rather than from RLAST.
  a_desc_shape: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid[RD_DESC] |-> rd_req_addr[RD_DESC][4:0] == '0 && rd_req_len[RD_DESC][4:0] == '0
                              && rd_req_len[RD_DESC] >= 16'd32 && rd_req_len[RD_DESC] <= 16'd128);

  logic [16:0] desc_words_q [REQ_DEPTH];
  int unsigned desc_head_q;
  int unsigned desc_tail_q;
  int unsigned desc_beat_q;
  logic        desc_r_beat;
  logic        desc_r_end;

  assign desc_r_beat = r_hs && m_axi_rid_i == AXI_ID_W'(RD_DESC);
  assign desc_r_end  = desc_r_beat && desc_head_q != desc_tail_q
                       && 32'(desc_words_q[desc_head_q % REQ_DEPTH]) == desc_beat_q + 1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_head_q <= 0;
      desc_tail_q <= 0;
      desc_beat_q <= 0;
    end else begin
      if (rd_req_valid[RD_DESC] && rd_req_ready[RD_DESC]) begin
        desc_words_q[desc_tail_q % REQ_DEPTH] <=
          ({1'b0, rd_req_len[RD_DESC]} + 17'(rd_req_addr[RD_DESC][3:0]) + 17'd15) >> 4;
        desc_tail_q <= desc_tail_q + 1;
      end
      if (desc_r_end) begin
        desc_head_q <= desc_head_q + 1;
        desc_beat_q <= 0;
      end else if (desc_r_beat) begin
        desc_beat_q <= desc_beat_q + 1;
      end
    end
  end

  // The beat that ends a request closes its last burst.
  a_desc_end_rlast: assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_r_end |-> m_axi_rlast_i);

  a_desc_timing: assert property (@(posedge clk_i) disable iff (!rst_ni)
    desc_r_end && rd_dat_ready[RD_DESC]
      ##1 rd_dat_ready[RD_DESC]
      |=> rd_dat_valid[RD_DESC] && rd_dat_last[RD_DESC]);

endmodule
