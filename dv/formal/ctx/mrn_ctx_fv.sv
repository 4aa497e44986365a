// =============================================================================
// mrn_ctx_fv.sv
// Proof harness of the contexts and generations
// =============================================================================

module mrn_ctx_fv
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,

  input logic                   psel_i,
  input logic                   penable_i,
  input logic                   pwrite_i,
  input logic [APB_ADDR_W-1:0]  paddr_i,
  input logic [APB_DATA_W-1:0]  pwdata_i,
  input logic [3:0]             pstrb_i,
  input logic [2:0]             pprot_i,

  input logic [RIDX_W-1:0]      sq_cons     [NUM_QUEUES],
  input logic                   cap_valid,
  input logic [QID_W-1:0]       cap_queue,
  input logic [NUM_QUEUES-1:0]  q_paused,
  input logic [NUM_QUEUES-1:0]  q_idle,
  input logic [NUM_QUEUES-1:0]  q_aborting,
  input logic [NUM_QUEUES-1:0]  q_cpl_stopped,
  input logic [NUM_ENGINES-1:0] eng_idle,

  input logic [RIDX_W-1:0]      cq_prod     [NUM_QUEUES],
  input logic [IRQ_GROUPS-1:0]  irq_pending,
  input logic                   err_irq_pending,
  input logic                   log_valid,
  input err_entry_t             log_head,
  input logic [3:0]             log_count,
  input logic                   log_overflow,
  input logic [31:0]            stat_rdata
);

  mrn_qctl_if qctl ();
  mrn_cq_if   cq ();
  mrn_comb_if comb ();
  mrn_err_if  err ();

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  assign qctl.sq_cons       = sq_cons;
  assign qctl.cap_valid     = cap_valid;
  assign qctl.cap_queue     = cap_queue;
  assign qctl.q_paused      = q_paused;
  assign qctl.q_idle        = q_idle;
  assign qctl.q_aborting    = q_aborting;
  assign qctl.q_cpl_stopped = q_cpl_stopped;
  assign qctl.eng_idle      = eng_idle;
  assign cq.cq_prod         = cq_prod;
  assign cq.irq_pending     = irq_pending;
  assign cq.err_irq_pending = err_irq_pending;
  assign cq.log_valid       = log_valid;
  assign cq.log_head        = log_head;
  assign cq.log_count       = log_count;
  assign cq.log_overflow    = log_overflow;
  assign cq.stat_rdata      = stat_rdata;

  mrn_csr u_csr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pwrite_i (pwrite_i),
    .paddr_i  (paddr_i),
    .pwdata_i (pwdata_i),
    .pstrb_i  (pstrb_i),
    .pprot_i  (pprot_i),
    .prdata_o (prdata),
    .pready_o (pready),
    .pslverr_o(pslverr),
    .qctl     (qctl),
    .cq       (cq),
    .comb     (comb),
    .err      (err)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The proof covers the outcomes SECDED defines, so an ECC_INJECT write sets
  // at most two bits here. The checkers themselves take any mask.
  logic inject_write;

  assign inject_write = psel_i && penable_i && pwrite_i && (paddr_i[11:2] == 10'h006);

  assume property (@(posedge clk_i) !inject_write || ($countones(pwdata_i[CTX_WORD_W-1:0]) <= 2));

  // The decoder limits the depth of a proof with injection, so the deep proof
  // runs without it and a shallow one with it.
`ifndef MRN_PROOF_INJECT
  assume property (@(posedge clk_i) !inject_write);
`endif

endmodule
