// =============================================================================
// miter.sv
// mrn_cpl against its mutated copy
// =============================================================================

module miter
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,

  // completions from the retire point
  input  logic                   cpl_valid,
  input  logic [JOB_ID_W:0]      cpl_job_id,
  input  logic [GRP_W-1:0]       cpl_irq_group,
  input  cpl_rec_t               cpl_rec,
  input  logic                   cpl_joined,

  // register block
  input  logic [AXI_ADDR_W-1:0]  cq_base            [NUM_QUEUES],
  input  logic [2:0]             ring_log2          [NUM_QUEUES],
  input  logic [RIDX_W-1:0]      cq_cons            [NUM_QUEUES],
  input  logic [NUM_QUEUES-1:0]  ring_clear,
  input  logic [7:0]             coal_count         [IRQ_GROUPS],
  input  logic [15:0]            coal_timer         [IRQ_GROUPS],
  input  logic [IRQ_GROUPS-1:0]  irq_enable,
  input  logic                   err_irq_enable,
  input  logic [IRQ_GROUPS-1:0]  irq_clear,
  input  logic                   err_irq_clear,
  input  logic                   log_pop,
  input  logic                   log_clear_overflow,
  input  logic [2:0]             stat_clear,
  input  logic                   stat_rd,
  input  logic [9:0]             stat_addr,

  // write channel
  input  logic                   req_ready,
  input  logic                   dat_ready,
  input  logic                   rsp_valid,
  input  logic                   rsp_err,

  // error sources
  input  logic                   err_valid          [3],
  input  err_entry_t             err_entry          [3],

  // engine reports
  input  logic [NUM_ENGINES-1:0] eng_report,
  input  logic [CYCLE_W-1:0]     eng_cycles         [NUM_ENGINES]
);

  // ===========================================================================
  // Both copies
  // ===========================================================================
  mrn_cpl_if  cpl_gold ();
  mrn_cpl_if  cpl_mut ();
  mrn_cq_if   cq_gold ();
  mrn_cq_if   cq_mut ();
  mrn_wr_if   wr_gold ();
  mrn_wr_if   wr_mut ();
  mrn_err_if  err_gold [3] ();
  mrn_err_if  err_mut  [3] ();
  mrn_stat_if stat_gold ();
  mrn_stat_if stat_mut ();

  logic [IRQ_GROUPS-1:0] irq     [2];
  logic                  irq_err [2];

  // same stimulus to both copies
  assign cpl_gold.valid     = cpl_valid;
  assign cpl_gold.job_id    = cpl_job_id;
  assign cpl_gold.irq_group = cpl_irq_group;
  assign cpl_gold.rec       = cpl_rec;
  assign cpl_gold.joined    = cpl_joined;
  assign cpl_mut.valid      = cpl_valid;
  assign cpl_mut.job_id     = cpl_job_id;
  assign cpl_mut.irq_group  = cpl_irq_group;
  assign cpl_mut.rec        = cpl_rec;
  assign cpl_mut.joined     = cpl_joined;

  assign cq_gold.cq_base            = cq_base;
  assign cq_gold.ring_log2          = ring_log2;
  assign cq_gold.cq_cons            = cq_cons;
  assign cq_gold.ring_clear         = ring_clear;
  assign cq_gold.coal_count         = coal_count;
  assign cq_gold.coal_timer         = coal_timer;
  assign cq_gold.irq_enable         = irq_enable;
  assign cq_gold.err_irq_enable     = err_irq_enable;
  assign cq_gold.irq_clear          = irq_clear;
  assign cq_gold.err_irq_clear      = err_irq_clear;
  assign cq_gold.log_pop            = log_pop;
  assign cq_gold.log_clear_overflow = log_clear_overflow;
  assign cq_gold.stat_clear         = stat_clear;
  assign cq_gold.stat_rd            = stat_rd;
  assign cq_gold.stat_addr          = stat_addr;
  assign cq_mut.cq_base             = cq_base;
  assign cq_mut.ring_log2           = ring_log2;
  assign cq_mut.cq_cons             = cq_cons;
  assign cq_mut.ring_clear          = ring_clear;
  assign cq_mut.coal_count          = coal_count;
  assign cq_mut.coal_timer          = coal_timer;
  assign cq_mut.irq_enable          = irq_enable;
  assign cq_mut.err_irq_enable      = err_irq_enable;
  assign cq_mut.irq_clear           = irq_clear;
  assign cq_mut.err_irq_clear       = err_irq_clear;
  assign cq_mut.log_pop             = log_pop;
  assign cq_mut.log_clear_overflow  = log_clear_overflow;
  assign cq_mut.stat_clear          = stat_clear;
  assign cq_mut.stat_rd             = stat_rd;
  assign cq_mut.stat_addr           = stat_addr;

  assign wr_gold.req_ready = req_ready;
  assign wr_gold.dat_ready = dat_ready;
  assign wr_gold.rsp_valid = rsp_valid;
  assign wr_gold.rsp_err   = rsp_err;
  assign wr_mut.req_ready  = req_ready;
  assign wr_mut.dat_ready  = dat_ready;
  assign wr_mut.rsp_valid  = rsp_valid;
  assign wr_mut.rsp_err    = rsp_err;

  for (genvar s = 0; s < 3; s++) begin : g_source
    assign err_gold[s].valid = err_valid[s];
    assign err_gold[s].entry = err_entry[s];
    assign err_mut[s].valid  = err_valid[s];
    assign err_mut[s].entry  = err_entry[s];
  end

  assign stat_gold.eng_report = eng_report;
  assign stat_gold.eng_cycles = eng_cycles;
  assign stat_mut.eng_report  = eng_report;
  assign stat_mut.eng_cycles  = eng_cycles;

  mrn_cpl u_gold (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cpl       (cpl_gold),
    .cq        (cq_gold),
    .wr        (wr_gold),
    .err_csr   (err_gold[0]),
    .err_sched (err_gold[1]),
    .err_dma   (err_gold[2]),
    .stat      (stat_gold),
    .irq_o     (irq[0]),
    .irq_err_o (irq_err[0])
  );

  mrn_cpl_mut u_mut (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cpl       (cpl_mut),
    .cq        (cq_mut),
    .wr        (wr_mut),
    .err_csr   (err_mut[0]),
    .err_sched (err_mut[1]),
    .err_dma   (err_mut[2]),
    .stat      (stat_mut),
    .irq_o     (irq[1]),
    .irq_err_o (irq_err[1])
  );

  // ===========================================================================
  // Start from reset
  // ===========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // ===========================================================================
  // Every output equal
  // ===========================================================================
  always_comb begin
    if (!init_q) begin
      assert (cpl_gold.ready == cpl_mut.ready);
      assert (cpl_gold.done == cpl_mut.done);
      assert (cpl_gold.done_job_id == cpl_mut.done_job_id);
      assert (cpl_gold.done_err == cpl_mut.done_err);
      assert (cq_gold.irq_pending == cq_mut.irq_pending);
      assert (cq_gold.err_irq_pending == cq_mut.err_irq_pending);
      assert (cq_gold.log_valid == cq_mut.log_valid);
      assert (cq_gold.log_head == cq_mut.log_head);
      assert (cq_gold.log_count == cq_mut.log_count);
      assert (cq_gold.log_overflow == cq_mut.log_overflow);
      assert (cq_gold.stat_rdata == cq_mut.stat_rdata);
      assert (wr_gold.req_valid == wr_mut.req_valid);
      assert (wr_gold.req_addr == wr_mut.req_addr);
      assert (wr_gold.req_beats == wr_mut.req_beats);
      assert (wr_gold.dat_valid == wr_mut.dat_valid);
      assert (wr_gold.dat_data == wr_mut.dat_data);
      assert (wr_gold.dat_strb == wr_mut.dat_strb);
      assert (wr_gold.dat_last == wr_mut.dat_last);
      assert (irq[0] == irq[1]);
      assert (irq_err[0] == irq_err[1]);
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_comb begin
      if (!init_q) assert (cq_gold.cq_prod[q] == cq_mut.cq_prod[q]);
    end
  end

endmodule
