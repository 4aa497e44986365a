// =============================================================================
// mrn_sched_retire_order.sv
// Retire point's per-queue record order and write results
// =============================================================================

module mrn_sched_retire_order
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1,
  localparam int unsigned CNT_W = $clog2(JE + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // job order per queue
  input  logic              alloc_i,
  input  logic [QW-1:0]     alloc_queue_i,
  input  logic [JW-1:0]     alloc_entry_i,
  input  logic [QW-1:0]     ent_queue_i    [JE],

  // records picked at the retire point
  input  logic [NQ-1:0]     queue_fire_i,
  input  logic [NQ-1:0]     table_fire_i,

  // write results
  input  logic              cpl_done_i,
  input  logic [JW:0]       cpl_done_id_i,
  input  logic              cpl_done_err_i,

  // lists for the offers
  output logic [NQ-1:0]     alloc_hit_o,
  output logic [NQ-1:0]     fail_hit_o,
  output logic [JW-1:0]     head_o         [NQ],
  output logic [JW-1:0]     send_ptr_o     [NQ],
  output logic [CNT_W-1:0]  unsent_o       [NQ],
  output logic [RIDX_W-1:0] flight_count_o [NQ],
  output logic [JW-1:0]     next_o         [JE],

  // table updates and queue state
  output logic              done_ok_o,
  output logic              done_err_o,
  output logic [JW-1:0]     done_entry_o,
  output logic [NQ-1:0]     stop_o,
  output logic [CNT_W-1:0]  inflight_o     [NQ],
  output logic [NQ-1:0]     flight_o,
  output logic              tag_ok_o,
  output logic [QW-1:0]     tag_ok_queue_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  // ===========================================================================
  // Inputs
  // ===========================================================================
  // The allocation is taken a cycle late, which keeps the fetch pick out of
  // the list updates. A new entry is in FETCH for several cycles, so the
  // lists always hold it before it can be ready.
  logic          alloc_q;
  logic [QW-1:0] alloc_queue_q;
  logic [JW-1:0] alloc_entry_q;
  logic          alloc_upset;
  logic          alloc_queue_upset;
  logic          alloc_entry_upset;

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE ('0)
  ) u_alloc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (alloc_i),
    .q_o    (alloc_q),
    .upset_o(alloc_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (QW),
    .RESET_VALUE ('0)
  ) u_alloc_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (alloc_queue_i),
    .q_o    (alloc_queue_q),
    .upset_o(alloc_queue_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (JW),
    .RESET_VALUE ('0)
  ) u_alloc_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (alloc_entry_i),
    .q_o    (alloc_entry_q),
    .upset_o(alloc_entry_upset)
  );

  // A write result of a tag record names its queue in place of an entry.
  logic          done_tag;
  logic [JW-1:0] done_entry;
  logic [QW-1:0] done_queue;
  logic [NQ-1:0] alloc_hit;
  logic [NQ-1:0] done_hit;
  logic [NQ-1:0] free_hit;
  logic [NQ-1:0] fail_hit;

  assign done_tag   = cpl_done_id_i[JW];
  assign done_entry = cpl_done_id_i[JW-1:0];
  assign done_queue = done_tag ? done_entry[QW-1:0] : ent_queue_i[done_entry];

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      alloc_hit[q] = alloc_q && (alloc_queue_q == QW'(q));
      done_hit[q]  = cpl_done_i && (done_queue == QW'(q));
      free_hit[q]  = done_hit[q] && !done_tag && !cpl_done_err_i;
      fail_hit[q]  = done_hit[q] && cpl_done_err_i;
    end
  end

  // ===========================================================================
  // Per-queue lists
  // ===========================================================================
  logic [JW-1:0]    head_q   [NQ];
  logic [JW-1:0]    tail_q   [NQ];
  logic [JW-1:0]    send_q   [NQ];
  logic [CNT_W-1:0] count_q  [NQ];
  logic [CNT_W-1:0] unsent_q [NQ];
  logic [RIDX_W-1:0] flight_q [NQ];
  logic [JW-1:0]    next_q   [JE];
  logic [JW-1:0]    head_d   [NQ];
  logic [JW-1:0]    tail_d   [NQ];
  logic [JW-1:0]    send_d   [NQ];
  logic [CNT_W-1:0] count_d  [NQ];
  logic [CNT_W-1:0] unsent_d [NQ];
  logic [RIDX_W-1:0] flight_d [NQ];
  logic [JE-1:0]    next_write;
  logic [NQ-1:0]    refill;
  logic [NQ-1:0]    send_refill;

  // An allocation that finds the list empty, or emptied by a free in the same
  // cycle, becomes the new head. One that finds no unsent record, or the last
  // one leaving in this cycle, becomes the next record to send.
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      refill[q]      = alloc_hit[q] && ((count_q[q] == '0) ||
                       (free_hit[q] && (count_q[q] == CNT_W'(1'b1))));
      send_refill[q] = alloc_hit[q] && ((unsent_q[q] == '0) ||
                       (table_fire_i[q] && (unsent_q[q] == CNT_W'(1'b1))));
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      count_d[q]  = count_q[q] + CNT_W'(alloc_hit[q]) - CNT_W'(free_hit[q]);
      flight_d[q] = flight_q[q] + RIDX_W'(queue_fire_i[q]) - RIDX_W'(done_hit[q]);
      head_d[q]   = head_q[q];
      tail_d[q]   = tail_q[q];

      if (free_hit[q]) head_d[q] = next_q[head_q[q]];
      if (alloc_hit[q]) begin
        tail_d[q] = alloc_entry_q;
        if (refill[q]) head_d[q] = alloc_entry_q;
      end

      // send order, rewound to the oldest record by a failed write
      send_d[q] = send_q[q];
      if (fail_hit[q]) begin
        send_d[q]   = head_q[q];
        unsent_d[q] = count_q[q] + CNT_W'(alloc_hit[q]);
      end else begin
        unsent_d[q] = unsent_q[q] + CNT_W'(alloc_hit[q]) - CNT_W'(table_fire_i[q]);
        if (table_fire_i[q]) send_d[q] = next_q[send_q[q]];
        if (send_refill[q]) send_d[q] = alloc_entry_q;
      end
    end
  end

  logic [NQ-1:0] head_upset;
  logic [NQ-1:0] tail_upset;
  logic [NQ-1:0] send_upset;
  logic [NQ-1:0] count_upset;
  logic [NQ-1:0] unsent_upset;
  logic [NQ-1:0] flight_upset;
  logic [JE-1:0] next_upset;

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    mrn_tmr_reg #(
      .WIDTH       (JW),
      .RESET_VALUE ('0)
    ) u_head (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (head_d[q]),
      .q_o    (head_q[q]),
      .upset_o(head_upset[q])
    );

    mrn_tmr_reg #(
      .WIDTH       (JW),
      .RESET_VALUE ('0)
    ) u_tail (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (tail_d[q]),
      .q_o    (tail_q[q]),
      .upset_o(tail_upset[q])
    );

    mrn_tmr_reg #(
      .WIDTH       (JW),
      .RESET_VALUE ('0)
    ) u_send (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (send_d[q]),
      .q_o    (send_q[q]),
      .upset_o(send_upset[q])
    );

    mrn_tmr_reg #(
      .WIDTH       (CNT_W),
      .RESET_VALUE ('0)
    ) u_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (count_d[q]),
      .q_o    (count_q[q]),
      .upset_o(count_upset[q])
    );

    mrn_tmr_reg #(
      .WIDTH       (CNT_W),
      .RESET_VALUE ('0)
    ) u_unsent (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (unsent_d[q]),
      .q_o    (unsent_q[q]),
      .upset_o(unsent_upset[q])
    );

    mrn_tmr_reg #(
      .WIDTH       (RIDX_W),
      .RESET_VALUE ('0)
    ) u_flight (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (flight_d[q]),
      .q_o    (flight_q[q]),
      .upset_o(flight_upset[q])
    );
  end

  // links, written at the tail of the allocating queue
  always_comb begin
    for (int unsigned e = 0; e < JE; e++) begin
      next_write[e] = alloc_q && !refill[alloc_queue_q] && (tail_q[alloc_queue_q] == JW'(e));
    end
  end

  for (genvar e = 0; e < JE; e++) begin : g_link
    mrn_tmr_reg #(
      .WIDTH     (JW),
      .HAS_RESET (1'b0)
    ) u_next (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (next_write[e]),
      .d_i    (alloc_entry_q),
      .q_o    (next_q[e]),
      .upset_o(next_upset[e])
    );
  end

  // a job still counts while its allocation waits in the input register
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      inflight_o[q] = count_q[q] + CNT_W'(alloc_hit[q]);
      flight_o[q]   = (flight_q[q] != '0);
    end
  end

  assign alloc_hit_o    = alloc_hit;
  assign fail_hit_o     = fail_hit;
  assign head_o         = head_q;
  assign send_ptr_o     = send_q;
  assign unsent_o       = unsent_q;
  assign flight_count_o = flight_q;
  assign next_o         = next_q;

  // ===========================================================================
  // Write results
  // ===========================================================================
  // Only the first failure stops the queue. The records that were in flight
  // behind it fail as well and must not stop it again after a resume.
  logic [NQ-1:0] failed_q;

  assign stop_o = fail_hit & ~failed_q;

  logic failed_upset;

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('0)
  ) u_failed (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    ((failed_q & ~queue_fire_i) | fail_hit),
    .q_o    (failed_q),
    .upset_o(failed_upset)
  );

  // The job table takes the results a cycle late. A freed entry is
  // allocated no earlier, and a rewound record is not offered before its
  // entry is DONE again.
  logic done_ok_upset;
  logic done_err_upset;
  logic done_entry_upset;

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_done_ok (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (cpl_done_i && !done_tag && !cpl_done_err_i),
    .q_o    (done_ok_o),
    .upset_o(done_ok_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_done_err (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (cpl_done_i && !done_tag && cpl_done_err_i),
    .q_o    (done_err_o),
    .upset_o(done_err_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (JW),
    .RESET_VALUE ('0)
  ) u_done_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (done_entry),
    .q_o    (done_entry_o),
    .upset_o(done_entry_upset)
  );

  assign tag_ok_o       = cpl_done_i && done_tag && !cpl_done_err_i;
  assign tag_ok_queue_o = done_entry[QW-1:0];

  // ===========================================================================
  // Upsets
  // ===========================================================================
  assign upset_o = alloc_upset || alloc_queue_upset || alloc_entry_upset ||
                   (head_upset != '0) || (tail_upset != '0) || (send_upset != '0) ||
                   (count_upset != '0) || (unsent_upset != '0) || (flight_upset != '0) ||
                   (next_upset != '0) || failed_upset || done_ok_upset || done_err_upset ||
                   done_entry_upset;

endmodule
