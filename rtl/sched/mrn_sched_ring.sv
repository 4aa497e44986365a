// =============================================================================
// mrn_sched_ring.sv
// Ring compares and descriptor address per queue
// =============================================================================

module mrn_sched_ring
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // rings of the register block
  input  logic [AXI_ADDR_W-1:0] sq_base_i      [NQ],
  input  logic [2:0]            ring_log2_i    [NQ],
  input  logic [RIDX_W-1:0]     sq_prod_i      [NQ],
  input  logic [NQ-1:0]         ring_clear_i,

  // consumer index, now and after this cycle's grant
  input  logic [RIDX_W-1:0]     sq_cons_i      [NQ],
  input  logic [RIDX_W-1:0]     sq_cons_next_i [NQ],

  // registered grant of the arbiter
  input  logic                  pick_i,
  input  logic [NQ-1:0]         grant_oh_i,

  // descriptors waiting
  output logic [NQ-1:0]         has_desc_o,
  output logic [NQ-1:0]         has_two_o,
  output logic [NQ-1:0]         ring_on_o,

  // the grant's descriptor
  output logic                  pick_ring_end_o,
  output logic [AXI_ADDR_W-1:0] pick_addr_o,
  output logic [RIDX_W-1:0]     pick_idx_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  // ===========================================================================
  // Descriptors waiting
  // ===========================================================================
  // Descriptors waiting, from registered SQ_PROD compares that keep the
  // doorbell register off the pick path. A doorbell is seen one cycle later.
  // SQ_PROD only moves forward outside a ring clear, so the compare can miss
  // a new descriptor for a cycle but never shows one that is not there. The
  // ring size is registered as well, which is safe because a RING_SIZE write
  // clears the ring and a doorbell needs an APB access of its own. The
  // compares are made with SQ_CONS after this cycle's grant, and a queue
  // granted in this cycle needs a second descriptor for the next pick.
  logic [NQ-1:0] has_desc_d;
  logic [NQ-1:0] has_two_d;
  logic [NQ-1:0] ring_on_d;
  logic          has_desc_upset;
  logic          has_two_upset;
  logic          ring_on_upset;

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      logic [RIDX_W-1:0] cons_step;
      cons_step = sq_cons_next_i[q] + 1'b1;
      ring_on_d[q]  = (ring_log2_i[q] != '0);
      has_desc_d[q] = !ring_clear_i[q] && (sq_prod_i[q] != sq_cons_next_i[q]);
      has_two_d[q]  = !ring_clear_i[q] && (sq_prod_i[q] != sq_cons_next_i[q]) &&
                      (sq_prod_i[q] != cons_step);
    end
  end

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_has_desc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (has_desc_d),
    .q_o    (has_desc_o),
    .upset_o(has_desc_upset)
  );

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_has_two (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (has_two_d),
    .q_o    (has_two_o),
    .upset_o(has_two_upset)
  );

  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_ring_on (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (ring_on_d),
    .q_o    (ring_on_o),
    .upset_o(ring_on_upset)
  );

  // ===========================================================================
  // Last slot of the grant
  // ===========================================================================
  // Per-queue facts of the grant, formed from registers and selected by the
  // one-hot grant with AND-OR: whether the descriptor sits in the last slot
  // of the ring.
  logic [NQ-1:0] ring_end_vec;

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      logic [5:0] mask;
      mask = 6'(~(~7'd0 << ring_log2_i[q]));
      ring_end_vec[q] = ((sq_cons_i[q][5:0] & mask) == mask);
    end
  end

  assign pick_ring_end_o = |(grant_oh_i & ring_end_vec);

  // ===========================================================================
  // Descriptor address per queue
  // ===========================================================================
  // Each queue keeps the address of its next descriptor, so a grant only
  // selects it. The address is rebuilt from SQ_BASE every cycle the queue is
  // not picked. SQ_BASE and RING_SIZE change only while the queue holds no
  // accepted descriptor, and a doorbell needs another APB access after them,
  // so the address is settled before the queue can be picked.
  logic [AXI_ADDR_W-1:5] desc_addr_q [NQ];
  logic [AXI_ADDR_W-1:5] desc_addr_d [NQ];
  logic [NQ-1:0]         desc_addr_upset;

  // The rebuild adds the slot to the low six bits of the base line and takes
  // the carry into an upper part incremented ahead, so the ring size reaches
  // the register through a six-bit adder only.
  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      logic [5:0]             mask;
      logic [5:0]             slot;
      logic [6:0]             low;
      logic [AXI_ADDR_W-1:11] base_high;
      logic [AXI_ADDR_W-1:11] base_high_next;
      mask           = 6'(~(~7'd0 << ring_log2_i[q]));
      slot           = sq_cons_i[q][5:0] & mask;
      low            = {1'b0, sq_base_i[q][10:5]} + {1'b0, slot};
      base_high      = sq_base_i[q][AXI_ADDR_W-1:11];
      base_high_next = base_high + 1'b1;
      if (pick_i && grant_oh_i[q]) begin
        desc_addr_d[q] = (slot == mask) ? sq_base_i[q][AXI_ADDR_W-1:5] : desc_addr_q[q] + 1'b1;
      end else begin
        desc_addr_d[q] = {low[6] ? base_high_next : base_high, low[5:0]};
      end
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_desc_addr
    mrn_tmr_reg #(
      .WIDTH (AXI_ADDR_W - 5)
    ) u_desc_addr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (desc_addr_d[q]),
      .q_o    (desc_addr_q[q]),
      .upset_o(desc_addr_upset[q])
    );
  end

  // selected by the one-hot grant with AND-OR, not by its index
  logic [AXI_ADDR_W-1:5] pick_line;
  logic [RIDX_W-1:0]     pick_idx;

  always_comb begin
    pick_line = '0;
    pick_idx  = '0;
    for (int unsigned q = 0; q < NQ; q++) begin
      pick_line = pick_line | (grant_oh_i[q] ? desc_addr_q[q] : '0);
      pick_idx  = pick_idx | (grant_oh_i[q] ? sq_cons_i[q] : '0);
    end
  end

  assign pick_addr_o = {pick_line, 5'd0};
  assign pick_idx_o  = pick_idx;

  assign upset_o = has_desc_upset || has_two_upset || ring_on_upset || (desc_addr_upset != '0);

endmodule
