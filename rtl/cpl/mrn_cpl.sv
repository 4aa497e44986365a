// =============================================================================
// mrn_cpl.sv
// Completion record writer, interrupts, statistics and error log
// =============================================================================

module mrn_cpl
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned DEPTH = (JOB_ENTRIES > MAX_BURST) ? JOB_ENTRIES : MAX_BURST,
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
  mrn_stat_if.dst  stat,

  output logic [IRQ_GROUPS-1:0] irq_o,
  output logic                  irq_err_o
);

  // verilog_format: off
  localparam int unsigned CQ_BYTES_LOG = 4;
  localparam int unsigned SLOT_W       = 6;
  localparam int unsigned PAGE_LSB     = 12;
  localparam int unsigned BURST_W      = $clog2(MAX_BURST + 1);
  localparam int unsigned STATUSES     = 5;
  // verilog_format: on

  typedef struct packed {
    cpl_rec_t            rec;
    logic [JOB_ID_W:0]   job_id;
    logic [GRP_W-1:0]    group;
  } slot_t;

  typedef logic [BURST_W-1:0] status_count_t[STATUSES];

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]       addr;
    logic [BURST_W-1:0]          length;
    logic [STATUSES*BURST_W-1:0] counts;
  } burst_t;

  // ===========================================================================
  // Record slots
  // ===========================================================================
  // Slots are filled at acceptance and freed when their done pulse is sent.
  // The request, data, response and done pointers follow in that order.
  slot_t           slot_q     [DEPTH];
  logic  [PTR_W:0] acc_ptr_q;
  logic  [PTR_W:0] dat_ptr_q;
  logic  [PTR_W:0] rsp_ptr_q;
  logic  [PTR_W:0] done_ptr_q;
  logic  [PTR_W:0] used;
  logic            accept;

  assign used      = acc_ptr_q - done_ptr_q;
  assign cpl.ready = rst_ni && (used != (PTR_W + 1)'(DEPTH));
  assign accept    = cpl.valid && cpl.ready;

  // ring slot and its place in the 4 KB page, the full address is formed a
  // stage later
  logic  [                QID_W-1:0] acc_queue;
  logic  [AXI_ADDR_W-1:CQ_BYTES_LOG] acc_base;
  logic  [               SLOT_W-1:0] acc_mask;
  logic  [               SLOT_W-1:0] acc_slot;
  logic  [PAGE_LSB-1:CQ_BYTES_LOG]   acc_page;
  slot_t                             acc_entry;

  assign acc_queue = cpl.rec.queue[QID_W-1:0];
  assign acc_base  = cq.cq_base[acc_queue][AXI_ADDR_W-1:CQ_BYTES_LOG];
  assign acc_mask  = ~({SLOT_W{1'b1}} << cq.ring_log2[acc_queue]);
  assign acc_slot  = cpl.rec.ring_idx[SLOT_W-1:0] & acc_mask;
  assign acc_page  = acc_base[PAGE_LSB-1:CQ_BYTES_LOG] + (PAGE_LSB - CQ_BYTES_LOG)'(acc_slot);

  always_comb begin
    acc_entry           = '0;
    acc_entry.rec       = cpl.rec;
    acc_entry.rec.rsvd0 = 1'b0;
    acc_entry.rec.word3 = '0;
    acc_entry.job_id    = cpl.job_id;
    acc_entry.group     = cpl.irq_group;
  end

  always_ff @(posedge clk_i) begin
    if (accept) slot_q[acc_ptr_q[PTR_W-1:0]] <= acc_entry;
  end

  // ===========================================================================
  // Burst forming
  // ===========================================================================
  // Each accepted record is registered with its address before the run
  // decision, which then compares registers only. An open run grows while
  // records continue it: same queue and group, the next 16-byte address, no
  // 4 KB page or ring end in between (the ring end breaks the address step).
  // The run is closed by a record that does not continue it, by its
  // sixteenth record, or by a cycle with no record in either stage while no
  // earlier burst waits for its request and its last record is not joined
  // to the next. Records that arrive with gaps of one cycle therefore still
  // form one burst, a run keeps growing for as long as the write channel is
  // busy, and the records of one tag read stay together also when the slots
  // are full.
  logic                                   rec_valid_q;
  logic          [             QID_W-1:0] rec_queue_q;
  logic          [             GRP_W-1:0] rec_group_q;
  logic          [AXI_ADDR_W-1:CQ_BYTES_LOG] rec_base_q;
  logic          [            SLOT_W-1:0] rec_slot_q;
  logic                                   rec_page_start_q;
  logic          [          STATUSES-1:0] rec_status_q;
  logic                                   rec_joined_q;
  logic          [          STATUSES-1:0] acc_status;
  logic          [        AXI_ADDR_W-1:0] rec_addr;

  always_comb begin
    for (int unsigned s = 0; s < STATUSES; s++) acc_status[s] = (cpl.rec.status == 3'(s));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) rec_valid_q <= 1'b0;
    else rec_valid_q <= accept;
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rec_queue_q      <= acc_queue;
      rec_group_q      <= cpl.irq_group;
      rec_base_q       <= acc_base;
      rec_slot_q       <= acc_slot;
      rec_page_start_q <= (acc_page == '0);
      rec_status_q     <= acc_status;
      rec_joined_q     <= cpl.joined;
    end
  end

  assign rec_addr = {rec_base_q + (AXI_ADDR_W - CQ_BYTES_LOG)'(rec_slot_q), CQ_BYTES_LOG'(0)};

  // A record continues the run when its slot follows the run's last one
  // under the same CQ_BASE. The slot after the ring end is one past the
  // mask, so a wrap never matches.
  logic                                   run_open_q;
  logic          [             QID_W-1:0] run_queue_q;
  logic          [             GRP_W-1:0] run_group_q;
  logic          [AXI_ADDR_W-1:CQ_BYTES_LOG] run_base_q;
  logic          [              SLOT_W:0] run_slot_next_q;
  logic          [        AXI_ADDR_W-1:0] run_addr_q;
  logic          [           BURST_W-1:0] run_length_q;
  status_count_t                          run_counts_q;
  logic                                   run_joined_q;

  logic                                   extend;
  logic                                   close_old;
  logic                                   burst_waiting;
  logic                                   close_full;
  status_count_t                          grown_counts;
  burst_t                                 push_burst;

  always_comb begin
    for (int unsigned s = 0; s < STATUSES; s++) begin
      grown_counts[s] = run_counts_q[s] + BURST_W'(rec_status_q[s]);
    end
  end

  assign extend = run_open_q && (rec_queue_q == run_queue_q) && (rec_group_q == run_group_q) &&
                  (rec_base_q == run_base_q) && ({1'b0, rec_slot_q} == run_slot_next_q) &&
                  !rec_page_start_q;
  assign close_old = run_open_q &&
                     (rec_valid_q ? !extend : (!accept && !burst_waiting && !run_joined_q));
  assign close_full = rec_valid_q && extend && (run_length_q == BURST_W'(MAX_BURST - 1));

  always_comb begin
    push_burst.addr   = run_addr_q;
    push_burst.length = run_length_q + BURST_W'(close_full);
    for (int unsigned s = 0; s < STATUSES; s++) begin
      push_burst.counts[s*BURST_W+:BURST_W] = close_full ? grown_counts[s] : run_counts_q[s];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_open_q <= 1'b0;
    end else begin
      run_open_q <= rec_valid_q ? !close_full : (run_open_q && !close_old);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid_q && !extend) begin
      run_queue_q  <= rec_queue_q;
      run_group_q  <= rec_group_q;
      run_base_q   <= rec_base_q;
      run_addr_q   <= rec_addr;
      run_length_q <= BURST_W'(1);
      for (int unsigned s = 0; s < STATUSES; s++) run_counts_q[s] <= BURST_W'(rec_status_q[s]);
    end else if (rec_valid_q) begin
      run_length_q <= run_length_q + 1'b1;
      run_counts_q <= grown_counts;
    end
    if (rec_valid_q) begin
      run_slot_next_q <= {1'b0, rec_slot_q} + 1'b1;
      run_joined_q    <= rec_joined_q;
    end
  end

  // ===========================================================================
  // Burst queue
  // ===========================================================================
  // Every burst holds at least one slot, so DEPTH entries never overflow.
  burst_t           burst_q     [DEPTH];
  logic   [PTR_W:0] burst_acc_q;
  logic   [PTR_W:0] burst_req_q;
  logic   [PTR_W:0] burst_dat_q;
  logic   [PTR_W:0] burst_rsp_q;
  logic             push;

  assign push          = close_old || close_full;
  assign burst_waiting = (burst_req_q != burst_acc_q);

  always_ff @(posedge clk_i) begin
    if (push) burst_q[burst_acc_q[PTR_W-1:0]] <= push_burst;
  end

  // ===========================================================================
  // Write requests and data
  // ===========================================================================
  logic [BURST_W-1:0] dat_length;
  logic               req_fire;
  logic               dat_fire;
  logic [BURST_W-1:0] dat_beat_q;
  logic               dat_final;

  assign wr.req_valid = rst_ni && (burst_req_q != burst_acc_q);
  assign wr.req_addr  = burst_q[burst_req_q[PTR_W-1:0]].addr;
  assign wr.req_beats = 11'(burst_q[burst_req_q[PTR_W-1:0]].length);
  assign req_fire     = wr.req_valid && wr.req_ready;

  // data beats only for requests already accepted
  assign dat_length   = burst_q[burst_dat_q[PTR_W-1:0]].length;
  assign dat_final    = (dat_beat_q + 1'b1 == dat_length);
  assign wr.dat_valid = rst_ni && (burst_dat_q != burst_req_q);
  assign wr.dat_data  = slot_q[dat_ptr_q[PTR_W-1:0]].rec;
  assign wr.dat_strb  = '1;
  assign wr.dat_last  = dat_final;
  assign dat_fire     = wr.dat_valid && wr.dat_ready;

  // ===========================================================================
  // Responses
  // ===========================================================================
  // A burst completes when its response is OKAY and it starts at the queue's
  // CQ_PROD. A burst behind a failed one of its queue fails as well, so the
  // retire point rewrites every record from the first failed one.
  logic          [BURST_W-1:0] rsp_length;
  logic          [  QID_W-1:0] rsp_queue;
  logic          [  GRP_W-1:0] rsp_group;
  logic          [ RIDX_W-1:0] rsp_index;
  logic          [ RIDX_W-1:0] cq_prod_q  [NUM_QUEUES];
  logic                        rsp;
  logic                        rsp_ok;
  logic          [  DEPTH-1:0] failed_q;
  status_count_t               rsp_counts;

  assign rsp    = rst_ni && wr.rsp_valid;
  assign rsp_ok = rsp && !wr.rsp_err && (rsp_index == cq_prod_q[rsp_queue]);

  // The burst that the next response answers, and its first record, are
  // read into registers a cycle ahead. A response comes at least three
  // cycles after its burst was queued, so the copy is always current.
  logic [  PTR_W:0] rsp_ptr_next;
  logic [  PTR_W:0] burst_rsp_next;
  logic [PTR_W-1:0] rsp_slot;
  logic [PTR_W-1:0] rsp_entry;

  assign rsp_ptr_next   = rsp_ptr_q + (rsp ? (PTR_W + 1)'(rsp_length) : '0);
  assign burst_rsp_next = burst_rsp_q + (PTR_W + 1)'(rsp);
  assign rsp_slot       = rsp_ptr_next[PTR_W-1:0];
  assign rsp_entry      = burst_rsp_next[PTR_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_length <= '0;
      rsp_queue  <= '0;
      rsp_group  <= '0;
      rsp_index  <= '0;
      for (int unsigned s = 0; s < STATUSES; s++) rsp_counts[s] <= '0;
    end else begin
      rsp_length <= burst_q[rsp_entry].length;
      rsp_queue  <= slot_q[rsp_slot].rec.queue[QID_W-1:0];
      rsp_group  <= slot_q[rsp_slot].group;
      rsp_index  <= slot_q[rsp_slot].rec.ring_idx;
      for (int unsigned s = 0; s < STATUSES; s++) begin
        rsp_counts[s] <= burst_q[rsp_entry].counts[s*BURST_W+:BURST_W];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_ptr_q   <= '0;
      dat_ptr_q   <= '0;
      rsp_ptr_q   <= '0;
      burst_acc_q <= '0;
      burst_req_q <= '0;
      burst_dat_q <= '0;
      burst_rsp_q <= '0;
      dat_beat_q  <= '0;
    end else begin
      if (accept) acc_ptr_q <= acc_ptr_q + 1'b1;
      if (push) burst_acc_q <= burst_acc_q + 1'b1;
      if (req_fire) burst_req_q <= burst_req_q + 1'b1;
      if (dat_fire) begin
        dat_ptr_q  <= dat_ptr_q + 1'b1;
        dat_beat_q <= dat_final ? '0 : dat_beat_q + 1'b1;
        if (dat_final) burst_dat_q <= burst_dat_q + 1'b1;
      end
      if (rsp) begin
        rsp_ptr_q   <= rsp_ptr_next;
        burst_rsp_q <= burst_rsp_next;
      end
    end
  end

  // failed flag of every slot of the answered burst
  for (genvar i = 0; i < DEPTH; i++) begin : g_slot
    logic [PTR_W:0] offset;

    assign offset = {1'b0, PTR_W'(unsigned'(i)) - rsp_ptr_q[PTR_W-1:0]};

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        failed_q[i] <= 1'b0;
      end else if (rsp && (offset < (PTR_W + 1)'(rsp_length))) begin
        failed_q[i] <= !rsp_ok;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_ff @(posedge clk_i) begin
      if (!rst_ni || cq.ring_clear[q]) begin
        cq_prod_q[q] <= '0;
      end else if (rsp_ok && rsp_queue == QID_W'(unsigned'(q))) begin
        cq_prod_q[q] <= cq_prod_q[q] + RIDX_W'(rsp_length);
      end
    end

    assign cq.cq_prod[q] = cq_prod_q[q];
  end

  // ===========================================================================
  // Done pulses
  // ===========================================================================
  // One record a cycle goes back to the retire point after its burst's
  // response, and its slot is freed.
  logic                done_q;
  logic [JOB_ID_W:0]   done_job_id_q;
  logic                done_err_q;
  logic                done_next;

  assign done_next = (done_ptr_q != rsp_ptr_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_ptr_q    <= '0;
      done_q        <= 1'b0;
      done_job_id_q <= '0;
      done_err_q    <= 1'b0;
    end else begin
      done_q <= done_next;
      if (done_next) begin
        done_ptr_q    <= done_ptr_q + 1'b1;
        done_job_id_q <= slot_q[done_ptr_q[PTR_W-1:0]].job_id;
        done_err_q    <= failed_q[done_ptr_q[PTR_W-1:0]];
      end
    end
  end

  assign cpl.done        = done_q;
  assign cpl.done_job_id = done_job_id_q;
  assign cpl.done_err    = done_err_q;

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  // A signal wins over an acknowledge in the same cycle.
  logic [IRQ_GROUPS-1:0] signal;
  logic [IRQ_GROUPS-1:0] pending_q;
  logic                  err_pending_q;
  logic [IRQ_GROUPS-1:0] irq_q;
  logic                  irq_err_q;
  logic                  log_added;

  for (genvar g = 0; g < IRQ_GROUPS; g++) begin : g_group
    mrn_cpl_coal #(
      .BURST_W(BURST_W)
    ) u_coal (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .count_valid_i(rsp_ok && (rsp_group == GRP_W'(unsigned'(g)))),
      .count_i      (rsp_length),
      .threshold_i  (cq.coal_count[g]),
      .timer_i      (cq.coal_timer[g]),
      .signal_o     (signal[g])
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        pending_q[g] <= 1'b0;
      end else if (signal[g]) begin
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q     <= '0;
      irq_err_q <= 1'b0;
    end else begin
      irq_q     <= pending_q & cq.irq_enable;
      irq_err_q <= err_pending_q && cq.err_irq_enable;
    end
  end

  assign cq.irq_pending     = pending_q;
  assign cq.err_irq_pending = err_pending_q;
  assign irq_o              = rst_ni ? irq_q : '0;
  assign irq_err_o          = rst_ni && irq_err_q;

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
  // Statistics
  // ===========================================================================
  logic axi_rd_err;
  logic axi_wr_err;
  logic axi_cpl_err;

  assign axi_rd_err  = err_dma.valid && (err_dma.entry.code == ERR_AXI_READ);
  assign axi_wr_err  = err_dma.valid && (err_dma.entry.code == ERR_AXI_WRITE);
  assign axi_cpl_err = err_dma.valid && (err_dma.entry.code == ERR_CPL_WRITE);

  mrn_cpl_stat #(
    .BURST_W(BURST_W)
  ) u_stat (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .cpl_valid_i  (rsp_ok),
    .cpl_queue_i  (rsp_queue),
    .cpl_count_i  (rsp_counts),
    .eng_report_i (stat.eng_report),
    .eng_cycles_i (stat.eng_cycles),
    .axi_rd_err_i (axi_rd_err),
    .axi_wr_err_i (axi_wr_err),
    .axi_cpl_err_i(axi_cpl_err),
    .upset_i      (cq.upset),
    .clear_i      (cq.stat_clear),
    .rd_i         (cq.stat_rd),
    .addr_i       (cq.stat_addr),
    .rdata_o      (cq.stat_rdata)
  );

  logic unused_cq;
  always_comb begin
    unused_cq = 1'b0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) unused_cq = unused_cq ^ (^cq.cq_cons[q]);
    unused_cq = unused_cq ^ (^cpl.rec.ring_idx[RIDX_W-1:SLOT_W]) ^ (^cpl.rec.queue);
  end

endmodule
