// =============================================================================
// mrn_csr_ctx.sv
// Shadow and active contexts, generations and commit
// =============================================================================

module mrn_csr_ctx
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_csr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // write decode
  input logic [     QID_W-1:0] queue_sel_i,
  input logic                  shadow_write_i,
  input logic                  cmd_write_i,
  input logic                  global_write_i,
  input logic [           7:0] global_word_i,
  input logic [CTX_WORD_W-1:0] wdata_i,

  // scrubber write-back
  input logic [NUM_QUEUES-1:0] scrub_fix_i,
  input logic [CTX_WORD_W-1:0] scrub_fix_word_i,

  // contexts
  output logic [     CTX_W-1:0] shadow_o    [NUM_QUEUES],
  output logic [CTX_WORD_W-1:0] active_o    [NUM_QUEUES],
  output logic [     GEN_W-1:0] gen_o       [NUM_QUEUES],
  output logic [     GEN_W-1:0] gen_next_o  [NUM_QUEUES],
  output logic [CTX_WORD_W-1:0] ecc_inject_o,

  // commit taking effect
  output logic [NUM_QUEUES-1:0] commit_o,
  output logic [CTX_WORD_W-1:0] commit_word_o,

  mrn_qctl_if.csr qctl,

  output logic upset_o
);

  logic [     CTX_W-1:0] shadow_q        [NUM_QUEUES];
  logic [CTX_WORD_W-1:0] active_q        [NUM_QUEUES];
  logic [     GEN_W-1:0] gen_q           [NUM_QUEUES];
  logic [     GEN_W-1:0] gen_next        [NUM_QUEUES];
  logic [           1:0] prio_q          [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] is_decode_q;
  logic [NUM_QUEUES-1:0] commit_q;
  logic [CTX_WORD_W-1:0] ecc_inject_q;

  // ===========================================================================
  // Commit
  // ===========================================================================
  // A commit is registered with its coded word at the end of the APB cycle.
  // It takes effect in the next cycle: its pulse leaves, a capture of its
  // queue takes the registered word, and the array and GEN are written at
  // the end of that cycle.
  logic                  commit;
  logic [CTX_WORD_W-1:0] commit_code;
  logic [CTX_WORD_W-1:0] commit_word;
  logic [CTX_WORD_W-1:0] commit_word_q;
  logic [           1:0] commit_prio_q;
  logic                  commit_decode_q;
  logic [           3:0] commit_upset;

  assign commit = cmd_write_i && wdata_i[CMD_COMMIT];

  mrn_csr_secded_enc u_commit_enc (
    .data_i(shadow_q[queue_sel_i]),
    .word_o(commit_code)
  );

  assign commit_word = commit_code ^ ecc_inject_q;

  // The data registers load only with a commit, and commit_q qualifies
  // them. Loading in every cycle would fill all three copies with the
  // unknown data of an idle bus, which simulation reports as an upset.
  mrn_tmr_reg #(
    .WIDTH    (CTX_WORD_W),
    .HAS_RESET(1'b0)
  ) u_commit_word (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (commit),
    .d_i    (commit_word),
    .q_o    (commit_word_q),
    .upset_o(commit_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH    (2),
    .HAS_RESET(1'b0)
  ) u_commit_prio (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (commit),
    .d_i    (shadow_q[queue_sel_i][8:7]),
    .q_o    (commit_prio_q),
    .upset_o(commit_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH    (1),
    .HAS_RESET(1'b0)
  ) u_commit_decode (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (commit),
    .d_i    (shadow_q[queue_sel_i][0]),
    .q_o    (commit_decode_q),
    .upset_o(commit_upset[2])
  );

  // ===========================================================================
  // Per queue
  // ===========================================================================
  // The active words are the only registers held in one copy on every build,
  // because SECDED and the scrubber protect them.
  localparam int unsigned CTX_REGS = 5;

  logic [NUM_QUEUES-1:0] commit_pulse;
  logic [NUM_QUEUES-1:0] queue_upset;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic                  selected;
    logic [  CTX_REGS-1:0] reg_upset;
    logic                  active_en;
    logic [CTX_WORD_W-1:0] active_d;

    assign selected        = (queue_sel_i == QID_W'(unsigned'(q)));
    assign commit_pulse[q] = commit && selected;

    mrn_tmr_reg #(
      .WIDTH(CTX_W)
    ) u_shadow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (shadow_write_i && selected),
      .d_i    (wdata_i[CTX_W-1:0]),
      .q_o    (shadow_q[q]),
      .upset_o(reg_upset[0])
    );

    // commit, or the scrubber's write-back of a corrected word
    assign active_en = commit_q[q] || scrub_fix_i[q];
    assign active_d  = commit_q[q] ? commit_word_q : scrub_fix_word_i;

    mrn_tmr_reg #(
      .WIDTH (CTX_WORD_W),
      .TRIPLE(1'b0)
    ) u_active (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (active_en),
      .d_i    (active_d),
      .q_o    (active_q[q]),
      .upset_o(reg_upset[1])
    );

    // The incremented GEN is formed per queue, so the capture selects it and
    // no adder follows the capture's queue select.
    assign gen_next[q] = gen_q[q] + 1'b1;

    mrn_tmr_reg #(
      .WIDTH(GEN_W)
    ) u_gen (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (commit_q[q]),
      .d_i    (gen_next[q]),
      .q_o    (gen_q[q]),
      .upset_o(reg_upset[2])
    );

    mrn_tmr_reg #(
      .WIDTH(2)
    ) u_prio (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (commit_q[q]),
      .d_i    (commit_prio_q),
      .q_o    (prio_q[q]),
      .upset_o(reg_upset[3])
    );

    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_is_decode (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (commit_q[q]),
      .d_i    (commit_decode_q),
      .q_o    (is_decode_q[q]),
      .upset_o(reg_upset[4])
    );

    assign queue_upset[q]      = |reg_upset;

    assign qctl.q_prio[q]      = prio_q[q];
    assign qctl.q_is_decode[q] = is_decode_q[q];

    assign shadow_o[q]         = shadow_q[q];
    assign active_o[q]         = active_q[q];
    assign gen_o[q]            = gen_q[q];
    assign gen_next_o[q]       = gen_next[q];
  end

  mrn_tmr_reg #(
    .WIDTH(NUM_QUEUES)
  ) u_commit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (commit_pulse),
    .q_o    (commit_q),
    .upset_o(commit_upset[3])
  );

  // ===========================================================================
  // Error injection
  // ===========================================================================
  // injection mask is consumed by the next commit
  logic [CTX_WORD_W-1:0] ecc_inject_d;
  logic                  inject_upset;

  always_comb begin
    ecc_inject_d = ecc_inject_q;
    if (global_write_i && global_word_i == G_ECC_INJECT) begin
      ecc_inject_d = wdata_i;
    end else if (commit) begin
      ecc_inject_d = '0;
    end
  end

  mrn_tmr_reg #(
    .WIDTH(CTX_WORD_W)
  ) u_ecc_inject (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (ecc_inject_d),
    .q_o    (ecc_inject_q),
    .upset_o(inject_upset)
  );

  assign qctl.cmd_commit = commit_q;

  assign commit_o        = commit_q;
  assign commit_word_o   = commit_word_q;
  assign ecc_inject_o    = ecc_inject_q;
  assign upset_o         = (|commit_upset) || (|queue_upset) || inject_upset;

endmodule
