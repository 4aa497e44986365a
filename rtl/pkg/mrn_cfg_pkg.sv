// =============================================================================
// mrn_cfg_pkg.sv
// Build configuration of the large and small builds
// =============================================================================

package mrn_cfg_pkg;

  // The formal configuration is for proofs of the control units only.
`ifdef MRN_BUILD_FORMAL
  localparam int unsigned NUM_QUEUES    = 2;
  localparam int unsigned NUM_ENGINES   = 2;
  localparam int unsigned MAX_L         = 2;
  localparam int unsigned PE_PER_PATH   = 16;
  localparam int unsigned NUM_COMB_BUFS = 2;
  localparam int unsigned JOB_ENTRIES   = 4;
  localparam int unsigned IRQ_GROUPS    = 2;
  localparam bit          TRIPLE_STATE  = 1'b1;
`elsif MRN_BUILD_SMALL
  localparam int unsigned NUM_QUEUES    = 4;
  localparam int unsigned NUM_ENGINES   = 1;
  localparam int unsigned MAX_L         = 4;
  localparam int unsigned PE_PER_PATH   = 16;
  localparam int unsigned NUM_COMB_BUFS = 16;
  localparam int unsigned JOB_ENTRIES   = 8;
  localparam int unsigned IRQ_GROUPS    = 2;
  localparam bit          TRIPLE_STATE  = 1'b0;
`else
  localparam int unsigned NUM_QUEUES    = 16;
  localparam int unsigned NUM_ENGINES   = 2;
  localparam int unsigned MAX_L         = 8;
  localparam int unsigned PE_PER_PATH   = 32;
  localparam int unsigned NUM_COMB_BUFS = 64;
  localparam int unsigned JOB_ENTRIES   = 16;
  localparam int unsigned IRQ_GROUPS    = 4;
  localparam bit          TRIPLE_STATE  = 1'b1;
`endif

  // Context scrubbing on every build
  localparam bit          SCRUB_CONTEXT = 1'b1;

  // Code limits shared by both builds
  localparam int unsigned MAX_N_LOG     = 10;
  localparam int unsigned MAX_N         = 1 << MAX_N_LOG;
  localparam int unsigned MAX_E         = 8192;
  localparam int unsigned ERRLOG_DEPTH  = 8;

endpackage
