// =============================================================================
// mrn_sched_table_field.sv
// Job table per-entry fields and same-queue matrix
// =============================================================================

module mrn_sched_table_field
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_sched_table_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // allocation and capture
  input  logic                alloc_i,
  input  logic [QW-1:0]       alloc_queue_i,
  input  logic [RIDX_W-1:0]   alloc_idx_i,
  input  logic                alloc_dec_i,
  input  logic [JW-1:0]       free_entry_i,
  input  logic                cap_fire_i,
  input  logic [JW-1:0]       cap_entry_i,
  input  job_t                cap_job_i,
  input  status_e             cap_status_i,

  // status events
  input  ent_state_e          state_i       [JE],
  input  logic                main_hit_i    [JE],
  input  logic                rrec_hit_i    [JE],
  input  status_e             merged_i      [JE],
  input  logic [METRIC_W-1:0] main_metric_i [JE],
  input  logic [CYCLE_W-1:0]  main_cycles_i [JE],
  input  logic                lock_bad_i,
  input  logic [JW-1:0]       acq_entry_i,
  input  logic [NQ-1:0]       abort_mark_i,
  input  logic [JE-1:0]       sent_i,

  // entry fields
  output logic [RIDX_W-1:0]   ring_idx_o    [JE],
  output logic [QW-1:0]       queue_o       [JE],
  output logic                cnt_dec_o     [JE],
  output status_e             status_o      [JE],
  output logic [METRIC_W-1:0] metric_o      [JE],
  output logic [CYCLE_W-1:0]  cycles_o      [JE],
  output logic [TAG_W-1:0]    tag_o         [JE],
  output logic [GEN_W-1:0]    gen_o         [JE],
  output logic [GRP_W-1:0]    group_o       [JE],
  output logic                op_dec_o      [JE],
  output logic [CBUF_W-1:0]   cbuf_o        [JE],
  output logic [JE-1:0]       cbuf_ok_o,
  output logic                cfirst_o      [JE],
  output logic                clast_o       [JE],
  output logic [JE-1:0]       same_o        [JE],

  // entry flags
  output logic [JE-1:0]       aborted_o,
  output logic [JE-1:0]       comb_need_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  logic [RIDX_W-1:0]   ring_idx_q  [JE];
  logic [QW-1:0]       queue_q     [JE];
  logic                cnt_dec_q   [JE];
  status_e             status_q    [JE];
  logic [METRIC_W-1:0] metric_q    [JE];
  logic [CYCLE_W-1:0]  cycles_q    [JE];
  logic [TAG_W-1:0]    tag_q       [JE];
  logic [GEN_W-1:0]    gen_q       [JE];
  logic [GRP_W-1:0]    group_q     [JE];
  logic                op_dec_q    [JE];
  logic                comb_q      [JE];
  logic [CBUF_W-1:0]   cbuf_q      [JE];
  logic [JE-1:0]       cbuf_ok_q;
  logic                cfirst_q    [JE];
  logic                clast_q     [JE];
  logic [JE-1:0]       same_q      [JE];

  // ===========================================================================
  // Late allocation
  // ===========================================================================
  // The ring index is written a cycle after the allocation, to keep the
  // entry write enables off the fetch pick. It is read only by the record,
  // many cycles later.
  logic                alloc_late_q;
  logic [JW-1:0]       alloc_entry_q;
  logic [RIDX_W-1:0]   alloc_idx_q;
  logic [2:0]          alloc_upset;

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_alloc_late (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (alloc_i),
    .q_o     (alloc_late_q),
    .upset_o (alloc_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH     (JW),
    .HAS_RESET (1'b0)
  ) u_alloc_entry (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (free_entry_i),
    .q_o     (alloc_entry_q),
    .upset_o (alloc_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH     (RIDX_W),
    .HAS_RESET (1'b0)
  ) u_alloc_idx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (alloc_idx_i),
    .q_o     (alloc_idx_q),
    .upset_o (alloc_upset[2])
  );

  // ===========================================================================
  // Field writes
  // ===========================================================================
  logic [JE-1:0]              ent_alloc;
  logic [JE-1:0]              ent_cap;
  logic [JE-1:0]              ent_report;
  status_e                    status_d    [JE];
  logic [$bits(status_e)-1:0] status_bits [JE];

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      ent_alloc[i]  = alloc_i && (free_entry_i == JW'(i));
      ent_cap[i]    = cap_fire_i && (cap_entry_i == JW'(i));
      ent_report[i] = (state_i[i] == E_RUN) && main_hit_i[i];

      status_d[i] = status_q[i];
      if (ent_alloc[i]) status_d[i] = ST_OK;
      if (ent_cap[i]) status_d[i] = cap_status_i;
      if ((state_i[i] == E_RUN) && (main_hit_i[i] || rrec_hit_i[i])) status_d[i] = merged_i[i];
      if (lock_bad_i && (acq_entry_i == JW'(i))) status_d[i] = status_merge(status_q[i], ST_BAD_DESC);

      // An abort marks every job of the queue whose record was never handed
      // off, and wins over a capture or report in the same cycle.
      if (abort_mark_i[queue_q[i]] && !sent_i[i] &&
          (state_i[i] inside {E_FETCH, E_WAIT, E_RUN, E_DONE})) begin
        status_d[i] = ST_ABORTED;
      end
    end
  end

  // ===========================================================================
  // Per-entry field registers
  // ===========================================================================
  logic [JE-1:0] ring_idx_upset;
  logic [JE-1:0] queue_upset;
  logic [JE-1:0] cnt_dec_upset;
  logic [JE-1:0] status_upset;
  logic [JE-1:0] metric_upset;
  logic [JE-1:0] cycles_upset;
  logic [JE-1:0] tag_upset;
  logic [JE-1:0] gen_upset;
  logic [JE-1:0] group_upset;
  logic [JE-1:0] op_dec_upset;
  logic [JE-1:0] comb_upset;
  logic [JE-1:0] cbuf_upset;
  logic [JE-1:0] cbuf_ok_upset;
  logic [JE-1:0] cfirst_upset;
  logic [JE-1:0] clast_upset;

  for (genvar i = 0; i < JE; i++) begin : g_entry
    // written at allocation
    mrn_tmr_reg #(
      .WIDTH     (RIDX_W),
      .HAS_RESET (1'b0)
    ) u_ring_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (alloc_late_q && (alloc_entry_q == JW'(i))),
      .d_i     (alloc_idx_q),
      .q_o     (ring_idx_q[i]),
      .upset_o (ring_idx_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (QW),
      .HAS_RESET (1'b0)
    ) u_queue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_alloc[i]),
      .d_i     (alloc_queue_i),
      .q_o     (queue_q[i]),
      .upset_o (queue_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_cnt_dec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_alloc[i]),
      .d_i     (alloc_dec_i),
      .q_o     (cnt_dec_q[i]),
      .upset_o (cnt_dec_upset[i])
    );

    // The status holds through d_i with its enable tied high, so it takes a
    // reset, which leaves every copy known after one.
    mrn_tmr_reg #(
      .WIDTH ($bits(status_e))
    ) u_status (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (status_d[i]),
      .q_o     (status_bits[i]),
      .upset_o (status_upset[i])
    );

    assign status_q[i] = status_e'(status_bits[i]);

    mrn_tmr_reg #(
      .WIDTH     (METRIC_W),
      .HAS_RESET (1'b0)
    ) u_metric (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_alloc[i] || ent_report[i]),
      .d_i     (ent_report[i] ? main_metric_i[i] : '0),
      .q_o     (metric_q[i]),
      .upset_o (metric_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (CYCLE_W),
      .HAS_RESET (1'b0)
    ) u_cycles (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_alloc[i] || ent_report[i]),
      .d_i     (ent_report[i] ? main_cycles_i[i] : '0),
      .q_o     (cycles_q[i]),
      .upset_o (cycles_upset[i])
    );

    // written at capture
    mrn_tmr_reg #(
      .WIDTH     (TAG_W),
      .HAS_RESET (1'b0)
    ) u_tag (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.tag),
      .q_o     (tag_q[i]),
      .upset_o (tag_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (GEN_W),
      .HAS_RESET (1'b0)
    ) u_gen (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.gen),
      .q_o     (gen_q[i]),
      .upset_o (gen_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (GRP_W),
      .HAS_RESET (1'b0)
    ) u_group (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.ctx.irq_group[GRP_W-1:0]),
      .q_o     (group_q[i]),
      .upset_o (group_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_op_dec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (op_is_decode(cap_job_i.op)),
      .q_o     (op_dec_q[i]),
      .upset_o (op_dec_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_comb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.ctx.comb_en),
      .q_o     (comb_q[i]),
      .upset_o (comb_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (CBUF_W),
      .HAS_RESET (1'b0)
    ) u_cbuf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.comb_buf),
      .q_o     (cbuf_q[i]),
      .upset_o (cbuf_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_cbuf_ok (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (32'(cap_job_i.comb_buf) < NUM_COMB_BUFS),
      .q_o     (cbuf_ok_q[i]),
      .upset_o (cbuf_ok_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_cfirst (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.comb_first),
      .q_o     (cfirst_q[i]),
      .upset_o (cfirst_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_clast (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.comb_last),
      .q_o     (clast_q[i]),
      .upset_o (clast_upset[i])
    );
  end

  // ===========================================================================
  // Same-queue matrix
  // ===========================================================================
  // same_q marks the entries of one queue, set for both directions one cycle
  // after the allocation, to keep the queue compares off the pick path. A
  // new entry is younger than every entry in use and waits for its capture,
  // so no dispatch choice reads its row or column before then. A stale
  // column written in the cycle of a second allocation is rewritten by that
  // allocation's own update in the next cycle.
  // The late allocation (alloc_late_q, alloc_entry_q) is the one that also
  // writes the ring index.
  logic [QW-1:0] same_queue_q;
  logic [JE-1:0] same_d [JE];
  logic          same_queue_upset;
  logic [JE-1:0] same_upset;

  mrn_tmr_reg #(
    .WIDTH     (QW),
    .HAS_RESET (1'b0)
  ) u_same_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (alloc_queue_i),
    .q_o     (same_queue_q),
    .upset_o (same_queue_upset)
  );

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      same_d[i] = same_q[i];
      if (alloc_entry_q == JW'(i)) begin
        for (int unsigned j = 0; j < JE; j++) same_d[i][j] = (queue_q[j] == same_queue_q);
      end else begin
        same_d[i][alloc_entry_q] = (queue_q[i] == same_queue_q);
      end
    end
  end

  for (genvar i = 0; i < JE; i++) begin : g_same
    mrn_tmr_reg #(
      .WIDTH (JE)
    ) u_same (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (alloc_late_q),
      .d_i     (same_d[i]),
      .q_o     (same_q[i]),
      .upset_o (same_upset[i])
    );
  end

  // ===========================================================================
  // Entry view
  // ===========================================================================
  // An aborted job is never dispatched, and a combining decode waits for its
  // lock.
  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      aborted_o[i]   = (status_q[i] == ST_ABORTED);
      comb_need_o[i] = op_dec_q[i] && comb_q[i];
    end
  end

  assign ring_idx_o = ring_idx_q;
  assign queue_o    = queue_q;
  assign cnt_dec_o  = cnt_dec_q;
  assign status_o   = status_q;
  assign metric_o   = metric_q;
  assign cycles_o   = cycles_q;
  assign tag_o      = tag_q;
  assign gen_o      = gen_q;
  assign group_o    = group_q;
  assign op_dec_o   = op_dec_q;
  assign cbuf_o     = cbuf_q;
  assign cbuf_ok_o  = cbuf_ok_q;
  assign cfirst_o   = cfirst_q;
  assign clast_o    = clast_q;
  assign same_o     = same_q;

  // the snapshot store keeps the rest of the job
  logic unused_job;
  assign unused_job = ^{cap_job_i.job_id, cap_job_i.queue, cap_job_i.ring_idx, cap_job_i.rnti,
                        cap_job_i.a_len, cap_job_i.e_len, cap_job_i.in_addr, cap_job_i.out_addr,
                        cap_job_i.ctx, cap_job_i.engine, cap_job_i.ibuf};

  // ===========================================================================
  // Copy disagreement
  // ===========================================================================
  assign upset_o = |{alloc_upset, ring_idx_upset, queue_upset, cnt_dec_upset, status_upset,
                     metric_upset, cycles_upset, tag_upset, gen_upset, group_upset, op_dec_upset,
                     comb_upset, cbuf_upset, cbuf_ok_upset, cfirst_upset, clast_upset,
                     same_queue_upset, same_upset};

endmodule
