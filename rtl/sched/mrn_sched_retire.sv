// =============================================================================
// mrn_sched_retire.sv
// Retire point: round robin, pick and record register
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
  localparam int unsigned DW = $clog2(SD)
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
  // Per-queue record order and write results
  // ===========================================================================
  logic [NQ-1:0]     alloc_hit;
  logic [NQ-1:0]     fail_hit;
  logic [JW-1:0]     head_q   [NQ];
  logic [JW-1:0]     send_q   [NQ];
  logic [CNT_W-1:0]  unsent_q [NQ];
  logic [RIDX_W-1:0] flight_q [NQ];
  logic [JW-1:0]     next_q   [JE];
  logic [NQ-1:0]     queue_fire;
  logic [NQ-1:0]     table_fire;
  logic              order_upset;

  mrn_sched_retire_order #(
    .NQ (NQ),
    .JE (JE)
  ) u_order (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (alloc_i),
    .alloc_queue_i  (alloc_queue_i),
    .alloc_entry_i  (alloc_entry_i),
    .ent_queue_i    (ent_queue_i),
    .queue_fire_i   (queue_fire),
    .table_fire_i   (table_fire),
    .cpl_done_i     (cpl_done_i),
    .cpl_done_id_i  (cpl_done_id_i),
    .cpl_done_err_i (cpl_done_err_i),
    .alloc_hit_o    (alloc_hit),
    .fail_hit_o     (fail_hit),
    .head_o         (head_q),
    .send_ptr_o     (send_q),
    .unsent_o       (unsent_q),
    .flight_count_o (flight_q),
    .next_o         (next_q),
    .done_ok_o      (done_ok_o),
    .done_err_o     (done_err_o),
    .done_entry_o   (done_entry_o),
    .stop_o         (stop_o),
    .inflight_o     (inflight_o),
    .flight_o       (flight_o),
    .tag_ok_o       (tag_ok_o),
    .tag_ok_queue_o (tag_ok_queue_o),
    .upset_o        (order_upset)
  );

  // ===========================================================================
  // Offers
  // ===========================================================================
  logic [NQ-1:0] cand_q;
  logic [NQ-1:0] cand_share_q;
  logic          chain_q;
  logic [NQ-1:0] chain_queue_q;
  logic [NQ-1:0] fire;
  logic [NQ-1:0] grant;
  logic          take_pick;
  logic          pick;
  logic          offer_upset;

  mrn_sched_retire_offer #(
    .NQ (NQ),
    .JE (JE),
    .SH (SH),
    .SD (SD)
  ) u_offer (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ready_vec_i    (ready_vec_i),
    .ent_queue_i    (ent_queue_i),
    .cpl_stopped_i  (cpl_stopped_i),
    .alloc_hit_i    (alloc_hit),
    .fail_hit_i     (fail_hit),
    .head_i         (head_q),
    .send_ptr_i     (send_q),
    .unsent_i       (unsent_q),
    .flight_count_i (flight_q),
    .next_i         (next_q),
    .share_live_i   (share_live_i),
    .share_queue_i  (share_queue_i),
    .share_avail_i  (share_avail_i),
    .share_joined_i (share_joined_i),
    .share_fire_o   (share_fire_o),
    .share_busy_o   (share_busy_o),
    .cpl_done_i     (cpl_done_i),
    .cpl_done_id_i  (cpl_done_id_i),
    .cpl_done_err_i (cpl_done_err_i),
    .take_pick_i    (take_pick),
    .pick_i         (pick),
    .grant_i        (grant),
    .fire_i         (fire),
    .table_fire_i   (table_fire),
    .cand_o         (cand_q),
    .cand_share_o   (cand_share_q),
    .chain_o        (chain_q),
    .chain_queue_o  (chain_queue_q),
    .upset_o        (offer_upset)
  );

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

  logic [NQ-1:0]    mask_q;
  logic [NQ-1:0]    cand;
  logic [NQ-1:0]    cand_chain;
  logic [NQ-1:0]    cand_high;
  logic [NQ-1:0]    grant_free;
  logic             take_rec;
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

  always_comb begin
    pick_entry = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      if (grant[q]) pick_entry = pick_entry | send_q[q];
    end
    pick_share = (grant & cand_share_q) != '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      queue_fire[q] = fire[q];
      table_fire[q] = fire[q] && !cand_share_q[q];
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
  // Upsets
  // ===========================================================================
  assign upset_o = order_upset || offer_upset || mask_upset || pick_valid_upset ||
                   pick_tag_upset || pick_entry_upset || rec_valid_upset || rec_tag_upset ||
                   rec_entry_upset || rec_group_upset || rec_upset;

endmodule
