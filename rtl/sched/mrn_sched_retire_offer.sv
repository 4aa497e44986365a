// =============================================================================
// mrn_sched_retire_offer.sv
// Retire point's offers per queue and share
// =============================================================================

module mrn_sched_retire_offer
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
  input  logic              clk_i,
  input  logic              rst_ni,

  // job table view
  input  logic [JE-1:0]     ready_vec_i,
  input  logic [QW-1:0]     ent_queue_i     [JE],
  input  logic [NQ-1:0]     cpl_stopped_i,

  // per-queue lists
  input  logic [NQ-1:0]     alloc_hit_i,
  input  logic [NQ-1:0]     fail_hit_i,
  input  logic [JW-1:0]     head_i          [NQ],
  input  logic [JW-1:0]     send_ptr_i      [NQ],
  input  logic [CNT_W-1:0]  unsent_i        [NQ],
  input  logic [RIDX_W-1:0] flight_count_i  [NQ],
  input  logic [JW-1:0]     next_i          [JE],

  // tag buffer view
  input  logic [SH-1:0]     share_live_i,
  input  logic [QW-1:0]     share_queue_i   [SH],
  input  logic [DW:0]       share_avail_i   [SH],
  input  logic [SH-1:0]     share_joined_i,
  output logic [SH-1:0]     share_fire_o,
  output logic [SH-1:0]     share_busy_o,

  // write results
  input  logic              cpl_done_i,
  input  logic [JW:0]       cpl_done_id_i,
  input  logic              cpl_done_err_i,

  // grant of the round robin
  input  logic              take_pick_i,
  input  logic              pick_i,
  input  logic [NQ-1:0]     grant_i,
  input  logic [NQ-1:0]     fire_i,
  input  logic [NQ-1:0]     table_fire_i,

  // registered offers
  output logic [NQ-1:0]     cand_o,
  output logic [NQ-1:0]     cand_share_o,
  output logic              chain_o,
  output logic [NQ-1:0]     chain_queue_o,

  // copies that disagree in this cycle
  output logic upset_o
);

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
  logic             done_tag;
  logic [JW-1:0]    done_entry;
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
  logic [NQ-1:0]    share_pick_given [NQ];
  logic [SW-1:0]    share_index_given [NQ][NQ];

  // A write result of a tag record names its queue in place of an entry.
  assign done_tag   = cpl_done_id_i[JW];
  assign done_entry = cpl_done_id_i[JW-1:0];

  // Every offer is formed for both outcomes of the current pick from
  // registered state, and the grant selects between them at the end. This
  // keeps the round robin out of the offer logic, which would otherwise close
  // a loop from chain_q through the grant back into cand_q.
  always_comb begin
    for (int unsigned e = 0; e < JE; e++) after_ready[e] = ready_vec_i[next_i[e]];
    for (int unsigned q = 0; q < NQ; q++) begin
      table_offer_fired[q] = (unsent_i[q] > CNT_W'(1'b1)) && after_ready[send_ptr_i[q]];
      table_offer_idle[q]  = (unsent_i[q] != '0) && ready_vec_i[send_ptr_i[q]] &&
                             ((send_ptr_i[q] != head_i[q]) || (flight_count_i[q] == '0));
      table_ok[q]          = !cpl_stopped_i[q] && !fail_hit_i[q];
      table_empty[q]       = (unsent_i[q] == '0) && !alloc_hit_i[q];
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
    .en_i   (take_pick_i),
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
    .en_i   (take_pick_i),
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
    .en_i   (take_pick_i),
    .d_i    (grant_i),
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
  // Offers after the grant
  // ===========================================================================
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
    for (int unsigned s = 0; s < SH; s++) fire_share[s] = take_pick_i && ((grant_i & share_sel[s]) != '0);

    // late select
    share_pick = '0;
    for (int unsigned q = 0; q < NQ; q++) share_index[q] = '0;
    for (int unsigned g = 0; g < NQ; g++) begin
      share_pick = share_pick | (share_pick_given[g] & {NQ{fire_i[g]}});
      for (int unsigned q = 0; q < NQ; q++) begin
        share_index[q] = share_index[q] | (share_index_given[g][q] & {SW{fire_i[g]}});
      end
    end
    // No grant fires exactly when there is no pick, which is known without
    // the round robin's search.
    if (!pick_i) begin
      share_pick = share_pick_case[SH];
      for (int unsigned q = 0; q < NQ; q++) share_index[q] = share_index_case[SH][q];
    end
    for (int unsigned q = 0; q < NQ; q++) begin
      table_offer[q] = table_ok[q] && (table_fire_i[q] ? table_offer_fired[q] : table_offer_idle[q]);
      offer[q]       = table_offer[q] || share_pick[q];
    end
  end

  assign share_fire_o  = fire_share;
  assign cand_o        = cand_q;
  assign cand_share_o  = cand_share_q;
  assign chain_o       = chain_q;
  assign chain_queue_o = chain_queue_q;

  // ===========================================================================
  // Upsets
  // ===========================================================================
  assign upset_o = cand_upset || cand_share_upset || chain_upset || chain_share_upset ||
                   chain_queue_upset || (cand_index_upset != '0);

endmodule
