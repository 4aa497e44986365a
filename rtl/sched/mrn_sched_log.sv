// =============================================================================
// mrn_sched_log.sv
// Error log entries of refused combining descriptors
// =============================================================================

module mrn_sched_log
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter  int unsigned NQ = NUM_QUEUES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // rings of the register block
  input  logic [AXI_ADDR_W-1:0] sq_base_i   [NQ],
  input  logic [2:0]            ring_log2_i [NQ],

  // job-table entry in the acquire pipeline, and its refusal
  input  logic [QW-1:0]         entry_queue_i,
  input  logic [TAG_W-1:0]      entry_tag_i,
  input  logic [5:0]            entry_idx_i,
  input  logic                  bad_log_i,

  // fetch entry of this cycle, which goes first
  input  logic                  fetch_err_valid_i,

  // entry waiting for the error log
  output logic                  rule8_valid_o,
  output err_entry_t            rule8_entry_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  // ===========================================================================
  // Rule 8 entry
  // ===========================================================================
  // A rule 8 entry waits in a register while the fetch logs in the same
  // cycle. Refusals come at most one every three cycles and fetch entries at
  // most one every two, so the register is always free again in time.
  //
  // The entry is formed every cycle from the entry in the acquire pipeline,
  // in two register stages (queue, slot and base, then the address), and
  // taken at the refusal. The acquire entry is set two cycles before its
  // answer and the queue's ring is fixed while it holds a job, so the entry
  // formed from it is ready in the answer cycle, and neither the ring
  // registers nor the address adder lie on the refusal path.
  logic                  rule8_valid_q;
  err_entry_t            rule8_entry_q;
  err_entry_t            rule8_next_q;
  logic [QW-1:0]         rule8_queue;
  logic [QW-1:0]         rule8_queue_q;
  logic [5:0]            rule8_slot_q;
  logic [AXI_ADDR_W-1:5] rule8_base_q;
  logic [TAG_W-1:0]      rule8_tag_q;
  logic [AXI_ADDR_W-1:0] rule8_addr;
  logic [6:0]            upset;

  assign rule8_queue = entry_queue_i;
  assign rule8_addr  = {rule8_base_q + (AXI_ADDR_W - 5)'(rule8_slot_q), 5'd0};

  logic [5:0]            rule8_slot;
  err_entry_t            rule8_next;

  assign rule8_slot = entry_idx_i & 6'(~(~7'd0 << ring_log2_i[rule8_queue]));

  always_comb begin
    rule8_next       = '0;
    rule8_next.code  = ERR_BAD_DESC;
    rule8_next.queue[QW-1:0] = rule8_queue_q;
    rule8_next.info  = rule8_tag_q;
    rule8_next.addr  = rule8_addr;
  end

  mrn_tmr_reg #(
    .WIDTH     (QW),
    .HAS_RESET (1'b0)
  ) u_rule8_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (rule8_queue),
    .q_o    (rule8_queue_q),
    .upset_o(upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH     (TAG_W),
    .HAS_RESET (1'b0)
  ) u_rule8_tag (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (entry_tag_i),
    .q_o    (rule8_tag_q),
    .upset_o(upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH     (6),
    .HAS_RESET (1'b0)
  ) u_rule8_slot (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (rule8_slot),
    .q_o    (rule8_slot_q),
    .upset_o(upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH     (AXI_ADDR_W - 5),
    .HAS_RESET (1'b0)
  ) u_rule8_base (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (sq_base_i[rule8_queue][AXI_ADDR_W-1:5]),
    .q_o    (rule8_base_q),
    .upset_o(upset[3])
  );

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_rule8_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (bad_log_i || !fetch_err_valid_i),
    .d_i    (bad_log_i),
    .q_o    (rule8_valid_q),
    .upset_o(upset[4])
  );

  mrn_tmr_reg #(
    .WIDTH     ($bits(err_entry_t)),
    .HAS_RESET (1'b0)
  ) u_rule8_next (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (rule8_next),
    .q_o    (rule8_next_q),
    .upset_o(upset[5])
  );

  mrn_tmr_reg #(
    .WIDTH     ($bits(err_entry_t)),
    .HAS_RESET (1'b0)
  ) u_rule8_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (bad_log_i),
    .d_i    (rule8_next_q),
    .q_o    (rule8_entry_q),
    .upset_o(upset[6])
  );

  assign rule8_valid_o = rule8_valid_q;
  assign rule8_entry_o = rule8_entry_q;
  assign upset_o       = (upset != '0);

endmodule
