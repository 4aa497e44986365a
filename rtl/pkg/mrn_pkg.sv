// =============================================================================
// mrn_pkg.sv
// Shared types, formats and widths of maroon-scl
// =============================================================================

package mrn_pkg;

  import mrn_cfg_pkg::*;

  // ---------------------------------------------------------------------------
  // Derived widths
  // ---------------------------------------------------------------------------
  localparam int unsigned QID_W      = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int unsigned ENG_W      = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int unsigned JOB_ID_W   = $clog2(JOB_ENTRIES);
  localparam int unsigned GRP_W      = (IRQ_GROUPS > 1) ? $clog2(IRQ_GROUPS) : 1;
  localparam int unsigned CBUF_W     = 6;
  localparam int unsigned RIDX_W     = 7;
  localparam int unsigned GEN_W      = 16;
  localparam int unsigned TAG_W      = 16;
  localparam int unsigned RNTI_W     = 16;
  localparam int unsigned ALEN_W     = 11;
  localparam int unsigned ELEN_W     = 14;
  localparam int unsigned KLEN_W     = 11;
  localparam int unsigned NLOG_W     = 4;
  localparam int unsigned METRIC_W   = 16;
  localparam int unsigned CYCLE_W    = 32;
  localparam int unsigned LLR_IN_W   = 8;
  localparam int unsigned LLR_CH_W   = 6;
  localparam int unsigned LLR_W      = 8;
  localparam int unsigned LLIST_W    = 2;

  // ---------------------------------------------------------------------------
  // Bus parameters
  // ---------------------------------------------------------------------------
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W   = 4;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned MAX_RD_OUT = 16;
  localparam int unsigned MAX_WR_OUT = 8;
  localparam int unsigned MAX_BURST  = 16;
  localparam int unsigned BEAT_BYTES = AXI_STRB_W;

  // Read clients and their AXI IDs
  localparam int unsigned RD_DESC    = 0;
  localparam int unsigned RD_RREC    = 1;
  localparam int unsigned RD_ENC     = 2;
  localparam int unsigned NUM_RD     = 3;

  // Write clients and their AXI IDs, one payload writer per engine
  localparam int unsigned WR_CPL     = 0;
  localparam int unsigned WR_RREC    = 1;
  localparam int unsigned WR_ENC     = 2;
  localparam int unsigned WR_ENG0    = 3;
  localparam int unsigned NUM_WR     = WR_ENG0 + NUM_ENGINES;

  // ---------------------------------------------------------------------------
  // Operations and status
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OP_ENC_DCI = 4'h1,
    OP_ENC_BCH = 4'h2,
    OP_ENC_UCI = 4'h3,
    OP_DEC_UCI = 4'h9,
    OP_DEC_DCI = 4'hA
  } op_e;

  function automatic logic op_is_decode(logic [3:0] op);
    return op inside {OP_DEC_UCI, OP_DEC_DCI};
  endfunction

  function automatic logic op_is_valid(logic [3:0] op);
    return op inside {OP_ENC_DCI, OP_ENC_BCH, OP_ENC_UCI, OP_DEC_UCI, OP_DEC_DCI};
  endfunction

  typedef enum logic [2:0] {
    ST_OK       = 3'd0,
    ST_CRC_FAIL = 3'd1,
    ST_ABORTED  = 3'd2,
    ST_BAD_DESC = 3'd3,
    ST_AXI_ERR  = 3'd4
  } status_e;

  typedef enum logic [1:0] {
    RM_REPEAT  = 2'd0,
    RM_PUNCT   = 2'd1,
    RM_SHORTEN = 2'd2
  } rm_mode_e;

  typedef enum logic [1:0] {
    CRC_6   = 2'd0,
    CRC_11  = 2'd1,
    CRC_24C = 2'd2
  } crc_kind_e;

  // ---------------------------------------------------------------------------
  // Queue context (shadow and active)
  // ---------------------------------------------------------------------------
  localparam int unsigned CTX_W      = 16;
  localparam int unsigned CTX_ECC_W  = 6;
  localparam int unsigned CTX_WORD_W = CTX_W + CTX_ECC_W;

  typedef struct packed {
    logic [4:0]       rsvd;
    logic [1:0]       irq_group;
    logic [1:0]       prio;
    logic             comb_en;
    logic [2:0]       llr_shift;
    logic [LLIST_W-1:0] list_log2;
    logic             is_decode;
  } ctx_t;

  // ---------------------------------------------------------------------------
  // Descriptor, 32 bytes little-endian, eight 32-bit words
  // ---------------------------------------------------------------------------
  localparam int unsigned DESC_BYTES = 32;

  typedef struct packed {
    logic [31:0]       word7;
    logic [31:0]       word6;
    logic [31:0]       out_addr;
    logic [31:0]       in_addr;
    logic [31:0]       word3;
    logic [1:0]        rsvd2b;
    logic [ELEN_W-1:0] e_len;
    logic [4:0]        rsvd2a;
    logic [ALEN_W-1:0] a_len;
    logic [RNTI_W-1:0] rnti;
    logic [TAG_W-1:0]  tag;
    logic [9:0]        rsvd0c;
    logic [CBUF_W-1:0] comb_buf;
    logic [5:0]        rsvd0b;
    logic              comb_last;
    logic              comb_first;
    logic [3:0]        rsvd0a;
    logic [3:0]        op;
  } desc_t;

  // ---------------------------------------------------------------------------
  // Completion record, 16 bytes little-endian, four 32-bit words
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0]         word3;
    logic [CYCLE_W-1:0]  cycles;
    logic [METRIC_W-1:0] metric;
    logic [GEN_W-1:0]    gen;
    logic                rsvd0;
    logic [6:0]          ring_idx;
    logic [3:0]          queue;
    logic                comb_valid;
    logic [2:0]          status;
    logic [TAG_W-1:0]    tag;
  } cpl_rec_t;

  // ---------------------------------------------------------------------------
  // Job snapshot, travels with the job from capture to retirement
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [JOB_ID_W-1:0]   job_id;
    logic [QID_W-1:0]      queue;
    logic [RIDX_W-1:0]     ring_idx;
    logic [TAG_W-1:0]      tag;
    logic [3:0]            op;
    logic [RNTI_W-1:0]     rnti;
    logic [ALEN_W-1:0]     a_len;
    logic [ELEN_W-1:0]     e_len;
    logic [AXI_ADDR_W-1:0] in_addr;
    logic [AXI_ADDR_W-1:0] out_addr;
    logic                  comb_first;
    logic                  comb_last;
    logic [CBUF_W-1:0]     comb_buf;
    ctx_t                  ctx;
    logic [GEN_W-1:0]      gen;
    logic [ENG_W-1:0]      engine;
    logic                  ibuf;
  } job_t;

  // ---------------------------------------------------------------------------
  // Code parameters derived by construction
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              bad;
    logic [NLOG_W-1:0] n_log;
    logic [KLEN_W-1:0] k_len;
    logic [ELEN_W-1:0] e_len;
    rm_mode_e          rm_mode;
    crc_kind_e         crc_kind;
    logic [2:0]        n_pc;
    logic              n_pc_wm;
    logic              ch_ilv;
    logic              in_ilv;
  } code_t;

  // ---------------------------------------------------------------------------
  // Construction tables written into a consumer's input buffer
  // ---------------------------------------------------------------------------
  localparam int unsigned TBL_DATA_W = 64;
  localparam int unsigned TBL_ADDR_W = 11;
  localparam int unsigned NODES_PER_WORD = 16;

  typedef enum logic [2:0] {
    TBL_FROZEN = 3'd0,
    TBL_PC     = 3'd1,
    TBL_NODE   = 3'd2,
    TBL_CRC    = 3'd3,
    TBL_ILV    = 3'd4,
    TBL_HDR    = 3'd7
  } tbl_kind_e;

  typedef enum logic [3:0] {
    NODE_OTHER = 4'd0,
    NODE_RATE0 = 4'd1,
    NODE_RATE1 = 4'd2,
    NODE_REP   = 4'd3,
    NODE_SPC   = 4'd4
  } node_e;

  // ---------------------------------------------------------------------------
  // Channel LLR words from rate recovery into an engine input buffer
  // ---------------------------------------------------------------------------
  localparam int unsigned LLR_PER_WORD = 16;
  localparam int unsigned LLR_ADDR_W   = MAX_N_LOG - $clog2(LLR_PER_WORD);

  // ---------------------------------------------------------------------------
  // Error log entries
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ERR_NONE        = 4'd0,
    ERR_DOORBELL    = 4'd1,
    ERR_ECC_DOUBLE  = 4'd2,
    ERR_AXI_READ    = 4'd3,
    ERR_AXI_WRITE   = 4'd4,
    ERR_CPL_WRITE   = 4'd5,
    ERR_BAD_DESC    = 4'd6,
    ERR_SCRUB       = 4'd7
  } err_code_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [15:0]           info;
    logic [7:0]            rsvd;
    logic [3:0]            queue;
    err_code_e             code;
  } err_entry_t;

endpackage
