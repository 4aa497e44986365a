// =============================================================================
// mrn_eng_pkg.sv
// Decode engine internal types and widths
// =============================================================================

package mrn_eng_pkg;

  import mrn_cfg_pkg::*;
  import mrn_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_STAGES = MAX_N_LOG;
  localparam int unsigned STAGE_W = 4;
  localparam int unsigned LOG_P = $clog2(PE_PER_PATH);
  localparam int unsigned BANK_LLRS = MAX_N / 2;
  localparam int unsigned BANK_WORDS = BANK_LLRS / PE_PER_PATH;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned CHUNK_W = $clog2(MAX_N / PE_PER_PATH);
  localparam int unsigned SLOT_W = (MAX_L > 1) ? $clog2(MAX_L) : 1;
  localparam int unsigned UIDX_W = MAX_N_LOG;
  localparam int unsigned NODE_W = MAX_N_LOG;
  localparam int unsigned PEN_W = LLR_W - 1 + LOG_P;
  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned SYN_W = 24;
  localparam int unsigned XSUM_W = MAX_N / 2;
  localparam int unsigned PSUM_W = MAX_N;
  localparam int unsigned BITMEM_W = AXI_DATA_W;
  localparam int unsigned BITMEM_D = MAX_N / BITMEM_W;

  // Channel buffer groups of PE_PER_PATH LLRs, split over two banks by parity
  localparam int unsigned CH_GROUPS = MAX_N / PE_PER_PATH;
  localparam int unsigned CH_BANK_D = CH_GROUPS / 2;
  localparam int unsigned CH_BANK_A_W = $clog2(CH_BANK_D);
  localparam int unsigned WORDS_PER_G = PE_PER_PATH / LLR_PER_WORD;

  // DCI syndrome and interleaver tables hold up to this many entries
  localparam int unsigned CRC_TBL_D = 168;
  localparam int unsigned CRC_TBL_A_W = $clog2(CRC_TBL_D);

  // ---------------------------------------------------------------------------
  // Operation stream
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    DOP_START   = 3'd0,
    DOP_F       = 3'd1,
    DOP_G       = 3'd2,
    DOP_NODE    = 3'd3,
    DOP_COMBINE = 3'd4,
    DOP_END     = 3'd5,
    DOP_SKIP    = 3'd6,
    DOP_UBIT    = 3'd7
  } dop_e;

  // Node operation kinds: ZERO is a Rate-0 node or frozen leaf, REP a
  // repetition node or information leaf, PC a parity-check leaf, RATE1 and
  // SPC the list-only Rate-1 and single-parity-check nodes
  typedef enum logic [2:0] {
    NK_ZERO  = 3'd0,
    NK_REP   = 3'd1,
    NK_PC    = 3'd2,
    NK_RATE1 = 3'd3,
    NK_SPC   = 3'd4
  } nk_e;

  // Job fields that mrn_sel needs, sent with DOP_START and DOP_SKIP
  typedef struct packed {
    logic [JOB_ID_W-1:0]   job_id;
    logic [QID_W-1:0]      queue_id;
    logic [ALEN_W-1:0]     a_len;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic [RNTI_W-1:0]     rnti;
    crc_kind_e             crc_kind;
    logic                  is_dci;
    status_e               status;
  } eng_job_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [LLR_W-1:0] sat8(logic signed [LLR_W:0] value);
    if (value > 9'sd127) return 8'sd127;
    if (value < -9'sd127) return -8'sd127;
    return value[LLR_W-1:0];
  endfunction

  function automatic logic [LLR_W-2:0] mag8(logic [LLR_W-1:0] value);
    return value[LLR_W-1] ? (LLR_W - 1)'(-value) : value[LLR_W-2:0];
  endfunction

  // 2^s mod 5, the rotation of the parity register over a node of 2^s leaves
  function automatic logic [2:0] pc_rotation(logic [1:0] stage_low);
    case (stage_low)
      2'd0:    return 3'd1;
      2'd1:    return 3'd2;
      2'd2:    return 3'd4;
      default: return 3'd3;
    endcase
  endfunction

endpackage
