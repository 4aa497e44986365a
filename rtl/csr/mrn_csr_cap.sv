// =============================================================================
// mrn_csr_cap.sv
// Context capture, SECDED check and error counts
// =============================================================================

module mrn_csr_cap
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_csr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // contexts and the commit taking effect
  input logic [CTX_WORD_W-1:0] active_i     [NUM_QUEUES],
  input logic [     GEN_W-1:0] gen_i        [NUM_QUEUES],
  input logic [     GEN_W-1:0] gen_next_i   [NUM_QUEUES],
  input logic [NUM_QUEUES-1:0] commit_i,
  input logic [CTX_WORD_W-1:0] commit_word_i,

  // ECC_COUNT
  input  logic                 global_write_i,
  input  logic [          7:0] global_word_i,
  output logic [ECC_CNT_W-1:0] ecc_single_o,
  output logic [ECC_CNT_W-1:0] ecc_double_o,

  mrn_qctl_if.csr qctl,

  output logic upset_o
);

  // ===========================================================================
  // Capture
  // ===========================================================================
  // Stage 1 reads the queue's word and generation in the capture cycle.
  // Stage 2 checks the code. The scheduler takes the stage 2 registers.
  logic                  cap_read_q;
  logic                  cap_bypass;
  logic [CTX_WORD_W-1:0] cap_word_q;
  logic [CTX_WORD_W-1:0] cap_word_d;
  logic [     GEN_W-1:0] cap_read_gen_q;
  logic [     CTX_W-1:0] cap_data;
  logic                  cap_single;
  logic                  cap_double;
  logic                  cap_check_q;
  logic [     CTX_W-1:0] cap_ctx_q;
  logic [     GEN_W-1:0] cap_gen_q;
  logic                  cap_single_q;
  logic                  cap_double_q;
  logic                  count_single;
  logic                  count_double;
  logic [           7:0] cap_upset;

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_cap_read (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (qctl.cap_valid),
    .q_o    (cap_read_q),
    .upset_o(cap_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_cap_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (cap_read_q),
    .q_o    (cap_check_q),
    .upset_o(cap_upset[1])
  );

  // data stages load with the capture, as the commit registers do
  assign cap_bypass = commit_i[qctl.cap_queue];
  assign cap_word_d = cap_bypass ? commit_word_i : active_i[qctl.cap_queue];

  mrn_tmr_reg #(
    .WIDTH    (CTX_WORD_W),
    .HAS_RESET(1'b0)
  ) u_cap_word (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (qctl.cap_valid),
    .d_i    (cap_word_d),
    .q_o    (cap_word_q),
    .upset_o(cap_upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH    (GEN_W),
    .HAS_RESET(1'b0)
  ) u_cap_read_gen (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (qctl.cap_valid),
    .d_i    (cap_bypass ? gen_next_i[qctl.cap_queue] : gen_i[qctl.cap_queue]),
    .q_o    (cap_read_gen_q),
    .upset_o(cap_upset[3])
  );

  mrn_csr_secded_dec u_cap_dec (
    .word_i  (cap_word_q),
    .data_o  (cap_data),
    .single_o(cap_single),
    .double_o(cap_double)
  );

  mrn_tmr_reg #(
    .WIDTH    (CTX_W),
    .HAS_RESET(1'b0)
  ) u_cap_ctx (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (cap_read_q),
    .d_i    (cap_data),
    .q_o    (cap_ctx_q),
    .upset_o(cap_upset[4])
  );

  mrn_tmr_reg #(
    .WIDTH    (GEN_W),
    .HAS_RESET(1'b0)
  ) u_cap_gen (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (cap_read_q),
    .d_i    (cap_read_gen_q),
    .q_o    (cap_gen_q),
    .upset_o(cap_upset[5])
  );

  mrn_tmr_reg #(
    .WIDTH    (1),
    .HAS_RESET(1'b0)
  ) u_cap_single (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (cap_read_q),
    .d_i    (cap_single),
    .q_o    (cap_single_q),
    .upset_o(cap_upset[6])
  );

  mrn_tmr_reg #(
    .WIDTH    (1),
    .HAS_RESET(1'b0)
  ) u_cap_double (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (cap_read_q),
    .d_i    (cap_double),
    .q_o    (cap_double_q),
    .upset_o(cap_upset[7])
  );

  assign qctl.cap_ctx     = ctx_t'(cap_ctx_q);
  assign qctl.cap_gen     = cap_gen_q;
  assign qctl.cap_ecc_dbl = cap_double_q;

  assign count_single     = cap_check_q && cap_single_q;
  assign count_double     = cap_check_q && cap_double_q;

  // ===========================================================================
  // Error counters
  // ===========================================================================
  // The counters count from the registered check. A clear and a count in
  // one cycle leave a count of one. The clear only selects, so the APB
  // decode stays off the saturating adders.
  logic [ECC_CNT_W-1:0] ecc_single_q;
  logic [ECC_CNT_W-1:0] ecc_double_q;
  logic [ECC_CNT_W-1:0] ecc_single_next;
  logic [ECC_CNT_W-1:0] ecc_double_next;
  logic                 ecc_count_clear;
  logic [          1:0] ecc_upset;

  assign ecc_count_clear = global_write_i && (global_word_i == G_ECC_COUNT);
  assign ecc_single_next = ecc_single_q + ECC_CNT_W'(count_single && !(&ecc_single_q));
  assign ecc_double_next = ecc_double_q + ECC_CNT_W'(count_double && !(&ecc_double_q));

  mrn_tmr_reg #(
    .WIDTH(ECC_CNT_W)
  ) u_ecc_single (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (ecc_count_clear ? ECC_CNT_W'(count_single) : ecc_single_next),
    .q_o    (ecc_single_q),
    .upset_o(ecc_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH(ECC_CNT_W)
  ) u_ecc_double (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (ecc_count_clear ? ECC_CNT_W'(count_double) : ecc_double_next),
    .q_o    (ecc_double_q),
    .upset_o(ecc_upset[1])
  );

  assign ecc_single_o = ecc_single_q;
  assign ecc_double_o = ecc_double_q;
  assign upset_o      = (|cap_upset) || (|ecc_upset);

endmodule
