// =============================================================================
// miter.sv
// mrn_sched_arb against its mutated copy
// =============================================================================

module miter
  import mrn_cfg_pkg::*;
#(
  parameter  int unsigned NQ = NUM_QUEUES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic [NQ-1:0] waiting_i,
  input  logic [NQ-1:0] eligible_i,
  input  logic [NQ-1:0] class_i,
  input  logic [1:0]    prio_i [NQ],
  input  logic [15:0]   age_limit_i,
  input  logic          take_i
);

  // ===========================================================================
  // Both copies
  // ===========================================================================
  logic          grant_valid [2];
  logic [QW-1:0] grant_queue [2];
  logic [NQ-1:0] grant_oh    [2];
  logic          grant_class [2];

  mrn_sched_arb #(
    .NQ (NQ)
  ) u_gold (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .waiting_i     (waiting_i),
    .eligible_i    (eligible_i),
    .class_i       (class_i),
    .prio_i        (prio_i),
    .age_limit_i   (age_limit_i),
    .take_i        (take_i),
    .grant_valid_o (grant_valid[0]),
    .grant_queue_o (grant_queue[0]),
    .grant_oh_o    (grant_oh[0]),
    .grant_class_o (grant_class[0])
  );

  mrn_sched_arb_mut #(
    .NQ (NQ)
  ) u_mut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .waiting_i     (waiting_i),
    .eligible_i    (eligible_i),
    .class_i       (class_i),
    .prio_i        (prio_i),
    .age_limit_i   (age_limit_i),
    .take_i        (take_i),
    .grant_valid_o (grant_valid[1]),
    .grant_queue_o (grant_queue[1]),
    .grant_oh_o    (grant_oh[1]),
    .grant_class_o (grant_class[1])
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
      assert (grant_valid[0] == grant_valid[1]);
      assert (grant_queue[0] == grant_queue[1]);
      assert (grant_oh[0] == grant_oh[1]);
      assert (grant_class[0] == grant_class[1]);
    end
  end

  // ===========================================================================
  // Register correspondence
  // ===========================================================================
  // Every register is equal in both copies, except that the mutant's
  // grant_promoted_q may be set while grant_valid_q is clear, where nothing
  // reads it. These assertions make the outputs' equality inductive.
  always_comb begin
    if (!init_q) begin
      assert (u_gold.grant_valid_q == u_mut.grant_valid_q);
      assert (u_gold.grant_oh_q == u_mut.grant_oh_q);
      assert (u_gold.class_q == u_mut.class_q);
      assert (u_gold.grant_level_q == u_mut.grant_level_q);
      assert (u_gold.promoted_q == u_mut.promoted_q);
      assert ((u_gold.grant_promoted_q == u_mut.grant_promoted_q) || !u_gold.grant_valid_q);
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue_regs
    always_comb begin
      if (!init_q) begin
        assert (u_gold.age_q[q] == u_mut.age_q[q]);
        assert (u_gold.older_q[q] == u_mut.older_q[q]);
      end
    end
  end

  for (genvar l = 0; l < 4; l++) begin : g_level_regs
    always_comb begin
      if (!init_q) assert (u_gold.rr_ptr_q[l] == u_mut.rr_ptr_q[l]);
    end
  end

endmodule
