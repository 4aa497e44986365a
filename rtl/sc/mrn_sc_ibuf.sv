// =============================================================================
// mrn_sc_ibuf.sv
// One half of the engine input double buffer
// =============================================================================

module mrn_sc_ibuf
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_eng_pkg::*;
(
    input logic clk_i,

    // table writes
    input logic                       tbl_we_i,
    input tbl_kind_e                  tbl_kind_i,
    input logic      [TBL_ADDR_W-1:0] tbl_addr_i,
    input logic      [TBL_DATA_W-1:0] tbl_data_i,

    // channel LLR writes
    input logic                             llr_we_i,
    input logic [           LLR_ADDR_W-1:0] llr_addr_i,
    input logic [LLR_PER_WORD*LLR_CH_W-1:0] llr_data_i,

    // channel LLR reads, one group per bank
    input  logic                                 ch_re_i,
    input  logic [1:0][         CH_BANK_A_W-1:0] ch_addr_i,
    output logic [1:0][PE_PER_PATH*LLR_CH_W-1:0] ch_data_o,

    // node map, frozen and parity-check flags
    input  logic                  map_re_i,
    input  logic [           5:0] node_addr_i,
    output logic [TBL_DATA_W-1:0] node_data_o,
    input  logic [           3:0] flag_addr_i,
    output logic [TBL_DATA_W-1:0] frozen_o,
    output logic [TBL_DATA_W-1:0] pc_o,

    // DCI syndrome columns and interleaver
    input  logic [CRC_TBL_A_W-1:0] crc_addr_i,
    output logic [      SYN_W-1:0] crc_o,
    output logic [            7:0] ilv_o
);

  localparam int unsigned CH_W = PE_PER_PATH * LLR_CH_W;
  localparam int unsigned WORD_W = LLR_PER_WORD * LLR_CH_W;
  localparam int unsigned SUB_W = (WORDS_PER_G > 1) ? $clog2(WORDS_PER_G) : 1;

  // ===========================================================================
  // Channel LLR banks
  // ===========================================================================
  logic [LLR_ADDR_W-1:0] group;
  logic [     SUB_W-1:0] sub_word;
  logic                  llr_bank;
  logic [      CH_W-1:0] ch_wdata;
  logic [      CH_W-1:0] ch_wmask;

  if (WORDS_PER_G > 1) begin : g_sub
    assign group    = llr_addr_i >> SUB_W;
    assign sub_word = llr_addr_i[SUB_W-1:0];
  end else begin : g_nosub
    assign group    = llr_addr_i;
    assign sub_word = '0;
  end

  assign llr_bank = ^group;
  assign ch_wdata = {WORDS_PER_G{llr_data_i}};
  assign ch_wmask = CH_W'({WORD_W{1'b1}}) << (WORD_W * sub_word);

  for (genvar b = 0; b < 2; b++) begin : g_ch_bank
    logic [CH_BANK_A_W-1:0] waddr;

    assign waddr = CH_BANK_A_W'(group >> 1);

    mrn_sc_bank #(
        .WIDTH(CH_W),
        .DEPTH(CH_BANK_D)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (llr_we_i && (llr_bank == 1'(b))),
        .waddr_i(waddr),
        .wdata_i(ch_wdata),
        .wmask_i(ch_wmask),
        .re_i   (ch_re_i),
        .raddr_i(ch_addr_i[b]),
        .rdata_o(ch_data_o[b])
    );
  end

  // ===========================================================================
  // Node map and leaf flags
  // ===========================================================================
  // Node words at 64 and above describe leaves, which are never special.
  mrn_sc_bank #(
      .WIDTH(TBL_DATA_W),
      .DEPTH(64)
  ) u_node (
      .clk_i  (clk_i),
      .we_i   (tbl_we_i && (tbl_kind_i == TBL_NODE) && (tbl_addr_i < 11'd64)),
      .waddr_i(tbl_addr_i[5:0]),
      .wdata_i(tbl_data_i),
      .wmask_i('1),
      .re_i   (map_re_i),
      .raddr_i(node_addr_i),
      .rdata_o(node_data_o)
  );

  mrn_sc_bank #(
      .WIDTH(TBL_DATA_W),
      .DEPTH(16)
  ) u_frozen (
      .clk_i  (clk_i),
      .we_i   (tbl_we_i && (tbl_kind_i == TBL_FROZEN) && (tbl_addr_i < 11'd16)),
      .waddr_i(tbl_addr_i[3:0]),
      .wdata_i(tbl_data_i),
      .wmask_i('1),
      .re_i   (map_re_i),
      .raddr_i(flag_addr_i),
      .rdata_o(frozen_o)
  );

  mrn_sc_bank #(
      .WIDTH(TBL_DATA_W),
      .DEPTH(16)
  ) u_pc (
      .clk_i  (clk_i),
      .we_i   (tbl_we_i && (tbl_kind_i == TBL_PC) && (tbl_addr_i < 11'd16)),
      .waddr_i(tbl_addr_i[3:0]),
      .wdata_i(tbl_data_i),
      .wmask_i('1),
      .re_i   (map_re_i),
      .raddr_i(flag_addr_i),
      .rdata_o(pc_o)
  );

  // ===========================================================================
  // DCI tables
  // ===========================================================================
  // The 168 entries sit in segments of 128, 32 and 8 words, so that every
  // segment is addressed by exactly its own address width.
  localparam int unsigned SEGMENTS = 3;
  localparam int unsigned SEG_BASE[SEGMENTS] = '{0, 128, 160};
  localparam int unsigned SEG_LOG[SEGMENTS] = '{7, 5, 3};

  logic [SEGMENTS-1:0]            seg_wr;
  logic [SEGMENTS-1:0]            seg_rd;
  logic [SEGMENTS-1:0]            seg_rd_q;
  logic [SEGMENTS-1:0][SYN_W-1:0] seg_crc;
  logic [SEGMENTS-1:0][      7:0] seg_ilv;

  for (genvar g = 0; g < SEGMENTS; g++) begin : g_seg
    localparam int unsigned DEPTH = 1 << SEG_LOG[g];

    logic [SEG_LOG[g]-1:0] waddr;
    logic [SEG_LOG[g]-1:0] raddr;

    assign seg_wr[g] = ((tbl_addr_i >> SEG_LOG[g]) == TBL_ADDR_W'(SEG_BASE[g] >> SEG_LOG[g]));
    assign seg_rd[g] = ((crc_addr_i >> SEG_LOG[g]) == CRC_TBL_A_W'(SEG_BASE[g] >> SEG_LOG[g]));
    assign waddr     = tbl_addr_i[SEG_LOG[g]-1:0];
    assign raddr     = crc_addr_i[SEG_LOG[g]-1:0];

    mrn_sc_bank #(
        .WIDTH(SYN_W),
        .DEPTH(DEPTH)
    ) u_crc (
        .clk_i  (clk_i),
        .we_i   (tbl_we_i && (tbl_kind_i == TBL_CRC) && seg_wr[g]),
        .waddr_i(waddr),
        .wdata_i(tbl_data_i[SYN_W-1:0]),
        .wmask_i('1),
        .re_i   (seg_rd[g]),
        .raddr_i(raddr),
        .rdata_o(seg_crc[g])
    );

    mrn_sc_bank #(
        .WIDTH(8),
        .DEPTH(DEPTH)
    ) u_ilv (
        .clk_i  (clk_i),
        .we_i   (tbl_we_i && (tbl_kind_i == TBL_ILV) && seg_wr[g]),
        .waddr_i(waddr),
        .wdata_i(tbl_data_i[7:0]),
        .wmask_i('1),
        .re_i   (seg_rd[g]),
        .raddr_i(raddr),
        .rdata_o(seg_ilv[g])
    );
  end

  always_ff @(posedge clk_i) begin
    seg_rd_q <= seg_rd;
  end

  always_comb begin
    crc_o = '0;
    ilv_o = '0;
    for (int unsigned g = 0; g < SEGMENTS; g++) begin
      if (seg_rd_q[g]) begin
        crc_o = seg_crc[g];
        ilv_o = seg_ilv[g];
      end
    end
  end

endmodule
