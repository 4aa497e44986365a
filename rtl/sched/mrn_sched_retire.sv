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
  parameter int unsigned SH = 4,
  parameter int unsigned SD = 16,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1,
  localparam int unsigned CNT_W = $clog2(JE + 1),
  localparam int unsigned DW = $clog2(SD),
  localparam int unsigned SW = (SH > 1) ? $clog2(SH) : 1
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

  // tag buffer view
  input  logic [SH-1:0]    share_live_i,
  input  logic [QW-1:0]    share_queue_i  [SH],
  input  logic [DW:0]      share_avail_i  [SH],
  input  logic [SH-1:0]    share_joined_i,
  output logic [SH-1:0]    share_fire_o,
  output logic [SH-1:0]    share_busy_o,
  output logic             tag_hand_o,
  output logic             tag_pick_o,
  input  cpl_rec_t         tag_rec_i,
  input  logic [GRP_W-1:0] tag_group_i,
  input  logic             tag_joined_i,

  // completion hand-off
  output logic             cpl_valid_o,
  input  logic             cpl_ready_i,
  output logic [JW:0]      cpl_job_id_o,
  output logic [GRP_W-1:0] cpl_group_o,
  output cpl_rec_t         cpl_rec_o,
  output logic             cpl_joined_o,
  input  logic             cpl_done_i,
  input  logic [JW:0]      cpl_done_id_i,
  input  logic             cpl_done_err_i,

  // table updates and queue state
  output logic             send_o,
  output logic [JW-1:0]    send_entry_o,
  output logic             done_ok_o,
  output logic             done_err_o,
  output logic [JW-1:0]    done_entry_o,
  output logic [NQ-1:0]    stop_o,
  output logic [CNT_W-1:0] inflight_o  [NQ],
  output logic [NQ-1:0]    flight_o,
  output logic             tag_ok_o,
  output logic [QW-1:0]    tag_ok_queue_o,

  // copies that disagree in this cycle
  output logic upset_o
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

  logic [NQ-1:0]    fire;
  logic [NQ-1:0]    queue_fire;
  logic [NQ-1:0]    table_fire;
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
                       (table_fire[q] && (unsent_q[q] == CNT_W'(1'b1))));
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
        flight_q[q] <= flight_q[q] + RIDX_W'(queue_fire[q]) - RIDX_W'(done_hit[q]);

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
          unsent_q[q] <= unsent_q[q] + CNT_W'(alloc_hit[q]) - CNT_W'(table_fire[q]);
          if (table_fire[q]) send_q[q] <= next_q[send_q[q]];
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
    for (int unsigned q = 0; q < NQ; q++) begin
      inflight_o[q] = count_q[q] + CNT_W'(alloc_hit[q]);
      flight_o[q]   = (flight_q[q] != '0);
    end
  end

  // ===========================================================================
  // Offers
  // ===========================================================================
  // Each queue offers the record at its send pointer from a register. A
  // queue that is picked offers the record after it in the next cycle, so a
  // queue's ready records leave back to back. The oldest record of a queue
  // is offered only while none of the queue is in flight, which holds a
  // record rewound by a failed write until every result before it is back.
  //
  // Once a queue has no record left in the table to hand off, it offers the
  // oldest record of its share of the tag buffer whose read has fully
  // arrived. A record that is not the last of its read keeps the pick on its
  // share for the next cycle (chain_q), so the records of a read leave back
  // to back, also past a stop of the queue.
  logic [JE-1:0]    after_ready;
  logic [NQ-1:0]    offer;
  logic [NQ-1:0]    table_offer;
  logic [NQ-1:0]    table_ok;
  logic [NQ-1:0]    table_offer_fired;
  logic [NQ-1:0]    table_offer_idle;
  logic [SH-1:0]    share_fail;
  logic [SH-1:0]    share_base;
  logic [SH-1:0]    share_offer_fired;
  logic [SH-1:0]    share_offer_idle;
  logic [NQ-1:0]    share_sel [SH];
  logic [NQ-1:0]    share_pick_case [SH+1];
  logic [NQ-1:0][SW-1:0] share_index_case [SH+1];
  logic [NQ-1:0]    share_pick;
  logic [SW-1:0]    share_index [NQ];
  logic [NQ-1:0]    cand_q;
  logic [NQ-1:0]    cand_share_q;
  logic [SW-1:0]    cand_index_q [NQ];
  logic [NQ-1:0]    table_empty;
  logic [SH-1:0]    fire_share;
  logic             chain_q;
  logic [SH-1:0]    chain_share_q;
  logic [NQ-1:0]    chain_queue_q;
  logic             take_pick;
  logic [NQ-1:0]    mask_q;
  logic [NQ-1:0]    cand;
  logic [NQ-1:0]    cand_chain;
  logic [NQ-1:0]    cand_high;
  logic [NQ-1:0]    grant_free;
  logic [NQ-1:0]    grant;
  logic [NQ-1:0]    share_pick_given [NQ];
  logic [SW-1:0]    share_index_given [NQ][NQ];
  logic             take_rec;
  logic             pick;
  logic             pick_share;
  logic             hand;
  logic [JW-1:0]    pick_entry;
  logic             pick_valid_q;
  logic             pick_tag_q;
  logic [JW-1:0]    pick_entry_q;
  logic             rec_valid_q;
  logic             rec_tag_q;
  logic [JW-1:0]    rec_entry_q;
  logic [GRP_W-1:0] rec_group_q;
  cpl_rec_t         rec_q;
  cpl_rec_t         table_rec;

  // Every offer is formed for both outcomes of the current pick from
  // registered state, and the grant selects between them at the end. This
  // keeps the round robin out of the offer logic, which would otherwise close
  // a loop from chain_q through the grant back into cand_q.
  always_comb begin
    for (int unsigned e = 0; e < JE; e++) after_ready[e] = ready_vec_i[next_q[e]];
    for (int unsigned q = 0; q < NQ; q++) begin
      table_offer_fired[q] = (unsent_q[q] > CNT_W'(1'b1)) && after_ready[send_q[q]];
      table_offer_idle[q]  = (unsent_q[q] != '0) && ready_vec_i[send_q[q]] &&
                             ((send_q[q] != head_q[q]) || (flight_q[q] == '0));
      table_ok[q]          = !cpl_stopped_i[q] && !fail_hit[q];
      table_empty[q]       = (unsent_q[q] == '0) && !alloc_hit[q];
    end

    // Share offers, fired and not fired. A failed write rewinds the owner's
    // table records, so it is compared with each share's owner here rather
    // than taken through the per-queue decode and the owner select.
    for (int unsigned s = 0; s < SH; s++) begin
      logic [QW-1:0] owner;
      owner                = share_queue_i[s];
      share_fail[s]        = cpl_done_i && cpl_done_err_i && (done_queue == owner);
      share_base[s]        = share_live_i[s] && table_empty[owner] && !cpl_stopped_i[owner] &&
                             !share_fail[s];
      share_offer_fired[s] = share_joined_i[s] || (share_base[s] && (share_avail_i[s] > (DW + 1)'(1)));
      share_offer_idle[s]  = (chain_q && chain_share_q[s]) ||
                             (share_base[s] && (share_avail_i[s] != '0));
    end

    // queue view for each share that can fire, and for none
    for (int unsigned k = 0; k <= SH; k++) begin
      share_pick_case[k] = '0;
      for (int unsigned q = 0; q < NQ; q++) share_index_case[k][q] = '0;
      for (int unsigned s = 0; s < SH; s++) begin
        if ((s == k) ? share_offer_fired[s] : share_offer_idle[s]) begin
          share_pick_case[k][share_queue_i[s]]  = 1'b1;
          share_index_case[k][share_queue_i[s]] = SW'(s);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cand_q        <= '0;
      cand_share_q  <= '0;
      chain_q       <= 1'b0;
      chain_share_q <= '0;
      chain_queue_q <= '0;
    end else begin
      cand_q       <= offer;
      cand_share_q <= share_pick & ~table_offer;
      if (take_pick) begin
        chain_q       <= ((fire_share & share_joined_i) != '0);
        chain_share_q <= fire_share & share_joined_i;
        chain_queue_q <= grant;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NQ; q++) cand_index_q[q] <= share_index[q];
  end

  assign share_busy_o = fire_share | (chain_q ? chain_share_q : '0);

  // ===========================================================================
  // Round robin, hand-off and record register
  // ===========================================================================
  // One-hot search over the queues from the queue above the last pick. A
  // queue's offer comes from the job table or from its share of the tag
  // buffer, never both. The picked entry is registered (pick_q), and the
  // hand-off follows in the next cycle: the job table marks the entry sent
  // and releases its lock, the record register takes the entry's record, and
  // a tag entry is read from the tag buffer. A new pick is made whenever the
  // picked entry moves on or there is none.
  //
  // The record register has no reset, because rec_valid_q alone says whether
  // it holds a record. Its COMB_VALID is read from the job table's entry after
  // the hand-off, which keeps the release's answer from then on. This keeps
  // the completion ready, which carries the reset, and the lock table's
  // lookup out of the register's data.

  // A chained read's queue is the only candidate, so its grant needs no
  // search and chain_q only selects at the end of the round robin.
  assign cand_chain = cand_q & chain_queue_q;
  assign cand       = chain_q ? cand_chain : cand_q;
  assign cand_high  = cand_q & mask_q;
  assign grant_free = (cand_high != '0) ? lowest_one(cand_high) : lowest_one(cand_q);
  assign grant      = chain_q ? cand_chain : grant_free;
  assign take_rec  = !rec_valid_q || cpl_ready_i;
  assign hand      = pick_valid_q && take_rec;
  assign take_pick = !pick_valid_q || take_rec;
  assign pick      = take_pick && (cand != '0);
  assign fire      = grant & {NQ{take_pick}};

  // Offers for each queue that can be granted. The grant fires at most one
  // share, the one its queue offered, so the offers of every outcome are
  // formed ahead and the grant picks one of them last.
  always_comb begin
    for (int unsigned g = 0; g < NQ; g++) begin
      share_pick_given[g] = share_pick_case[SH];
      for (int unsigned q = 0; q < NQ; q++) share_index_given[g][q] = share_index_case[SH][q];
      for (int unsigned k = 0; k < SH; k++) begin
        if (cand_share_q[g] && (cand_index_q[g] == SW'(k))) begin
          share_pick_given[g] = share_pick_case[k];
          for (int unsigned q = 0; q < NQ; q++) share_index_given[g][q] = share_index_case[k][q];
        end
      end
    end
  end

  // shares picked with each queue
  always_comb begin
    for (int unsigned s = 0; s < SH; s++) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        share_sel[s][q] = cand_share_q[q] && (cand_index_q[q] == SW'(s));
      end
    end
  end

  always_comb begin
    pick_entry = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (grant[q]) pick_entry = pick_entry | send_q[q];
    end
    pick_share = (grant & cand_share_q) != '0;
    for (int unsigned s = 0; s < SH; s++) fire_share[s] = take_pick && ((grant & share_sel[s]) != '0);
    for (int unsigned q = 0; q < NQ; q++) begin
      queue_fire[q] = fire[q];
      table_fire[q] = fire[q] && !cand_share_q[q];
    end

    // late select
    share_pick = '0;
    for (int unsigned q = 0; q < NQ; q++) share_index[q] = '0;
    for (int unsigned g = 0; g < NQ; g++) begin
      share_pick = share_pick | (share_pick_given[g] & {NQ{fire[g]}});
      for (int unsigned q = 0; q < NQ; q++) begin
        share_index[q] = share_index[q] | (share_index_given[g][q] & {SW{fire[g]}});
      end
    end
    if (fire == '0) begin
      share_pick = share_pick_case[SH];
      for (int unsigned q = 0; q < NQ; q++) share_index[q] = share_index_case[SH][q];
    end
    for (int unsigned q = 0; q < NQ; q++) begin
      table_offer[q] = table_ok[q] && (table_fire[q] ? table_offer_fired[q] : table_offer_idle[q]);
      offer[q]       = table_offer[q] || share_pick[q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q       <= '1;
      pick_valid_q <= 1'b0;
      pick_tag_q   <= 1'b0;
      rec_valid_q  <= 1'b0;
    end else begin
      if (take_pick) begin
        pick_valid_q <= pick;
        if (pick) begin
          mask_q     <= at_or_above(grant) & ~grant;
          pick_tag_q <= pick_share;
        end
      end
      if (take_rec) rec_valid_q <= pick_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) pick_entry_q <= pick_entry;
  end

  always_ff @(posedge clk_i) begin
    if (hand) begin
      rec_tag_q   <= pick_tag_q;
      rec_entry_q <= pick_entry_q;
      rec_group_q <= ent_group_i[pick_entry_q];
      rec_q       <= ent_rec_i[pick_entry_q];
    end
  end

  assign send_o       = hand && !pick_tag_q;
  assign send_entry_o = pick_entry_q;
  assign tag_hand_o   = hand && pick_tag_q;
  assign tag_pick_o   = pick_tag_q;
  assign share_fire_o = fire_share;

  always_comb begin
    table_rec            = rec_q;
    table_rec.comb_valid = ent_rec_i[rec_entry_q].comb_valid;
  end

  assign cpl_valid_o  = rec_valid_q;
  assign cpl_job_id_o = rec_tag_q ? {1'b1, JW'(tag_rec_i.queue[QW-1:0])} : {1'b0, rec_entry_q};
  assign cpl_group_o  = rec_tag_q ? tag_group_i : rec_group_q;
  assign cpl_rec_o    = rec_tag_q ? tag_rec_i : table_rec;
  assign cpl_joined_o = rec_tag_q && tag_joined_i;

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
      failed_q <= (failed_q & ~queue_fire) | fail_hit;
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
      done_ok_o    <= cpl_done_i && !done_tag && !cpl_done_err_i;
      done_err_o   <= cpl_done_i && !done_tag && cpl_done_err_i;
      done_entry_o <= done_entry;
    end
  end

  assign tag_ok_o       = cpl_done_i && done_tag && !cpl_done_err_i;
  assign tag_ok_queue_o = done_entry[QW-1:0];

  assign upset_o = 1'b0;

endmodule
