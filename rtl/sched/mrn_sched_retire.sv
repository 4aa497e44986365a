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

  // ---------------------------------------------------------------------------
  // One-hot helpers
  // ---------------------------------------------------------------------------
  // every bit at or above the lowest set bit, as a log-depth prefix OR
  function automatic logic [NQ-1:0] at_or_above(logic [NQ-1:0] mask);
    logic [NQ-1:0] spread;
    spread = mask;
    for (int unsigned step = 1; step < NQ; step = step * 2) spread = spread | (spread << step);
    return spread;
  endfunction

  function automatic logic [NQ-1:0] lowest_one(logic [NQ-1:0] mask);
    return mask & ~(at_or_above(mask) << 1);
  endfunction

  // ===========================================================================
  // Inputs
  // ===========================================================================
  // The allocation is taken a cycle late, which keeps the fetch pick out of
  // the list updates. A new entry is in FETCH for several cycles, so the
  // lists always hold it before it can be ready.
  logic          alloc_q;
  logic [QW-1:0] alloc_queue_q;
  logic [JW-1:0] alloc_entry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q       <= 1'b0;
      alloc_queue_q <= '0;
      alloc_entry_q <= '0;
    end else begin
      alloc_q       <= alloc_i;
      alloc_queue_q <= alloc_queue_i;
      alloc_entry_q <= alloc_entry_i;
    end
  end

  logic [QW-1:0] done_queue;
  logic [NQ-1:0] alloc_hit;
  logic [NQ-1:0] done_hit;
  logic [NQ-1:0] free_hit;
  logic [NQ-1:0] fail_hit;

  assign done_queue = ent_queue_i[cpl_done_id_i];

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      alloc_hit[q] = alloc_q && (alloc_queue_q == QW'(q));
      done_hit[q]  = cpl_done_i && (done_queue == QW'(q));
      free_hit[q]  = done_hit[q] && !cpl_done_err_i;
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
  logic [CNT_W-1:0] flight_q [NQ];
  logic [JW-1:0]    next_q   [JE];

  logic [NQ-1:0]    fire;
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
                       (fire[q] && (unsent_q[q] == CNT_W'(1'b1))));
    end
  end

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
        count_q[q]  <= count_q[q] + CNT_W'(alloc_hit[q]) - CNT_W'(free_hit[q]);
        flight_q[q] <= flight_q[q] + CNT_W'(fire[q]) - CNT_W'(done_hit[q]);

        if (free_hit[q]) head_q[q] <= next_q[head_q[q]];
        if (alloc_hit[q]) begin
          tail_q[q] <= alloc_entry_q;
          if (refill[q]) head_q[q] <= alloc_entry_q;
        end

        // send order, rewound to the oldest record by a failed write
        if (fail_hit[q]) begin
          send_q[q]   <= head_q[q];
          unsent_q[q] <= count_q[q] + CNT_W'(alloc_hit[q]);
        end else begin
          unsent_q[q] <= unsent_q[q] + CNT_W'(alloc_hit[q]) - CNT_W'(fire[q]);
          if (fire[q]) send_q[q] <= next_q[send_q[q]];
          if (send_refill[q]) send_q[q] <= alloc_entry_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_q && !refill[alloc_queue_q]) next_q[tail_q[alloc_queue_q]] <= alloc_entry_q;
  end

  // a job still counts while its allocation waits in the input register
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) inflight_o[q] = count_q[q] + CNT_W'(alloc_hit[q]);
  end

  // ===========================================================================
  // Offers
  // ===========================================================================
  // Each queue offers the record at its send pointer from a register. A
  // queue that is picked offers the record after it in the next cycle, so a
  // queue's ready records leave back to back. The oldest record of a queue
  // is offered only while none of the queue is in flight, which holds a
  // record rewound by a failed write until every result before it is back.
  logic [JE-1:0] after_ready;
  logic [NQ-1:0] offer;
  logic [NQ-1:0] cand_q;

  always_comb begin
    for (int unsigned e = 0; e < JE; e++) after_ready[e] = ready_vec_i[next_q[e]];
    for (int unsigned q = 0; q < NQ; q++) begin
      if (fire[q]) begin
        offer[q] = (unsent_q[q] > CNT_W'(1'b1)) && after_ready[send_q[q]];
      end else begin
        offer[q] = (unsent_q[q] != '0) && ready_vec_i[send_q[q]] &&
                   ((send_q[q] != head_q[q]) || (flight_q[q] == '0));
      end
      offer[q] = offer[q] && !cpl_stopped_i[q] && !fail_hit[q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) cand_q <= '0;
    else cand_q <= offer;
  end

  // ===========================================================================
  // Round robin and record register
  // ===========================================================================
  // One-hot search from the queue above the last pick. The pick is the
  // hand-off: the job table marks the entry sent and releases its lock in
  // the same cycle, and the record register takes the entry's record with
  // the COMB_VALID that the release returns.
  logic [NQ-1:0]    mask_q;
  logic [NQ-1:0]    cand_high;
  logic [NQ-1:0]    grant;
  logic             take;
  logic             pick;
  logic [JW-1:0]    pick_entry;
  logic             rec_valid_q;
  logic [JW-1:0]    rec_entry_q;
  logic [GRP_W-1:0] rec_group_q;
  cpl_rec_t         rec_q;

  assign cand_high = cand_q & mask_q;
  assign grant     = (cand_high != '0) ? lowest_one(cand_high) : lowest_one(cand_q);
  assign take      = !rec_valid_q || cpl_ready_i;
  assign pick      = take && (cand_q != '0);
  assign fire      = grant & {NQ{take}};

  always_comb begin
    pick_entry = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (grant[q]) pick_entry = pick_entry | send_q[q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q      <= '1;
      rec_valid_q <= 1'b0;
    end else if (take) begin
      rec_valid_q <= pick;
      if (pick) mask_q <= at_or_above(grant) & ~grant;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      rec_entry_q <= pick_entry;
      rec_group_q <= ent_group_i[pick_entry];
      rec_q       <= ent_rec_i[pick_entry];
    end
  end

  assign send_o       = pick;
  assign send_entry_o = pick_entry;

  assign cpl_valid_o  = rec_valid_q;
  assign cpl_job_id_o = rec_entry_q;
  assign cpl_group_o  = rec_group_q;
  assign cpl_rec_o    = rec_q;

  // ===========================================================================
  // Write results
  // ===========================================================================
  // Only the first failure stops the queue. The records that were in flight
  // behind it fail as well and must not stop it again after a resume.
  logic [NQ-1:0] failed_q;

  assign stop_o = fail_hit & ~failed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      failed_q <= '0;
    end else begin
      failed_q <= (failed_q & ~fire) | fail_hit;
    end
  end

  // The job table takes the results a cycle late. A freed entry is
  // allocated no earlier, and a rewound record is not offered before its
  // entry is DONE again.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_ok_o    <= 1'b0;
      done_err_o   <= 1'b0;
      done_entry_o <= '0;
    end else begin
      done_ok_o    <= cpl_done_i && !cpl_done_err_i;
      done_err_o   <= cpl_done_i && cpl_done_err_i;
      done_entry_o <= cpl_done_id_i;
    end
  end

endmodule
