// =============================================================================
// mrn_cpl.sv
// Completion record writer, interrupts and error log
// =============================================================================

module mrn_cpl
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = $clog2(DEPTH)
) (
  input logic clk_i,
  input logic rst_ni,

  mrn_cpl_if.dst   cpl,
  mrn_cq_if.cpl    cq,
  mrn_wr_if.client wr,
  mrn_err_if.dst   err_csr,
  mrn_err_if.dst   err_sched,
  mrn_err_if.dst   err_dma,

  output logic [IRQ_GROUPS-1:0] irq_o,
  output logic                  irq_err_o
);

  // verilog_format: off
  localparam int unsigned CQ_BYTES_LOG = 4;
  localparam int unsigned SLOT_W       = 6;
  localparam int unsigned LOW_W        = SLOT_W + 1;
  localparam int unsigned HIGH_LSB     = CQ_BYTES_LOG + SLOT_W;
  // verilog_format: on

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    cpl_rec_t              rec;
    logic [JOB_ID_W-1:0]   job_id;
    logic [QID_W-1:0]      qid;
    logic [GRP_W-1:0]      group;
  } entry_t;

  // ===========================================================================
  // Record slots
  // ===========================================================================
  // Slots are written at acceptance and freed at the write response. The
  // request, data and response pointers follow in that order, so records
  // leave in acceptance order, which is also the order of the responses.
  entry_t           slot_q    [DEPTH];
  logic   [PTR_W:0] acc_ptr_q;
  logic   [PTR_W:0] req_ptr_q;
  logic   [PTR_W:0] dat_ptr_q;
  logic   [PTR_W:0] rsp_ptr_q;
  logic   [PTR_W:0] used;

  logic             accept;
  logic             req_fire;
  logic             dat_fire;
  logic             rsp;

  assign used      = acc_ptr_q - rsp_ptr_q;
  assign cpl.ready = rst_ni && (used != (PTR_W + 1)'(DEPTH));
  assign accept    = cpl.valid && cpl.ready;

  // ring address, the slot offset is below 1 KiB so only a carry reaches
  // the upper base bits
  logic   [                QID_W-1:0] acc_queue;
  logic   [AXI_ADDR_W-1:CQ_BYTES_LOG] acc_base;
  logic   [               SLOT_W-1:0] acc_mask;
  logic   [               SLOT_W-1:0] acc_slot;
  logic   [                LOW_W-1:0] acc_low;
  logic   [    AXI_ADDR_W-1:HIGH_LSB] acc_high;
  entry_t                             acc_entry;

  assign acc_queue = cpl.rec.queue[QID_W-1:0];
  assign acc_base  = cq.cq_base[acc_queue][AXI_ADDR_W-1:CQ_BYTES_LOG];
  assign acc_mask  = ~({SLOT_W{1'b1}} << cq.ring_log2[acc_queue]);
  assign acc_slot  = cpl.rec.ring_idx[SLOT_W-1:0] & acc_mask;
  assign acc_low   = {1'b0, acc_base[HIGH_LSB-1:CQ_BYTES_LOG]} + {1'b0, acc_slot};
  assign acc_high  = acc_base[AXI_ADDR_W-1:HIGH_LSB] + (AXI_ADDR_W - HIGH_LSB)'(acc_low[SLOT_W]);

  always_comb begin
    acc_entry           = '0;
    acc_entry.addr      = {acc_high, acc_low[SLOT_W-1:0], CQ_BYTES_LOG'(0)};
    acc_entry.rec       = cpl.rec;
    acc_entry.rec.rsvd0 = 1'b0;
    acc_entry.rec.word3 = '0;
    acc_entry.job_id    = cpl.job_id;
    acc_entry.qid       = acc_queue;
    acc_entry.group     = cpl.irq_group;
  end

  always_ff @(posedge clk_i) begin
    if (accept) slot_q[acc_ptr_q[PTR_W-1:0]] <= acc_entry;
  end

  // ===========================================================================
  // Write requests and data
  // ===========================================================================
  assign wr.req_valid = rst_ni && (req_ptr_q != acc_ptr_q);
  assign wr.req_addr  = slot_q[req_ptr_q[PTR_W-1:0]].addr;
  assign wr.req_beats = 11'd1;
  assign req_fire     = wr.req_valid && wr.req_ready;

  assign wr.dat_valid = rst_ni && (dat_ptr_q != req_ptr_q);
  assign wr.dat_data  = slot_q[dat_ptr_q[PTR_W-1:0]].rec;
  assign wr.dat_strb  = '1;
  assign wr.dat_last  = 1'b1;
  assign dat_fire     = wr.dat_valid && wr.dat_ready;

  assign rsp          = rst_ni && wr.rsp_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_ptr_q <= '0;
      req_ptr_q <= '0;
      dat_ptr_q <= '0;
      rsp_ptr_q <= '0;
    end else begin
      if (accept) acc_ptr_q <= acc_ptr_q + 1'b1;
      if (req_fire) req_ptr_q <= req_ptr_q + 1'b1;
      if (dat_fire) dat_ptr_q <= dat_ptr_q + 1'b1;
      if (rsp) rsp_ptr_q <= rsp_ptr_q + 1'b1;
    end
  end

  // ===========================================================================
  // Responses, producer indexes and interrupts
  // ===========================================================================
  logic [  JOB_ID_W-1:0] rsp_job_id;
  logic [     QID_W-1:0] rsp_queue;
  logic [     GRP_W-1:0] rsp_group;
  logic                  rsp_ok;
  logic                  done_q;
  logic [  JOB_ID_W-1:0] done_job_id_q;
  logic                  done_err_q;
  logic [    RIDX_W-1:0] cq_prod_q     [NUM_QUEUES];
  logic [IRQ_GROUPS-1:0] pending_q;
  logic                  err_pending_q;
  logic                  log_added;

  assign rsp_job_id = slot_q[rsp_ptr_q[PTR_W-1:0]].job_id;
  assign rsp_queue  = slot_q[rsp_ptr_q[PTR_W-1:0]].qid;
  assign rsp_group  = slot_q[rsp_ptr_q[PTR_W-1:0]].group;
  assign rsp_ok    = rsp && !wr.rsp_err;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q        <= 1'b0;
      done_job_id_q <= '0;
      done_err_q    <= 1'b0;
    end else begin
      done_q <= rsp;
      if (rsp) begin
        done_job_id_q <= rsp_job_id;
        done_err_q    <= wr.rsp_err;
      end
    end
  end

  assign cpl.done        = done_q;
  assign cpl.done_job_id = done_job_id_q;
  assign cpl.done_err    = done_err_q;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_ff @(posedge clk_i) begin
      if (!rst_ni || cq.ring_clear[q]) begin
        cq_prod_q[q] <= '0;
      end else if (rsp_ok && rsp_queue == QID_W'(unsigned'(q))) begin
        cq_prod_q[q] <= cq_prod_q[q] + 1'b1;
      end
    end

    assign cq.cq_prod[q] = cq_prod_q[q];
  end

  // A new completion wins over a clear in the same cycle.
  for (genvar g = 0; g < IRQ_GROUPS; g++) begin : g_group
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pending_q[g] <= 1'b0;
      end else if (rsp_ok && rsp_group == GRP_W'(unsigned'(g))) begin
        pending_q[g] <= 1'b1;
      end else if (cq.irq_clear[g]) begin
        pending_q[g] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_pending_q <= 1'b0;
    end else if (log_added) begin
      err_pending_q <= 1'b1;
    end else if (cq.err_irq_clear) begin
      err_pending_q <= 1'b0;
    end
  end

  assign cq.irq_pending     = pending_q;
  assign cq.err_irq_pending = err_pending_q;
  assign irq_o              = rst_ni ? (pending_q & cq.irq_enable) : '0;
  assign irq_err_o          = rst_ni && err_pending_q && cq.err_irq_enable;

  // ===========================================================================
  // Error log
  // ===========================================================================
  logic       log_push [3];
  err_entry_t log_entry[3];

  assign log_push[0] = err_csr.valid;
  assign log_push[1] = err_sched.valid;
  assign log_push[2] = err_dma.valid;
  // reserved bits read as 0 in LOG_INFO
  always_comb begin
    log_entry[0]      = err_csr.entry;
    log_entry[1]      = err_sched.entry;
    log_entry[2]      = err_dma.entry;
    log_entry[0].rsvd = '0;
    log_entry[1].rsvd = '0;
    log_entry[2].rsvd = '0;
  end

  mrn_cpl_log #(
    .DEPTH  (ERRLOG_DEPTH),
    .SOURCES(3)
  ) u_log (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .push_i          (log_push),
    .entry_i         (log_entry),
    .pop_i           (cq.log_pop),
    .clear_overflow_i(cq.log_clear_overflow),
    .valid_o         (cq.log_valid),
    .head_o          (cq.log_head),
    .count_o         (cq.log_count),
    .overflow_o      (cq.log_overflow),
    .added_o         (log_added)
  );

  // ===========================================================================
  // Statistics and coalescing
  // ===========================================================================
  // Counters and the coalescing timers are not built yet. Statistics read as
  // zero, and every completion raises its group at once.
  assign cq.stat_rdata = '0;

  logic unused_cq;
  always_comb begin
    unused_cq = cq.stat_rd ^ (^cq.stat_addr);
    for (int unsigned g = 0; g < IRQ_GROUPS; g++) begin
      unused_cq = unused_cq ^ (^cq.coal_count[g]) ^ (^cq.coal_timer[g]);
    end
    for (int unsigned q = 0; q < NUM_QUEUES; q++) unused_cq = unused_cq ^ (^cq.cq_cons[q]);
    unused_cq = unused_cq ^ (^cpl.rec.ring_idx[RIDX_W-1:SLOT_W]) ^ (^cpl.rec.queue);
  end

endmodule
