// =============================================================================
// mrn_csr.sv
// APB4 registers, queue rings and contexts
// =============================================================================

module mrn_csr
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_csr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB4 slave
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [APB_ADDR_W-1:0] paddr_i,
  input  logic [APB_DATA_W-1:0] pwdata_i,
  input  logic [           3:0] pstrb_i,
  input  logic [           2:0] pprot_i,
  output logic [APB_DATA_W-1:0] prdata_o,
  output logic                  pready_o,
  output logic                  pslverr_o,

  mrn_qctl_if.csr qctl,
  mrn_cq_if.csr   cq,
  mrn_comb_if.csr comb,
  mrn_err_if.src  err
);

  // ===========================================================================
  // APB access
  // ===========================================================================
  logic       write_done;
  logic       global_write;
  logic [7:0] global_word;
  logic       stat_clear_write;
  logic [9:0] read_addr_q;
  logic       apb_upset;

  mrn_csr_apb u_apb (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .psel_i            (psel_i),
    .penable_i         (penable_i),
    .pwrite_i          (pwrite_i),
    .paddr_i           (paddr_i),
    .pready_o          (pready_o),
    .write_done_o      (write_done),
    .global_write_o    (global_write),
    .global_word_o     (global_word),
    .stat_clear_write_o(stat_clear_write),
    .read_addr_o       (read_addr_q),
    .cq                (cq),
    .upset_o           (apb_upset)
  );

  // ===========================================================================
  // Queue registers
  // ===========================================================================
  logic [               QID_W-1:0] queue_sel;
  logic                            shadow_write;
  logic                            cmd_write;
  logic                            db_refused;
  logic [AXI_ADDR_W-1:SQ_BASE_LSB] sq_base_q    [NUM_QUEUES];
  logic [AXI_ADDR_W-1:CQ_BASE_LSB] cq_base_q    [NUM_QUEUES];
  logic [                     2:0] ring_log2_q  [NUM_QUEUES];
  logic [              RIDX_W-1:0] sq_prod_q    [NUM_QUEUES];
  logic [              RIDX_W-1:0] cq_cons_q    [NUM_QUEUES];
  logic [          NUM_QUEUES-1:0] db_refused_q;
  logic [          NUM_QUEUES-1:0] stopped_q;
  logic                            queue_upset;

  mrn_csr_queue u_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_done_i  (write_done),
    .paddr_i       (paddr_i[APB_ADDR_W-1:2]),
    .pwdata_i      (pwdata_i),
    .pslverr_o     (pslverr_o),
    .queue_sel_o   (queue_sel),
    .shadow_write_o(shadow_write),
    .cmd_write_o   (cmd_write),
    .db_log_o      (db_refused),
    .sq_base_o     (sq_base_q),
    .cq_base_o     (cq_base_q),
    .ring_log2_o   (ring_log2_q),
    .sq_prod_o     (sq_prod_q),
    .cq_cons_o     (cq_cons_q),
    .db_refused_o  (db_refused_q),
    .stopped_o     (stopped_q),
    .qctl          (qctl),
    .cq            (cq),
    .upset_o       (queue_upset)
  );

  // ===========================================================================
  // Contexts and commit
  // ===========================================================================
  logic [     CTX_W-1:0] shadow_q       [NUM_QUEUES];
  logic [CTX_WORD_W-1:0] active_q       [NUM_QUEUES];
  logic [     GEN_W-1:0] gen_q          [NUM_QUEUES];
  logic [     GEN_W-1:0] gen_next       [NUM_QUEUES];
  logic [CTX_WORD_W-1:0] ecc_inject_q;
  logic [NUM_QUEUES-1:0] commit_q;
  logic [CTX_WORD_W-1:0] commit_word_q;
  logic [NUM_QUEUES-1:0] scrub_fix;
  logic [CTX_WORD_W-1:0] scrub_fix_word;
  logic                  ctx_upset;

  mrn_csr_ctx u_ctx (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .queue_sel_i     (queue_sel),
    .shadow_write_i  (shadow_write),
    .cmd_write_i     (cmd_write),
    .global_write_i  (global_write),
    .global_word_i   (global_word),
    .wdata_i         (pwdata_i[CTX_WORD_W-1:0]),
    .scrub_fix_i     (scrub_fix),
    .scrub_fix_word_i(scrub_fix_word),
    .shadow_o        (shadow_q),
    .active_o        (active_q),
    .gen_o           (gen_q),
    .gen_next_o      (gen_next),
    .ecc_inject_o    (ecc_inject_q),
    .commit_o        (commit_q),
    .commit_word_o   (commit_word_q),
    .qctl            (qctl),
    .upset_o         (ctx_upset)
  );

  // ===========================================================================
  // Capture
  // ===========================================================================
  logic [ECC_CNT_W-1:0] ecc_single_q;
  logic [ECC_CNT_W-1:0] ecc_double_q;
  logic                 cap_upset;

  mrn_csr_cap u_cap (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .active_i      (active_q),
    .gen_i         (gen_q),
    .gen_next_i    (gen_next),
    .commit_i      (commit_q),
    .commit_word_i (commit_word_q),
    .global_write_i(global_write),
    .global_word_i (global_word),
    .ecc_single_o  (ecc_single_q),
    .ecc_double_o  (ecc_double_q),
    .qctl          (qctl),
    .upset_o       (cap_upset)
  );

  // ===========================================================================
  // Scrubber
  // ===========================================================================
  logic                   scrub_period_write;
  logic                   scrub_count_clear;
  logic [SCRUB_PER_W-1:0] scrub_period;
  logic [ APB_DATA_W-1:0] scrub_count;
  logic                   scrub_report;
  logic [      QID_W-1:0] scrub_report_queue;
  logic                   scrub_upset;

  assign scrub_period_write = global_write && (global_word == G_SCRUB_PERIOD);
  assign scrub_count_clear  = global_write && (global_word == G_SCRUB_COUNT);

  if (SCRUB_CONTEXT) begin : g_scrub
    mrn_csr_scrub u_scrub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .period_write_i(scrub_period_write),
      .period_i      (pwdata_i[SCRUB_PER_W-1:0]),
      .count_clear_i (scrub_count_clear),
      .active_i      (active_q),
      .commit_i      (commit_q),
      .doorbell_log_i(db_refused),
      .period_o      (scrub_period),
      .count_o       (scrub_count),
      .fix_o         (scrub_fix),
      .fix_word_o    (scrub_fix_word),
      .report_o      (scrub_report),
      .report_queue_o(scrub_report_queue),
      .upset_o       (scrub_upset)
    );
  end else begin : g_no_scrub
    assign scrub_period       = '0;
    assign scrub_count        = '0;
    assign scrub_fix          = '0;
    assign scrub_fix_word     = '0;
    assign scrub_report       = 1'b0;
    assign scrub_report_queue = '0;
    assign scrub_upset        = 1'b0;
  end

  // ===========================================================================
  // Global registers
  // ===========================================================================
  logic [      NUM_ENGINES-1:0] eng_offline_q;
  logic [                 15:0] age_limit_q;
  logic [AXI_ADDR_W-1:COMB_LSB] comb_base_q;
  logic [       IRQ_GROUPS-1:0] irq_enable_q;
  logic                         err_irq_enable_q;
  logic [                  7:0] coal_count_q     [IRQ_GROUPS];
  logic [                 15:0] coal_timer_q     [IRQ_GROUPS];
  logic                         global_upset;

  mrn_csr_global u_global (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .global_write_i      (global_write),
    .global_word_i       (global_word),
    .stat_clear_write_i  (stat_clear_write),
    .pwdata_i            (pwdata_i),
    .db_log_i            (db_refused),
    .queue_sel_i         (queue_sel),
    .scrub_report_i      (scrub_report),
    .scrub_report_queue_i(scrub_report_queue),
    .eng_offline_o       (eng_offline_q),
    .age_limit_o         (age_limit_q),
    .comb_base_o         (comb_base_q),
    .irq_enable_o        (irq_enable_q),
    .err_irq_enable_o    (err_irq_enable_q),
    .coal_count_o        (coal_count_q),
    .coal_timer_o        (coal_timer_q),
    .qctl                (qctl),
    .cq                  (cq),
    .comb                (comb),
    .err                 (err),
    .upset_o             (global_upset)
  );

  // ===========================================================================
  // Upsets
  // ===========================================================================
  // An upset in cycle t, here or in mrn_sched, reaches upset_q in t + 2. The
  // flags of this section report into own_upset, so that their own upsets
  // keep the same delay.
  logic own_upset;
  logic own_upset_q;
  logic own_flag_upset;
  logic upset_q;
  logic upset_status_q;
  logic upset_ack_q;
  logic [2:0] status_upset;

  assign own_upset = apb_upset || queue_upset || ctx_upset || cap_upset || scrub_upset ||
                     global_upset || (|status_upset);

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_own_upset (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (own_upset || own_flag_upset),
    .q_o    (own_upset_q),
    .upset_o(own_flag_upset)
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_upset (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (own_upset_q || qctl.upset),
    .q_o    (upset_q),
    .upset_o(status_upset[0])
  );

  // UPSET_STATUS clears at the end of w + 1 unless an upset sets it then
  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_upset_ack (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (global_write && (global_word == G_UPSET_STATUS) && pwdata_i[0]),
    .q_o    (upset_ack_q),
    .upset_o(status_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_upset_status (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (upset_q || (upset_status_q && !upset_ack_q)),
    .q_o    (upset_status_q),
    .upset_o(status_upset[2])
  );

  assign cq.upset = upset_q;

  // ===========================================================================
  // Read data
  // ===========================================================================
  // Every select below comes from read_addr_q, and every register is read as
  // it is held in the completing cycle.
  logic [           7:0] read_word;
  logic [           3:0] read_queue_word;
  logic [     QID_W-1:0] read_sel;
  logic                  read_global;
  logic                  read_queue;
  logic [    RIDX_W-1:0] read_sq_cons;
  logic [    RIDX_W-1:0] read_cq_prod;
  logic [     CTX_W-1:0] read_ctx;
  logic                  read_single;
  logic                  read_double;
  logic [    RIDX_W-1:0] in_flight;
  logic [APB_DATA_W-1:0] read_data;

  assign read_word       = read_addr_q[7:0];
  assign read_queue_word = read_addr_q[3:0];
  assign read_sel        = read_addr_q[4+:QID_W];
  assign read_global     = (read_addr_q[9:8] == 2'b00);
  assign read_queue      = (read_addr_q[9:8] == 2'b01) && (32'(read_addr_q[7:4]) < NUM_QUEUES);
  assign read_sq_cons    = qctl.sq_cons[read_sel];
  assign read_cq_prod    = cq.cq_prod[read_sel];

  mrn_csr_secded_dec u_read_dec (
    .word_i  (active_q[read_sel]),
    .data_o  (read_ctx),
    .single_o(read_single),
    .double_o(read_double)
  );

  assign in_flight = read_sq_cons - read_cq_prod;

  always_comb begin
    read_data = '0;
    if (read_addr_q[9]) begin
      read_data = cq.stat_rdata;
    end else if (read_global) begin
      case (read_word)
        G_ID: begin
          read_data[7:0]   = 8'(NUM_QUEUES);
          read_data[11:8]  = 4'(NUM_ENGINES);
          read_data[15:12] = 4'(MAX_L);
          read_data[23:16] = 8'(PE_PER_PATH);
          read_data[29:24] = 6'(JOB_ENTRIES);
          read_data[30]    = SCRUB_CONTEXT;
          read_data[31]    = TRIPLE_STATE;
        end
        G_ENG_CTRL:     read_data[NUM_ENGINES-1:0] = eng_offline_q;
        G_ENG_STATUS: begin
          read_data[NUM_ENGINES-1:0]          = qctl.eng_busy;
          read_data[OFFLINE_LSB+:NUM_ENGINES] = eng_offline_q & qctl.eng_idle;
        end
        G_AGE_LIMIT:    read_data[15:0] = age_limit_q;
        G_COMB_BASE:    read_data = {comb_base_q, COMB_LSB'(0)};
        G_ECC_INJECT:   read_data[CTX_WORD_W-1:0] = ecc_inject_q;
        G_ECC_COUNT:    read_data = {ecc_double_q, ecc_single_q};
        G_IRQ_STATUS: begin
          read_data[IRQ_GROUPS-1:0] = cq.irq_pending;
          read_data[ERR_IRQ_BIT]    = cq.err_irq_pending;
        end
        G_IRQ_ENABLE: begin
          read_data[IRQ_GROUPS-1:0] = irq_enable_q;
          read_data[ERR_IRQ_BIT]    = err_irq_enable_q;
        end
        G_LOG_STATUS: begin
          read_data[3:0]         = cq.log_count;
          read_data[LOG_OVF_BIT] = cq.log_overflow;
        end
        G_LOG_INFO: begin
          if (cq.log_valid) read_data = cq.log_head[31:0];
        end
        G_LOG_ADDR:     read_data = cq.log_valid ? cq.log_head.addr : '0;
        G_VERSION:      read_data[15:0] = {VERSION_MAJOR, VERSION_MINOR};
        G_SCRUB_PERIOD: read_data[SCRUB_PER_W-1:0] = scrub_period;
        G_SCRUB_COUNT:  read_data = scrub_count;
        G_UPSET_STATUS: read_data[0] = upset_status_q;
        default: begin
          for (int unsigned g = 0; g < IRQ_GROUPS; g++) begin
            if (read_word == G_COAL + 8'(unsigned'(2 * g))) read_data[7:0] = coal_count_q[g];
            if (read_word == G_COAL + 8'(unsigned'(2 * g + 1))) read_data[15:0] = coal_timer_q[g];
          end
        end
      endcase
    end else if (read_queue) begin
      case (read_queue_word)
        Q_SQ_BASE:   read_data = {sq_base_q[read_sel], SQ_BASE_LSB'(0)};
        Q_CQ_BASE:   read_data = {cq_base_q[read_sel], CQ_BASE_LSB'(0)};
        Q_RING_SIZE: read_data[2:0] = ring_log2_q[read_sel];
        Q_SQ_PROD:   read_data[RIDX_W-1:0] = sq_prod_q[read_sel];
        Q_SQ_CONS:   read_data[RIDX_W-1:0] = read_sq_cons;
        Q_CQ_PROD:   read_data[RIDX_W-1:0] = read_cq_prod;
        Q_CQ_CONS:   read_data[RIDX_W-1:0] = cq_cons_q[read_sel];
        Q_SHADOW:    read_data[CTX_W-1:0] = shadow_q[read_sel];
        Q_ACTIVE:    read_data[CTX_W-1:0] = read_ctx;
        Q_GEN:       read_data[GEN_W-1:0] = gen_q[read_sel];
        Q_STATUS: begin
          read_data[0] = qctl.q_paused[read_sel];
          read_data[1] = stopped_q[read_sel] || qctl.q_paused[read_sel] ||
                         qctl.q_aborting[read_sel] || qctl.q_cpl_stopped[read_sel];
          read_data[2] = qctl.q_aborting[read_sel];
          read_data[3] = qctl.q_cpl_stopped[read_sel];
          read_data[4] = db_refused_q[read_sel];
          read_data[FLIGHT_LSB+:RIDX_W] = in_flight;
        end
        default:     read_data = '0;
      endcase
    end
  end

  assign prdata_o = read_data;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================
  // Strobes and protection are ignored by the register map, and the read-port
  // error flags are not needed because ACTIVE_CTX shows the corrected data.
  logic unused_inputs;
  assign unused_inputs = ^{pstrb_i, pprot_i, read_single, read_double};

endmodule
