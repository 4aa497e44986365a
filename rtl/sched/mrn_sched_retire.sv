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

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      count_d[q]  = count_q[q] + CNT_W'(alloc_hit[q]) - CNT_W'(free_hit[q]);
      flight_d[q] = flight_q[q] + RIDX_W'(queue_fire[q]) - RIDX_W'(done_hit[q]);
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
        unsent_d[q] = unsent_q[q] + CNT_W'(alloc_hit[q]) - CNT_W'(table_fire[q]);
        if (table_fire[q]) send_d[q] = next_q[send_q[q]];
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
  logic [JE-1:0]    owner_entry [SH];
  logic [SH-1:0]    owner_done;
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
    // than taken through the per-queue decode and the owner select. The
    // entries of each owner are matched ahead from registered state, which
    // leaves one bit select on the write result's path instead of the queue
    // select and its compare.
    for (int unsigned s = 0; s < SH; s++) begin
      logic [QW-1:0] owner;
      owner                = share_queue_i[s];
      for (int unsigned e = 0; e < JE; e++) owner_entry[s][e] = (ent_queue_i[e] == owner);
      owner_done[s]        = done_tag ? (done_entry[QW-1:0] == owner) : owner_entry[s][done_entry];
      share_fail[s]        = cpl_done_i && cpl_done_err_i && owner_done[s];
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

  logic          cand_upset;
  logic          cand_share_upset;
  logic          chain_upset;
  logic          chain_share_upset;
  logic          chain_queue_upset;
  logic [NQ-1:0] cand_index_upset;

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('0)
  ) u_cand (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (offer),
    .q_o    (cand_q),
    .upset_o(cand_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('0)
  ) u_cand_share (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (share_pick & ~table_offer),
    .q_o    (cand_share_q),
    .upset_o(cand_share_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_chain (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (take_pick),
    .d_i    ((fire_share & share_joined_i) != '0),
    .q_o    (chain_q),
    .upset_o(chain_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (SH),
    .RESET_VALUE ('0)
  ) u_chain_share (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (take_pick),
    .d_i    (fire_share & share_joined_i),
    .q_o    (chain_share_q),
    .upset_o(chain_share_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('0)
  ) u_chain_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (take_pick),
    .d_i    (grant),
    .q_o    (chain_queue_q),
    .upset_o(chain_queue_upset)
  );

  for (genvar q = 0; q < NQ; q++) begin : g_cand_index
    mrn_tmr_reg #(
      .WIDTH     (SW),
      .HAS_RESET (1'b0)
    ) u_cand_index (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (share_index[q]),
      .q_o    (cand_index_q[q]),
      .upset_o(cand_index_upset[q])
    );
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
    // No grant fires exactly when there is no pick, which is known without
    // the round robin's search.
    if (!pick) begin
      share_pick = share_pick_case[SH];
      for (int unsigned q = 0; q < NQ; q++) share_index[q] = share_index_case[SH][q];
    end
    for (int unsigned q = 0; q < NQ; q++) begin
      table_offer[q] = table_ok[q] && (table_fire[q] ? table_offer_fired[q] : table_offer_idle[q]);
      offer[q]       = table_offer[q] || share_pick[q];
    end
  end

  logic mask_upset;
  logic pick_valid_upset;
  logic pick_tag_upset;
  logic pick_entry_upset;
  logic rec_valid_upset;
  logic rec_tag_upset;
  logic rec_entry_upset;
  logic rec_group_upset;
  logic rec_upset;

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('1)
  ) u_mask (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (pick),
    .d_i    (at_or_above(grant) & ~grant),
    .q_o    (mask_q),
    .upset_o(mask_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_pick_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (take_pick),
    .d_i    (pick),
    .q_o    (pick_valid_q),
    .upset_o(pick_valid_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_pick_tag (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (pick),
    .d_i    (pick_share),
    .q_o    (pick_tag_q),
    .upset_o(pick_tag_upset)
  );

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_rec_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (take_rec),
    .d_i    (pick_valid_q),
    .q_o    (rec_valid_q),
    .upset_o(rec_valid_upset)
  );

  mrn_tmr_reg #(
    .WIDTH     (JW),
    .HAS_RESET (1'b0)
  ) u_pick_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (pick),
    .d_i    (pick_entry),
    .q_o    (pick_entry_q),
    .upset_o(pick_entry_upset)
  );

  mrn_tmr_reg #(
    .WIDTH     (1),
    .HAS_RESET (1'b0)
  ) u_rec_tag (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (hand),
    .d_i    (pick_tag_q),
    .q_o    (rec_tag_q),
    .upset_o(rec_tag_upset)
  );

  mrn_tmr_reg #(
    .WIDTH     (JW),
    .HAS_RESET (1'b0)
  ) u_rec_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (hand),
    .d_i    (pick_entry_q),
    .q_o    (rec_entry_q),
    .upset_o(rec_entry_upset)
  );

  mrn_tmr_reg #(
    .WIDTH     (GRP_W),
    .HAS_RESET (1'b0)
  ) u_rec_group (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (hand),
    .d_i    (ent_group_i[pick_entry_q]),
    .q_o    (rec_group_q),
    .upset_o(rec_group_upset)
  );

  mrn_tmr_reg #(
    .WIDTH     ($bits(cpl_rec_t)),
    .HAS_RESET (1'b0)
  ) u_rec (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (hand),
    .d_i    (ent_rec_i[pick_entry_q]),
    .q_o    (rec_q),
    .upset_o(rec_upset)
  );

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

  logic failed_upset;

  mrn_tmr_reg #(
    .WIDTH       (NQ),
    .RESET_VALUE ('0)
  ) u_failed (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    ((failed_q & ~queue_fire) | fail_hit),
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
                   (next_upset != '0) || cand_upset || cand_share_upset || chain_upset ||
                   chain_share_upset || chain_queue_upset || (cand_index_upset != '0) ||
                   mask_upset || pick_valid_upset || pick_tag_upset || pick_entry_upset ||
                   rec_valid_upset || rec_tag_upset || rec_entry_upset || rec_group_upset ||
                   rec_upset || failed_upset || done_ok_upset || done_err_upset ||
                   done_entry_upset;

endmodule
