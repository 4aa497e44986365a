// =============================================================================
// miter.sv
// mrn_sched_retire against a copy with the mutated offers
// =============================================================================

module miter
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned NQ    = NUM_QUEUES,
  parameter  int unsigned JE    = JOB_ENTRIES,
  parameter  int unsigned SH    = 4,
  parameter  int unsigned SD    = 16,
  localparam int unsigned QW    = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned JW    = (JE > 1) ? $clog2(JE) : 1,
  localparam int unsigned CNT_W = $clog2(JE + 1),
  localparam int unsigned DW    = $clog2(SD)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             alloc_i,
  input  logic [QW-1:0]    alloc_queue_i,
  input  logic [JW-1:0]    alloc_entry_i,
  input  logic [JE-1:0]    ready_vec_i,
  input  logic [QW-1:0]    ent_queue_i    [JE],
  input  cpl_rec_t         ent_rec_i      [JE],
  input  logic [GRP_W-1:0] ent_group_i    [JE],
  input  logic [NQ-1:0]    cpl_stopped_i,
  input  logic [SH-1:0]    share_live_i,
  input  logic [QW-1:0]    share_queue_i  [SH],
  input  logic [DW:0]      share_avail_i  [SH],
  input  logic [SH-1:0]    share_joined_i,
  input  cpl_rec_t         tag_rec_i,
  input  logic [GRP_W-1:0] tag_group_i,
  input  logic             tag_joined_i,
  input  logic             cpl_ready_i,
  input  logic             cpl_done_i,
  input  logic [JW:0]      cpl_done_id_i,
  input  logic             cpl_done_err_i
);

  // ===========================================================================
  // Both copies
  // ===========================================================================
  logic [SH-1:0]    share_fire   [2];
  logic [SH-1:0]    share_busy   [2];
  logic             tag_hand     [2];
  logic             tag_pick     [2];
  logic             cpl_valid    [2];
  logic [JW:0]      cpl_job_id   [2];
  logic [GRP_W-1:0] cpl_group    [2];
  cpl_rec_t         cpl_rec      [2];
  logic             cpl_joined   [2];
  logic             send         [2];
  logic [JW-1:0]    send_entry   [2];
  logic             done_ok      [2];
  logic             done_err     [2];
  logic [JW-1:0]    done_entry   [2];
  logic [NQ-1:0]    stop         [2];
  logic [CNT_W-1:0] inflight     [2][NQ];
  logic [NQ-1:0]    flight       [2];
  logic             tag_ok       [2];
  logic [QW-1:0]    tag_ok_queue [2];

  mrn_sched_retire #(
    .NQ (NQ),
    .JE (JE),
    .SH (SH),
    .SD (SD)
  ) u_gold (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (alloc_i),
    .alloc_queue_i  (alloc_queue_i),
    .alloc_entry_i  (alloc_entry_i),
    .ready_vec_i    (ready_vec_i),
    .ent_queue_i    (ent_queue_i),
    .ent_rec_i      (ent_rec_i),
    .ent_group_i    (ent_group_i),
    .cpl_stopped_i  (cpl_stopped_i),
    .share_live_i   (share_live_i),
    .share_queue_i  (share_queue_i),
    .share_avail_i  (share_avail_i),
    .share_joined_i (share_joined_i),
    .share_fire_o   (share_fire[0]),
    .share_busy_o   (share_busy[0]),
    .tag_hand_o     (tag_hand[0]),
    .tag_pick_o     (tag_pick[0]),
    .tag_rec_i      (tag_rec_i),
    .tag_group_i    (tag_group_i),
    .tag_joined_i   (tag_joined_i),
    .cpl_valid_o    (cpl_valid[0]),
    .cpl_ready_i    (cpl_ready_i),
    .cpl_job_id_o   (cpl_job_id[0]),
    .cpl_group_o    (cpl_group[0]),
    .cpl_rec_o      (cpl_rec[0]),
    .cpl_joined_o   (cpl_joined[0]),
    .cpl_done_i     (cpl_done_i),
    .cpl_done_id_i  (cpl_done_id_i),
    .cpl_done_err_i (cpl_done_err_i),
    .send_o         (send[0]),
    .send_entry_o   (send_entry[0]),
    .done_ok_o      (done_ok[0]),
    .done_err_o     (done_err[0]),
    .done_entry_o   (done_entry[0]),
    .stop_o         (stop[0]),
    .inflight_o     (inflight[0]),
    .flight_o       (flight[0]),
    .tag_ok_o       (tag_ok[0]),
    .tag_ok_queue_o (tag_ok_queue[0])
  );

  mrn_sched_retire #(
    .NQ (NQ),
    .JE (JE),
    .SH (SH),
    .SD (SD)
  ) u_mut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (alloc_i),
    .alloc_queue_i  (alloc_queue_i),
    .alloc_entry_i  (alloc_entry_i),
    .ready_vec_i    (ready_vec_i),
    .ent_queue_i    (ent_queue_i),
    .ent_rec_i      (ent_rec_i),
    .ent_group_i    (ent_group_i),
    .cpl_stopped_i  (cpl_stopped_i),
    .share_live_i   (share_live_i),
    .share_queue_i  (share_queue_i),
    .share_avail_i  (share_avail_i),
    .share_joined_i (share_joined_i),
    .share_fire_o   (share_fire[1]),
    .share_busy_o   (share_busy[1]),
    .tag_hand_o     (tag_hand[1]),
    .tag_pick_o     (tag_pick[1]),
    .tag_rec_i      (tag_rec_i),
    .tag_group_i    (tag_group_i),
    .tag_joined_i   (tag_joined_i),
    .cpl_valid_o    (cpl_valid[1]),
    .cpl_ready_i    (cpl_ready_i),
    .cpl_job_id_o   (cpl_job_id[1]),
    .cpl_group_o    (cpl_group[1]),
    .cpl_rec_o      (cpl_rec[1]),
    .cpl_joined_o   (cpl_joined[1]),
    .cpl_done_i     (cpl_done_i),
    .cpl_done_id_i  (cpl_done_id_i),
    .cpl_done_err_i (cpl_done_err_i),
    .send_o         (send[1]),
    .send_entry_o   (send_entry[1]),
    .done_ok_o      (done_ok[1]),
    .done_err_o     (done_err[1]),
    .done_entry_o   (done_entry[1]),
    .stop_o         (stop[1]),
    .inflight_o     (inflight[1]),
    .flight_o       (flight[1]),
    .tag_ok_o       (tag_ok[1]),
    .tag_ok_queue_o (tag_ok_queue[1])
  );

  // ===========================================================================
  // Start from reset
  // ===========================================================================
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
  end

  // ===========================================================================
  // Every output equal
  // ===========================================================================
  always_comb begin
    if (!init_q) begin
      assert (share_fire[0] == share_fire[1]);
      assert (share_busy[0] == share_busy[1]);
      assert (tag_hand[0] == tag_hand[1]);
      assert (tag_pick[0] == tag_pick[1]);
      assert (cpl_valid[0] == cpl_valid[1]);
      assert (cpl_job_id[0] == cpl_job_id[1]);
      assert (cpl_group[0] == cpl_group[1]);
      assert (cpl_rec[0] == cpl_rec[1]);
      assert (cpl_joined[0] == cpl_joined[1]);
      assert (send[0] == send[1]);
      assert (send_entry[0] == send_entry[1]);
      assert (done_ok[0] == done_ok[1]);
      assert (done_err[0] == done_err[1]);
      assert (done_entry[0] == done_entry[1]);
      assert (stop[0] == stop[1]);
      assert (flight[0] == flight[1]);
      assert (tag_ok[0] == tag_ok[1]);
      assert (tag_ok_queue[0] == tag_ok_queue[1]);
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    always_comb begin
      if (!init_q) assert (inflight[0][q] == inflight[1][q]);
    end
  end

  // ===========================================================================
  // Register correspondence
  // ===========================================================================
  // Every register is equal in both copies, except that the mutant's chain_q
  // may be set while the pick stage is empty and the chain and candidate
  // registers are clear, where it selects nothing. These assertions make the
  // outputs' equality inductive.
  always_comb begin
    if (!init_q) begin
      assert (u_gold.u_order.alloc_q == u_mut.u_order.alloc_q);
      assert (u_gold.u_order.alloc_queue_q == u_mut.u_order.alloc_queue_q);
      assert (u_gold.u_order.alloc_entry_q == u_mut.u_order.alloc_entry_q);
      assert (u_gold.u_offer.cand_q == u_mut.u_offer.cand_q);
      assert (u_gold.u_offer.cand_share_q == u_mut.u_offer.cand_share_q);
      assert (u_gold.u_offer.chain_share_q == u_mut.u_offer.chain_share_q);
      assert (u_gold.u_offer.chain_queue_q == u_mut.u_offer.chain_queue_q);
      assert (u_gold.mask_q == u_mut.mask_q);
      assert (u_gold.pick_valid_q == u_mut.pick_valid_q);
      assert (u_gold.pick_tag_q == u_mut.pick_tag_q);
      assert (u_gold.pick_entry_q == u_mut.pick_entry_q);
      assert (u_gold.rec_valid_q == u_mut.rec_valid_q);
      assert (u_gold.rec_tag_q == u_mut.rec_tag_q);
      assert (u_gold.rec_entry_q == u_mut.rec_entry_q);
      assert (u_gold.rec_group_q == u_mut.rec_group_q);
      assert (u_gold.rec_q == u_mut.rec_q);
      assert (u_gold.u_order.failed_q == u_mut.u_order.failed_q);
      assert ((u_gold.u_offer.chain_q == u_mut.u_offer.chain_q) ||
              (!u_gold.u_offer.chain_q && u_mut.u_offer.chain_q && !u_gold.pick_valid_q &&
               (u_gold.u_offer.chain_share_q == '0) && (u_gold.u_offer.chain_queue_q == '0) &&
               (u_gold.u_offer.cand_q == '0)));
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue_regs
    always_comb begin
      if (!init_q) begin
        assert (u_gold.u_order.head_q[q] == u_mut.u_order.head_q[q]);
        assert (u_gold.u_order.tail_q[q] == u_mut.u_order.tail_q[q]);
        assert (u_gold.u_order.send_q[q] == u_mut.u_order.send_q[q]);
        assert (u_gold.u_order.count_q[q] == u_mut.u_order.count_q[q]);
        assert (u_gold.u_order.unsent_q[q] == u_mut.u_order.unsent_q[q]);
        assert (u_gold.u_order.flight_q[q] == u_mut.u_order.flight_q[q]);
        assert (u_gold.u_offer.cand_index_q[q] == u_mut.u_offer.cand_index_q[q]);
      end
    end
  end

  for (genvar e = 0; e < JE; e++) begin : g_entry_regs
    always_comb begin
      if (!init_q) assert (u_gold.u_order.next_q[e] == u_mut.u_order.next_q[e]);
    end
  end

endmodule

config miter_cfg;
  design miter;
  instance miter.u_mut.u_offer use mrn_sched_retire_offer_mut;
endconfig
