// =============================================================================
// mrn_csr_global.sv
// Global settings, coalescing, error log and clear pulses
// =============================================================================

module mrn_csr_global
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_csr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // write decode
  input logic                  global_write_i,
  input logic [           7:0] global_word_i,
  input logic                  stat_clear_write_i,
  input logic [APB_DATA_W-1:0] pwdata_i,

  // error log sources
  input logic             db_log_i,
  input logic [QID_W-1:0] queue_sel_i,
  input logic             scrub_report_i,
  input logic [QID_W-1:0] scrub_report_queue_i,

  // registers for the read multiplexer
  output logic [      NUM_ENGINES-1:0] eng_offline_o,
  output logic [                 15:0] age_limit_o,
  output logic [AXI_ADDR_W-1:COMB_LSB] comb_base_o,
  output logic [       IRQ_GROUPS-1:0] irq_enable_o,
  output logic                         err_irq_enable_o,
  output logic [                  7:0] coal_count_o    [IRQ_GROUPS],
  output logic [                 15:0] coal_timer_o    [IRQ_GROUPS],

  mrn_qctl_if.csr qctl,
  mrn_cq_if.csr   cq,
  mrn_comb_if.csr comb,
  mrn_err_if.src  err,

  output logic upset_o
);

  logic       [      NUM_ENGINES-1:0] eng_offline_q;
  logic       [                 15:0] age_limit_q;
  logic       [AXI_ADDR_W-1:COMB_LSB] comb_base_q;
  logic                               comb_inv_q;
  logic       [           CBUF_W-1:0] comb_inv_buf_q;
  logic       [       IRQ_GROUPS-1:0] irq_enable_q;
  logic                               err_irq_enable_q;
  logic                               log_pop_q;
  logic                               log_clear_ovf_q;
  logic       [                  7:0] coal_count_q     [IRQ_GROUPS];
  logic       [                 15:0] coal_timer_q     [IRQ_GROUPS];
  logic                               err_valid_q;
  err_entry_t                         err_entry_q;
  logic       [                  8:0] global_upset;

  // ===========================================================================
  // Settings
  // ===========================================================================
  mrn_tmr_reg #(
    .WIDTH(NUM_ENGINES)
  ) u_eng_offline (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write_i && global_word_i == G_ENG_CTRL),
    .d_i    (pwdata_i[NUM_ENGINES-1:0]),
    .q_o    (eng_offline_q),
    .upset_o(global_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH      (16),
    .RESET_VALUE(AGE_LIMIT_RESET)
  ) u_age_limit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write_i && global_word_i == G_AGE_LIMIT),
    .d_i    (pwdata_i[15:0]),
    .q_o    (age_limit_q),
    .upset_o(global_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH(AXI_ADDR_W - COMB_LSB)
  ) u_comb_base (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write_i && global_word_i == G_COMB_BASE),
    .d_i    (pwdata_i[AXI_ADDR_W-1:COMB_LSB]),
    .q_o    (comb_base_q),
    .upset_o(global_upset[2])
  );

  // buffers at or above the build's count are ignored
  logic comb_inv_d;

  assign comb_inv_d = global_write_i && (global_word_i == G_COMB_INV) &&
                      (32'(pwdata_i[CBUF_W-1:0]) < NUM_COMB_BUFS);

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_comb_inv (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (comb_inv_d),
    .q_o    (comb_inv_q),
    .upset_o(global_upset[3])
  );

  mrn_tmr_reg #(
    .WIDTH(CBUF_W)
  ) u_comb_inv_buf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write_i && global_word_i == G_COMB_INV),
    .d_i    (pwdata_i[CBUF_W-1:0]),
    .q_o    (comb_inv_buf_q),
    .upset_o(global_upset[4])
  );

  mrn_tmr_reg #(
    .WIDTH(IRQ_GROUPS)
  ) u_irq_enable (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write_i && global_word_i == G_IRQ_ENABLE),
    .d_i    (pwdata_i[IRQ_GROUPS-1:0]),
    .q_o    (irq_enable_q),
    .upset_o(global_upset[5])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_err_irq_enable (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write_i && global_word_i == G_IRQ_ENABLE),
    .d_i    (pwdata_i[ERR_IRQ_BIT]),
    .q_o    (err_irq_enable_q),
    .upset_o(global_upset[6])
  );

  // single-cycle pulses to mrn_cpl
  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_log_pop (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (global_write_i && (global_word_i == G_LOG_POP)),
    .q_o    (log_pop_q),
    .upset_o(global_upset[7])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_log_clear_ovf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (global_write_i && (global_word_i == G_LOG_STATUS) && pwdata_i[LOG_OVF_BIT]),
    .q_o    (log_clear_ovf_q),
    .upset_o(global_upset[8])
  );

  // ===========================================================================
  // Coalescing
  // ===========================================================================
  // settings stored for mrn_cpl
  logic [IRQ_GROUPS-1:0] group_upset;

  for (genvar g = 0; g < IRQ_GROUPS; g++) begin : g_group
    logic [1:0] reg_upset;

    mrn_tmr_reg #(
      .WIDTH(8)
    ) u_coal_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (global_write_i && global_word_i == G_COAL + 8'(unsigned'(2 * g))),
      .d_i    (pwdata_i[7:0]),
      .q_o    (coal_count_q[g]),
      .upset_o(reg_upset[0])
    );

    mrn_tmr_reg #(
      .WIDTH(16)
    ) u_coal_timer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (global_write_i && global_word_i == G_COAL + 8'(unsigned'(2 * g + 1))),
      .d_i    (pwdata_i[15:0]),
      .q_o    (coal_timer_q[g]),
      .upset_o(reg_upset[1])
    );

    assign group_upset[g]   = |reg_upset;

    assign cq.coal_count[g] = coal_count_q[g];
    assign cq.coal_timer[g] = coal_timer_q[g];

    assign coal_count_o[g]  = coal_count_q[g];
    assign coal_timer_o[g]  = coal_timer_q[g];
  end

  // ===========================================================================
  // Error log entries
  // ===========================================================================
  // A refused doorbell takes the port, and a scrubber report in the same
  // cycle has already held itself back. The address and reserved fields are
  // always 0 and are not stored.
  typedef struct packed {
    logic [15:0] info;
    logic [3:0]  queue_index;
    err_code_e   code;
  } err_stored_t;

  err_stored_t err_stored_d;
  err_stored_t err_stored_q;
  logic [1:0] err_upset;

  always_comb begin
    err_stored_d = '0;
    if (db_log_i) begin
      err_stored_d.code                   = ERR_DOORBELL;
      err_stored_d.queue_index[QID_W-1:0] = queue_sel_i;
      err_stored_d.info                   = 16'(pwdata_i[RIDX_W-1:0]);
    end else begin
      err_stored_d.code                   = ERR_SCRUB;
      err_stored_d.queue_index[QID_W-1:0] = scrub_report_queue_i;
    end
  end

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_err_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (db_log_i || scrub_report_i),
    .q_o    (err_valid_q),
    .upset_o(err_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH($bits(err_stored_t))
  ) u_err_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (db_log_i || scrub_report_i),
    .d_i    (err_stored_d),
    .q_o    (err_stored_q),
    .upset_o(err_upset[1])
  );

  always_comb begin
    err_entry_q       = '0;
    err_entry_q.code  = err_stored_q.code;
    err_entry_q.queue = err_stored_q.queue_index;
    err_entry_q.info  = err_stored_q.info;
  end

  assign err.valid = err_valid_q;
  assign err.entry = err_entry_q;

  // ===========================================================================
  // Acknowledges and clears
  // ===========================================================================
  // Acknowledges and statistics clears act in the cycle after their write,
  // so that a signal or count in that cycle is kept.
  logic                  irq_status_write;
  logic [IRQ_GROUPS-1:0] irq_clear_q;
  logic                  err_irq_clear_q;
  logic [           3:0] stat_clear_q;
  logic [           2:0] clear_upset;

  assign irq_status_write = global_write_i && (global_word_i == G_IRQ_STATUS);

  mrn_tmr_reg #(
    .WIDTH(IRQ_GROUPS)
  ) u_irq_clear (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (irq_status_write ? pwdata_i[IRQ_GROUPS-1:0] : '0),
    .q_o    (irq_clear_q),
    .upset_o(clear_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_err_irq_clear (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (irq_status_write && pwdata_i[ERR_IRQ_BIT]),
    .q_o    (err_irq_clear_q),
    .upset_o(clear_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH(4)
  ) u_stat_clear (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (stat_clear_write_i ? pwdata_i[3:0] : '0),
    .q_o    (stat_clear_q),
    .upset_o(clear_upset[2])
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign qctl.eng_offline = eng_offline_q;
  assign qctl.age_limit = age_limit_q;
  assign comb.base = {comb_base_q, COMB_LSB'(0)};
  assign comb.inv_valid = comb_inv_q;
  assign comb.inv_buf = comb_inv_buf_q;
  assign cq.irq_enable = irq_enable_q;
  assign cq.err_irq_enable = err_irq_enable_q;
  assign cq.log_clear_overflow = log_clear_ovf_q;
  assign cq.log_pop = log_pop_q;
  assign cq.irq_clear = irq_clear_q;
  assign cq.err_irq_clear = err_irq_clear_q;
  assign cq.stat_clear = stat_clear_q;

  assign eng_offline_o = eng_offline_q;
  assign age_limit_o = age_limit_q;
  assign comb_base_o = comb_base_q;
  assign irq_enable_o = irq_enable_q;
  assign err_irq_enable_o = err_irq_enable_q;

  assign upset_o = (|global_upset) || (|group_upset) || (|err_upset) || (|clear_upset);

endmodule
