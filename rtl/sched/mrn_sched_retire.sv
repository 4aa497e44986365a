// =============================================================================
// mrn_sched_retire.sv
// Retire point, per-queue record order and hand-off
// =============================================================================

module mrn_sched_retire
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1,
  localparam int unsigned CNT_W = $clog2(JE + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,

  // job order per queue
  input  logic             alloc_i,
  input  logic [QW-1:0]    alloc_queue_i,
  input  logic [JW-1:0]    alloc_entry_i,

  // job table view
  input  logic [JE-1:0]    ready_vec_i,
  input  logic [QW-1:0]    ent_queue_i [JE],
  input  cpl_rec_t         ent_rec_i   [JE],
  input  logic [GRP_W-1:0] ent_group_i [JE],
  input  logic [NQ-1:0]    cpl_stopped_i,

  // completion hand-off
  output logic             cpl_valid_o,
  input  logic             cpl_ready_i,
  output logic [JW-1:0]    cpl_job_id_o,
  output logic [GRP_W-1:0] cpl_group_o,
  output cpl_rec_t         cpl_rec_o,
  input  logic             cpl_done_i,
  input  logic [JW-1:0]    cpl_done_id_i,
  input  logic             cpl_done_err_i,

  // table updates and queue state
  output logic             send_o,
  output logic [JW-1:0]    send_entry_o,
  output logic             done_ok_o,
  output logic             done_err_o,
  output logic [JW-1:0]    done_entry_o,
  output logic [NQ-1:0]    stop_o,
  output logic [CNT_W-1:0] inflight_o  [NQ]
);

  logic [JW-1:0]    head_q   [NQ];
  logic [JW-1:0]    tail_q   [NQ];
  logic [JW-1:0]    send_q   [NQ];
  logic [CNT_W-1:0] count_q  [NQ];
  logic [CNT_W-1:0] unsent_q [NQ];
  logic [CNT_W-1:0] flight_q [NQ];
  logic [JW-1:0]    next_q   [JE];

  logic [NQ-1:0]    cand;
  logic [QW-1:0]    rr_ptr_q;
  logic [QW-1:0]    pick_queue;
  logic             take;
  logic             rec_valid_q;
  logic [JW-1:0]    rec_entry_q;
  logic [GRP_W-1:0] rec_group_q;
  cpl_rec_t         rec_q;

  logic [QW-1:0]    done_queue;
  logic             free_fire;
  logic             refill;
  logic             send_refill;

  // ---------------------------------------------------------------------------
  // Round-robin pick, first set bit at or above ptr
  // ---------------------------------------------------------------------------
  function automatic logic [QW-1:0] rr_pick(logic [NQ-1:0] mask, logic [QW-1:0] ptr);
    logic [QW-1:0] first_any;
    logic [QW-1:0] first_hi;
    logic          found_any;
    logic          found_hi;
    first_any = '0;
    first_hi  = '0;
    found_any = 1'b0;
    found_hi  = 1'b0;
    for (int unsigned i = 0; i < NQ; i++) begin
      if (mask[i] && !found_any) begin
        first_any = QW'(i);
        found_any = 1'b1;
      end
      if (mask[i] && !found_hi && (i >= 32'(ptr))) begin
        first_hi = QW'(i);
        found_hi = 1'b1;
      end
    end
    return found_hi ? first_hi : first_any;
  endfunction

  // ===========================================================================
  // Record choice
  // ===========================================================================
  // Records of a queue leave back to back, with no wait for the write result
  // of the one before. After a failed write the queue starts again from its
  // oldest record, which is sent only once every record of the queue still
  // in flight has its result, because mrn_cpl fails all of those.
  //
  // The offers are registered. A queue that sends or gets a failed result in
  // a cycle offers nothing in the next, so a registered offer always names
  // the record at the send pointer. A record chosen in the cycle of a failure
  // still leaves and fails in mrn_cpl.
  logic [NQ-1:0] offer;
  logic [NQ-1:0] cand_q;

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      offer[q] = (unsent_q[q] != '0) && ready_vec_i[send_q[q]] && !cpl_stopped_i[q] &&
                 ((send_q[q] != head_q[q]) || (flight_q[q] == '0));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        cand_q[q] <= offer[q] && !(send_o && (pick_queue == QW'(q))) &&
                     !(done_err_o && (done_queue == QW'(q))) && !stop_o[q];
      end
    end
  end

  assign cand         = cand_q;
  assign pick_queue   = rr_pick(cand, rr_ptr_q);
  assign take         = !rec_valid_q || cpl_ready_i;
  assign send_o       = take && (cand != '0);
  assign send_entry_o = send_q[pick_queue];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rr_ptr_q    <= '0;
    end else if (take) begin
      rec_valid_q <= send_o;
      if (send_o) rr_ptr_q <= (32'(pick_queue) == NQ - 1) ? '0 : pick_queue + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_o) begin
      rec_entry_q <= send_entry_o;
      rec_group_q <= ent_group_i[send_entry_o];
      rec_q       <= ent_rec_i[send_entry_o];
    end
  end

  assign cpl_valid_o  = rec_valid_q;
  assign cpl_job_id_o = rec_entry_q;
  assign cpl_group_o  = rec_group_q;
  assign cpl_rec_o    = rec_q;

  // ===========================================================================
  // Record written or failed
  // ===========================================================================
  assign done_queue   = ent_queue_i[cpl_done_id_i];
  assign done_ok_o    = cpl_done_i && !cpl_done_err_i;
  assign done_err_o   = cpl_done_i && cpl_done_err_i;
  assign done_entry_o = cpl_done_id_i;
  assign free_fire    = done_ok_o;

  // Only the first failure stops the queue. The records that were in flight
  // behind it fail as well and must not stop it again after a resume.
  logic [NQ-1:0] failed_q;

  always_comb begin
    stop_o = '0;
    if (done_err_o && !failed_q[done_queue]) stop_o[done_queue] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      failed_q <= '0;
    end else begin
      if (send_o) failed_q[pick_queue] <= 1'b0;
      if (done_err_o) failed_q[done_queue] <= 1'b1;
    end
  end

  // ===========================================================================
  // Jobs in flight per queue, in index order
  // ===========================================================================
  // An allocation that finds the list empty, or emptied by a free in the same
  // cycle, becomes the new head.
  assign refill = alloc_i && ((count_q[alloc_queue_i] == '0) ||
                  (free_fire && (done_queue == alloc_queue_i) &&
                   (count_q[alloc_queue_i] == CNT_W'(1'b1))));

  // An allocation that finds no unsent record, or the last one leaving in
  // this cycle, becomes the next record to send.
  assign send_refill = alloc_i && ((unsent_q[alloc_queue_i] == '0) ||
                       (send_o && (pick_queue == alloc_queue_i) &&
                        (unsent_q[alloc_queue_i] == CNT_W'(1'b1))));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        head_q[q]   <= '0;
        tail_q[q]   <= '0;
        send_q[q]   <= '0;
        count_q[q]  <= '0;
        unsent_q[q] <= '0;
        flight_q[q] <= '0;
      end
    end else begin
      for (int unsigned q = 0; q < NQ; q++) begin
        count_q[q] <= count_q[q]
                    + CNT_W'(alloc_i && (alloc_queue_i == QW'(q)))
                    - CNT_W'(free_fire && (done_queue == QW'(q)));
        flight_q[q] <= flight_q[q]
                     + CNT_W'(send_o && (pick_queue == QW'(q)))
                     - CNT_W'(cpl_done_i && (done_queue == QW'(q)));
        if (free_fire && (done_queue == QW'(q))) head_q[q] <= next_q[head_q[q]];
        if (alloc_i && (alloc_queue_i == QW'(q))) begin
          tail_q[q] <= alloc_entry_i;
          if (refill) head_q[q] <= alloc_entry_i;
        end

        // send order, rewound to the oldest record by a failed write
        if (done_err_o && (done_queue == QW'(q))) begin
          send_q[q]   <= head_q[q];
          unsent_q[q] <= count_q[q] + CNT_W'(alloc_i && (alloc_queue_i == QW'(q)));
        end else begin
          unsent_q[q] <= unsent_q[q]
                       + CNT_W'(alloc_i && (alloc_queue_i == QW'(q)))
                       - CNT_W'(send_o && (pick_queue == QW'(q)));
          if (send_o && (pick_queue == QW'(q))) send_q[q] <= next_q[send_q[q]];
          if (alloc_i && (alloc_queue_i == QW'(q)) && send_refill) send_q[q] <= alloc_entry_i;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i && !refill) next_q[tail_q[alloc_queue_i]] <= alloc_entry_i;
  end

  assign inflight_o = count_q;

endmodule
