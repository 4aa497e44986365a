// =============================================================================
// mrn_csr.sv
// APB4 registers, queue rings and contexts
// =============================================================================

module mrn_csr
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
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
  // Register map
  // ===========================================================================

  // global registers, word index within 0x000-0x3FC
  // verilog_format: off
  localparam logic [7:0] G_ID           = 8'h00;
  localparam logic [7:0] G_ENG_CTRL     = 8'h01;
  localparam logic [7:0] G_ENG_STATUS   = 8'h02;
  localparam logic [7:0] G_AGE_LIMIT    = 8'h03;
  localparam logic [7:0] G_COMB_BASE    = 8'h04;
  localparam logic [7:0] G_COMB_INV     = 8'h05;
  localparam logic [7:0] G_ECC_INJECT   = 8'h06;
  localparam logic [7:0] G_ECC_COUNT    = 8'h07;
  localparam logic [7:0] G_IRQ_STATUS   = 8'h08;
  localparam logic [7:0] G_IRQ_ENABLE   = 8'h09;
  localparam logic [7:0] G_LOG_STATUS   = 8'h0A;
  localparam logic [7:0] G_LOG_INFO     = 8'h0B;
  localparam logic [7:0] G_LOG_ADDR     = 8'h0C;
  localparam logic [7:0] G_LOG_POP      = 8'h0D;
  localparam logic [7:0] G_VERSION      = 8'h0E;
  localparam logic [7:0] G_COAL         = 8'h10;
  localparam logic [7:0] G_SCRUB_PERIOD = 8'h18;
  localparam logic [7:0] G_SCRUB_COUNT  = 8'h19;
  localparam logic [7:0] G_UPSET_STATUS = 8'h1A;
  // verilog_format: on

  // STAT_CLEAR, the only writable statistics address
  localparam logic [APB_ADDR_W-1:0] STAT_CLEAR_ADDR = APB_ADDR_W'(12'hC80);

  // queue registers, word index within 0x400 + 0x40 * q
  // verilog_format: off
  localparam logic [3:0] Q_SQ_BASE   = 4'h0;
  localparam logic [3:0] Q_CQ_BASE   = 4'h1;
  localparam logic [3:0] Q_RING_SIZE = 4'h2;
  localparam logic [3:0] Q_SQ_PROD   = 4'h3;
  localparam logic [3:0] Q_SQ_CONS   = 4'h4;
  localparam logic [3:0] Q_CQ_PROD   = 4'h5;
  localparam logic [3:0] Q_CQ_CONS   = 4'h6;
  localparam logic [3:0] Q_SHADOW    = 4'h7;
  localparam logic [3:0] Q_ACTIVE    = 4'h8;
  localparam logic [3:0] Q_GEN       = 4'h9;
  localparam logic [3:0] Q_CMD       = 4'hA;
  localparam logic [3:0] Q_STATUS    = 4'hB;
  // verilog_format: on

  // CMD bits
  // verilog_format: off
  localparam int unsigned CMD_COMMIT   = 0;
  localparam int unsigned CMD_PAUSE    = 1;
  localparam int unsigned CMD_RESUME   = 2;
  localparam int unsigned CMD_ABORT    = 3;
  localparam int unsigned CMD_CLEAR_DB = 4;
  // verilog_format: on

  // field positions
  // verilog_format: off
  localparam int unsigned SQ_BASE_LSB  = 5;
  localparam int unsigned CQ_BASE_LSB  = 4;
  localparam int unsigned COMB_LSB     = 4;
  localparam int unsigned MAX_RING_LOG = 6;
  localparam int unsigned ERR_IRQ_BIT  = 16;
  localparam int unsigned LOG_OVF_BIT  = 8;
  localparam int unsigned OFFLINE_LSB  = 8;
  localparam int unsigned FLIGHT_LSB   = 8;
  localparam int unsigned ECC_CNT_W    = 16;
  localparam int unsigned SCRUB_PER_W  = 16;
  // verilog_format: on

  localparam logic [15:0] AGE_LIMIT_RESET = 16'd2048;
  localparam logic [7:0]  VERSION_MAJOR   = 8'd1;
  localparam logic [7:0]  VERSION_MINOR   = 8'd2;

  // ring entries S, 0 while the queue is disabled
  function automatic logic [RIDX_W:0] ring_entries(logic [2:0] log2);
    if (log2 == 3'd0 || 32'(log2) > MAX_RING_LOG) return '0;
    return (RIDX_W + 1)'(1'b1) << log2;
  endfunction

  // ===========================================================================
  // APB access
  // ===========================================================================
  logic             access;
  logic             access_done;
  logic             write_done;
  logic             is_global;
  logic             is_queue;
  logic             is_stat;
  logic [      7:0] global_word;
  logic [      3:0] queue_word;
  logic [      3:0] queue_raw;
  logic             queue_in_range;
  logic [QID_W-1:0] queue_sel;
  logic             stat_read;
  logic             stat_start;
  logic             stat_rd_q;
  logic             stat_wait_q;
  logic             setup;
  logic             read_stat_q;
  logic             read_stat_d;
  logic [      9:0] read_addr_q;
  logic [      3:0] apb_upset;

  assign access         = psel_i && penable_i;
  assign setup          = psel_i && !penable_i;
  assign is_global      = (paddr_i[11:10] == 2'b00);
  assign is_queue       = (paddr_i[11:10] == 2'b01);
  assign is_stat        = paddr_i[11];
  assign global_word    = paddr_i[9:2];
  assign queue_word     = paddr_i[5:2];
  assign queue_raw      = paddr_i[9:6];
  assign queue_in_range = (32'(queue_raw) < NUM_QUEUES);
  assign queue_sel      = queue_raw[QID_W-1:0];

  // The word address and the statistics flag are registered in the setup
  // phase, and the read multiplexer and PREADY take them from there, so no
  // path runs from the APB address to prdata_o or pready_o. The address only
  // selects data and is loaded before every access, so it has no reset.
  always_comb begin
    read_stat_d = read_stat_q;
    if (setup) begin
      read_stat_d = !pwrite_i && is_stat;
    end
  end

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_read_stat (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (read_stat_d),
    .q_o    (read_stat_q),
    .upset_o(apb_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH    (10),
    .HAS_RESET(1'b0)
  ) u_read_addr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (setup),
    .d_i    (paddr_i[11:2]),
    .q_o    (read_addr_q),
    .upset_o(apb_upset[1])
  );

  // A statistics read sends a registered strobe in its second cycle and
  // completes in its third, when the counter RAM's data is back. The write
  // decode leaves out the reset, which has a large fan-out, because every
  // register it enables is reset in that cycle anyway.
  assign stat_read      = access && read_stat_q;
  assign stat_start     = stat_read && !stat_rd_q && !stat_wait_q;
  assign pready_o       = rst_ni && !(stat_read && !stat_wait_q);
  assign access_done    = access && !(stat_read && !stat_wait_q);
  assign write_done     = access_done && pwrite_i;

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_stat_rd (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (stat_start),
    .q_o    (stat_rd_q),
    .upset_o(apb_upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_stat_wait (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (stat_rd_q),
    .q_o    (stat_wait_q),
    .upset_o(apb_upset[3])
  );

  assign cq.stat_rd   = stat_rd_q;
  assign cq.stat_addr = read_addr_q;

  // ===========================================================================
  // Queue state
  // ===========================================================================
  logic       [AXI_ADDR_W-1:SQ_BASE_LSB] sq_base_q        [NUM_QUEUES];
  logic       [AXI_ADDR_W-1:CQ_BASE_LSB] cq_base_q        [NUM_QUEUES];
  logic       [                     2:0] ring_log2_q      [NUM_QUEUES];
  logic       [              RIDX_W-1:0] sq_prod_q        [NUM_QUEUES];
  logic       [              RIDX_W-1:0] cq_cons_q        [NUM_QUEUES];
  logic       [               CTX_W-1:0] shadow_q         [NUM_QUEUES];
  logic       [          CTX_WORD_W-1:0] active_q         [NUM_QUEUES];
  logic       [               GEN_W-1:0] gen_q            [NUM_QUEUES];
  logic       [               GEN_W-1:0] gen_next         [NUM_QUEUES];
  logic       [                     1:0] prio_q           [NUM_QUEUES];
  logic       [          NUM_QUEUES-1:0] is_decode_q;
  logic       [          NUM_QUEUES-1:0] db_refused_q;
  logic       [          NUM_QUEUES-1:0] stopped_q;
  logic       [          NUM_QUEUES-1:0] cmd_pause_q;
  logic       [          NUM_QUEUES-1:0] cmd_resume_q;
  logic       [          NUM_QUEUES-1:0] cmd_abort_q;

  // ===========================================================================
  // Global state
  // ===========================================================================
  logic       [         NUM_ENGINES-1:0] eng_offline_q;
  logic       [                    15:0] age_limit_q;
  logic       [   AXI_ADDR_W-1:COMB_LSB] comb_base_q;
  logic                                  comb_inv_q;
  logic       [              CBUF_W-1:0] comb_inv_buf_q;
  logic       [          CTX_WORD_W-1:0] ecc_inject_q;
  logic       [           ECC_CNT_W-1:0] ecc_single_q;
  logic       [           ECC_CNT_W-1:0] ecc_double_q;
  logic       [          IRQ_GROUPS-1:0] irq_enable_q;
  logic                                  err_irq_enable_q;
  logic                                  log_pop_q;
  logic                                  log_clear_ovf_q;
  logic       [                     7:0] coal_count_q     [IRQ_GROUPS];
  logic       [                    15:0] coal_timer_q     [IRQ_GROUPS];
  logic                                  err_valid_q;
  err_entry_t                            err_entry_q;

  // ===========================================================================
  // Selected queue and write checks
  // ===========================================================================
  logic       [              RIDX_W-1:0] sel_sq_prod;
  logic       [              RIDX_W-1:0] sel_sq_cons;
  logic       [              RIDX_W-1:0] sel_cq_prod;
  logic       [              RIDX_W-1:0] sel_cq_cons;
  logic                                  sel_busy;
  logic       [              RIDX_W-1:0] write_index;
  logic       [          NUM_QUEUES-1:0] db_ok_vec;
  logic       [          NUM_QUEUES-1:0] cons_ok_vec;
  logic                                  db_ok;
  logic                                  cons_ok;

  assign sel_sq_prod = sq_prod_q[queue_sel];
  assign sel_sq_cons = qctl.sq_cons[queue_sel];
  assign sel_cq_prod = cq.cq_prod[queue_sel];
  assign sel_cq_cons = cq_cons_q[queue_sel];
  assign write_index = pwdata_i[RIDX_W-1:0];

  assign sel_busy = !qctl.q_idle[queue_sel] || (sel_sq_prod != sel_sq_cons) ||
                    (sel_sq_cons != sel_cq_prod) || (sel_cq_prod != sel_cq_cons);

  // Index checks are formed for every queue from the write data and only
  // selected by the address, to keep the queue multiplexers off the path
  // into the index registers.
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_check
    logic [  RIDX_W:0] entries;
    logic [RIDX_W-1:0] db_count;
    logic [RIDX_W-1:0] db_step;
    logic [RIDX_W-1:0] cons_step;
    logic [RIDX_W-1:0] cons_avail;

    assign entries = ring_entries(ring_log2_q[q]);

    // The advance must not exceed the new count, so that a jump of exactly
    // S on a full 64-entry ring is not taken as a wrap back to CQ_CONS.
    assign db_count     = write_index - cq_cons_q[q];
    assign db_step      = write_index - sq_prod_q[q];
    assign db_ok_vec[q] = ({1'b0, db_count} <= entries) && (db_step <= db_count);

    // same reasoning for the consumer, which may never pass CQ_PROD
    assign cons_step      = write_index - cq_cons_q[q];
    assign cons_avail     = cq.cq_prod[q] - cq_cons_q[q];
    assign cons_ok_vec[q] = (cons_step <= cons_avail) && ({1'b0, cons_avail} <= entries);
  end

  assign db_ok   = db_ok_vec[queue_sel];
  assign cons_ok = cons_ok_vec[queue_sel];

  // ===========================================================================
  // Write events
  // ===========================================================================
  logic queue_write;
  logic wr_sq_base;
  logic wr_cq_base;
  logic wr_ring_size;
  logic db_accept;
  logic wr_sq_prod;
  logic db_refused;
  logic wr_cq_cons;
  logic wr_shadow;
  logic wr_cmd;
  logic refused;
  logic global_write;

  assign queue_write = write_done && is_queue && queue_in_range;
  assign wr_sq_base = queue_write && (queue_word == Q_SQ_BASE) && !sel_busy;
  assign wr_cq_base = queue_write && (queue_word == Q_CQ_BASE);
  assign wr_ring_size = queue_write && (queue_word == Q_RING_SIZE) && !sel_busy;
  assign db_accept = db_ok && !qctl.q_aborting[queue_sel];
  assign wr_sq_prod = queue_write && (queue_word == Q_SQ_PROD);
  assign db_refused = queue_write && (queue_word == Q_SQ_PROD) && !db_accept;
  assign wr_cq_cons = queue_write && (queue_word == Q_CQ_CONS);
  assign wr_shadow = queue_write && (queue_word == Q_SHADOW);
  assign wr_cmd = queue_write && (queue_word == Q_CMD);

  assign refused = ((queue_word == Q_SQ_BASE || queue_word == Q_RING_SIZE) && sel_busy) ||
                   ((queue_word == Q_CQ_CONS) && !cons_ok);
  assign pslverr_o = rst_ni && queue_write && refused;
  assign global_write = write_done && is_global;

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
  logic [NUM_QUEUES-1:0] commit_q;
  logic [CTX_WORD_W-1:0] commit_word_q;
  logic [           1:0] commit_prio_q;
  logic                  commit_decode_q;
  logic [           2:0] commit_upset;

  assign commit = wr_cmd && pwdata_i[CMD_COMMIT];

  mrn_csr_secded_enc u_commit_enc (
    .data_i(shadow_q[queue_sel]),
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
    .d_i    (shadow_q[queue_sel][8:7]),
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
    .d_i    (shadow_q[queue_sel][0]),
    .q_o    (commit_decode_q),
    .upset_o(commit_upset[2])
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

  // data stages load with the capture, for the same reason
  assign cap_bypass = commit_q[qctl.cap_queue];
  assign cap_word_d = cap_bypass ? commit_word_q : active_q[qctl.cap_queue];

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
    .d_i    (cap_bypass ? gen_next[qctl.cap_queue] : gen_q[qctl.cap_queue]),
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
  // Scrubber
  // ===========================================================================
  logic                   scrub_period_write;
  logic                   scrub_count_clear;
  logic [SCRUB_PER_W-1:0] scrub_period;
  logic [ APB_DATA_W-1:0] scrub_count;
  logic [ NUM_QUEUES-1:0] scrub_fix;
  logic [ CTX_WORD_W-1:0] scrub_fix_word;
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
  // Queue registers
  // ===========================================================================
  // The active words are the only registers held in one copy on every build,
  // because SECDED and the scrubber protect them.
  localparam int unsigned QUEUE_REGS = 15;

  logic [NUM_QUEUES-1:0] ring_clear;
  logic [NUM_QUEUES-1:0] commit_pulse;
  logic [NUM_QUEUES-1:0] ring_clear_q;
  logic [           2:0] ring_size_q;
  logic [NUM_QUEUES-1:0] queue_upset;
  logic [           2:0] ring_upset;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic                  selected;
    logic [QUEUE_REGS-1:0] reg_upset;
    logic [    RIDX_W-1:0] sq_prod_d;
    logic [    RIDX_W-1:0] cq_cons_d;
    logic                  db_refused_d;
    logic                  stopped_d;
    logic                  active_en;
    logic [CTX_WORD_W-1:0] active_d;

    assign selected        = (queue_sel == QID_W'(unsigned'(q)));
    assign ring_clear[q]   = wr_ring_size && selected;
    assign commit_pulse[q] = commit && selected;

    // bases and shadow context
    mrn_tmr_reg #(
      .WIDTH(AXI_ADDR_W - SQ_BASE_LSB)
    ) u_sq_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (wr_sq_base && selected),
      .d_i    (pwdata_i[AXI_ADDR_W-1:SQ_BASE_LSB]),
      .q_o    (sq_base_q[q]),
      .upset_o(reg_upset[0])
    );

    mrn_tmr_reg #(
      .WIDTH(AXI_ADDR_W - CQ_BASE_LSB)
    ) u_cq_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (wr_cq_base && selected),
      .d_i    (pwdata_i[AXI_ADDR_W-1:CQ_BASE_LSB]),
      .q_o    (cq_base_q[q]),
      .upset_o(reg_upset[1])
    );

    mrn_tmr_reg #(
      .WIDTH(CTX_W)
    ) u_shadow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (wr_shadow && selected),
      .d_i    (pwdata_i[CTX_W-1:0]),
      .q_o    (shadow_q[q]),
      .upset_o(reg_upset[2])
    );

    // The ring takes its new size in the cycle of the registered clear,
    // together with SQ_CONS and CQ_PROD in the other units.
    mrn_tmr_reg #(
      .WIDTH(3)
    ) u_ring_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (ring_clear_q[q]),
      .d_i    (ring_size_q),
      .q_o    (ring_log2_q[q]),
      .upset_o(reg_upset[3])
    );

    // the checks are applied per queue, off the select path
    always_comb begin
      sq_prod_d = sq_prod_q[q];
      cq_cons_d = cq_cons_q[q];
      if (ring_clear_q[q]) begin
        sq_prod_d = '0;
        cq_cons_d = '0;
      end
      if (wr_sq_prod && selected && db_ok_vec[q] && !qctl.q_aborting[q]) begin
        sq_prod_d = write_index;
      end
      if (wr_cq_cons && selected && cons_ok_vec[q]) cq_cons_d = write_index;
    end

    mrn_tmr_reg #(
      .WIDTH(RIDX_W)
    ) u_sq_prod (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (sq_prod_d),
      .q_o    (sq_prod_q[q]),
      .upset_o(reg_upset[4])
    );

    mrn_tmr_reg #(
      .WIDTH(RIDX_W)
    ) u_cq_cons (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (cq_cons_d),
      .q_o    (cq_cons_q[q]),
      .upset_o(reg_upset[5])
    );

    // commit, or the scrubber's write-back of a corrected word
    assign active_en = commit_q[q] || scrub_fix[q];
    assign active_d  = commit_q[q] ? commit_word_q : scrub_fix_word;

    mrn_tmr_reg #(
      .WIDTH (CTX_WORD_W),
      .TRIPLE(1'b0)
    ) u_active (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (active_en),
      .d_i    (active_d),
      .q_o    (active_q[q]),
      .upset_o(reg_upset[6])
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
      .upset_o(reg_upset[7])
    );

    mrn_tmr_reg #(
      .WIDTH(2)
    ) u_prio (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (commit_q[q]),
      .d_i    (commit_prio_q),
      .q_o    (prio_q[q]),
      .upset_o(reg_upset[8])
    );

    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_is_decode (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (commit_q[q]),
      .d_i    (commit_decode_q),
      .q_o    (is_decode_q[q]),
      .upset_o(reg_upset[9])
    );

    // doorbell refusal flag
    always_comb begin
      db_refused_d = db_refused_q[q];
      if (db_refused && selected) begin
        db_refused_d = 1'b1;
      end else if (wr_cmd && selected && pwdata_i[CMD_CLEAR_DB]) begin
        db_refused_d = 1'b0;
      end
    end

    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_db_refused (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (db_refused_d),
      .q_o    (db_refused_q[q]),
      .upset_o(reg_upset[10])
    );

    // fetch stop requested by pause or abort
    always_comb begin
      stopped_d = stopped_q[q];
      if (wr_cmd && selected && (pwdata_i[CMD_PAUSE] || pwdata_i[CMD_ABORT])) begin
        stopped_d = 1'b1;
      end else if (wr_cmd && selected && pwdata_i[CMD_RESUME]) begin
        stopped_d = 1'b0;
      end
    end

    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_stopped (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (stopped_d),
      .q_o    (stopped_q[q]),
      .upset_o(reg_upset[11])
    );

    // command pulses
    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_cmd_pause (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (wr_cmd && selected && pwdata_i[CMD_PAUSE]),
      .q_o    (cmd_pause_q[q]),
      .upset_o(reg_upset[12])
    );

    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_cmd_resume (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (wr_cmd && selected && pwdata_i[CMD_RESUME]),
      .q_o    (cmd_resume_q[q]),
      .upset_o(reg_upset[13])
    );

    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_cmd_abort (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (wr_cmd && selected && pwdata_i[CMD_ABORT]),
      .q_o    (cmd_abort_q[q]),
      .upset_o(reg_upset[14])
    );

    assign queue_upset[q]      = |reg_upset;

    assign qctl.sq_base[q]     = {sq_base_q[q], SQ_BASE_LSB'(0)};
    assign qctl.ring_log2[q]   = ring_log2_q[q];
    assign qctl.sq_prod[q]     = sq_prod_q[q];
    assign qctl.q_prio[q]      = prio_q[q];
    assign qctl.q_is_decode[q] = is_decode_q[q];
    assign cq.cq_base[q]       = {cq_base_q[q], CQ_BASE_LSB'(0)};
    assign cq.ring_log2[q]     = ring_log2_q[q];
    assign cq.cq_cons[q]       = cq_cons_q[q];
  end

  mrn_tmr_reg #(
    .WIDTH(NUM_QUEUES)
  ) u_ring_clear (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (ring_clear),
    .q_o    (ring_clear_q),
    .upset_o(ring_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH(NUM_QUEUES)
  ) u_commit (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (commit_pulse),
    .q_o    (commit_q),
    .upset_o(ring_upset[1])
  );

  // values above 6 disable the queue
  mrn_tmr_reg #(
    .WIDTH    (3),
    .HAS_RESET(1'b0)
  ) u_ring_size (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (wr_ring_size),
    .d_i    ((32'(pwdata_i[2:0]) > MAX_RING_LOG) ? 3'd0 : pwdata_i[2:0]),
    .q_o    (ring_size_q),
    .upset_o(ring_upset[2])
  );

  assign qctl.ring_clear = ring_clear_q;
  assign qctl.cmd_commit = commit_q;
  assign cq.ring_clear   = ring_clear_q;
  assign qctl.cmd_pause  = cmd_pause_q;
  assign qctl.cmd_resume = cmd_resume_q;
  assign qctl.cmd_abort  = cmd_abort_q;

  // ===========================================================================
  // Global registers
  // ===========================================================================
  logic [           9:0] global_upset;
  logic [CTX_WORD_W-1:0] ecc_inject_d;

  mrn_tmr_reg #(
    .WIDTH(NUM_ENGINES)
  ) u_eng_offline (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write && global_word == G_ENG_CTRL),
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
    .en_i   (global_write && global_word == G_AGE_LIMIT),
    .d_i    (pwdata_i[15:0]),
    .q_o    (age_limit_q),
    .upset_o(global_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH(AXI_ADDR_W - COMB_LSB)
  ) u_comb_base (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write && global_word == G_COMB_BASE),
    .d_i    (pwdata_i[AXI_ADDR_W-1:COMB_LSB]),
    .q_o    (comb_base_q),
    .upset_o(global_upset[2])
  );

  // buffers at or above the build's count are ignored
  logic comb_inv_d;

  assign comb_inv_d = global_write && (global_word == G_COMB_INV) &&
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
    .en_i   (global_write && global_word == G_COMB_INV),
    .d_i    (pwdata_i[CBUF_W-1:0]),
    .q_o    (comb_inv_buf_q),
    .upset_o(global_upset[4])
  );

  // injection mask is consumed by the next commit
  always_comb begin
    ecc_inject_d = ecc_inject_q;
    if (global_write && global_word == G_ECC_INJECT) begin
      ecc_inject_d = pwdata_i[CTX_WORD_W-1:0];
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
    .upset_o(global_upset[5])
  );

  mrn_tmr_reg #(
    .WIDTH(IRQ_GROUPS)
  ) u_irq_enable (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write && global_word == G_IRQ_ENABLE),
    .d_i    (pwdata_i[IRQ_GROUPS-1:0]),
    .q_o    (irq_enable_q),
    .upset_o(global_upset[6])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_err_irq_enable (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (global_write && global_word == G_IRQ_ENABLE),
    .d_i    (pwdata_i[ERR_IRQ_BIT]),
    .q_o    (err_irq_enable_q),
    .upset_o(global_upset[7])
  );

  // single-cycle pulses to mrn_cpl
  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_log_pop (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (global_write && (global_word == G_LOG_POP)),
    .q_o    (log_pop_q),
    .upset_o(global_upset[8])
  );

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_log_clear_ovf (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (global_write && (global_word == G_LOG_STATUS) && pwdata_i[LOG_OVF_BIT]),
    .q_o    (log_clear_ovf_q),
    .upset_o(global_upset[9])
  );

  // coalescing settings, stored for mrn_cpl
  logic [IRQ_GROUPS-1:0] group_upset;

  for (genvar g = 0; g < IRQ_GROUPS; g++) begin : g_group
    logic [1:0] reg_upset;

    mrn_tmr_reg #(
      .WIDTH(8)
    ) u_coal_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (global_write && global_word == G_COAL + 8'(unsigned'(2 * g))),
      .d_i    (pwdata_i[7:0]),
      .q_o    (coal_count_q[g]),
      .upset_o(reg_upset[0])
    );

    mrn_tmr_reg #(
      .WIDTH(16)
    ) u_coal_timer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (global_write && global_word == G_COAL + 8'(unsigned'(2 * g + 1))),
      .d_i    (pwdata_i[15:0]),
      .q_o    (coal_timer_q[g]),
      .upset_o(reg_upset[1])
    );

    assign group_upset[g]   = |reg_upset;

    assign cq.coal_count[g] = coal_count_q[g];
    assign cq.coal_timer[g] = coal_timer_q[g];
  end

  // ECC counters, counting from the registered check. A clear and a count
  // in one cycle leave a count of one. The clear only selects, so the APB
  // decode stays off the saturating adders.
  logic [ECC_CNT_W-1:0] ecc_single_next;
  logic [ECC_CNT_W-1:0] ecc_double_next;
  logic                 ecc_count_clear;
  logic [          1:0] ecc_upset;

  assign ecc_count_clear = global_write && (global_word == G_ECC_COUNT);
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

  // Error log entries. A refused doorbell takes the port, and a scrubber
  // report in the same cycle has already held itself back. The address and
  // reserved fields are always 0 and are not stored.
  typedef struct packed {
    logic [15:0] info;
    logic [3:0]  queue_index;
    err_code_e   code;
  } err_stored_t;

  err_stored_t err_stored_d;
  err_stored_t err_stored_q;
  logic [1:0]  err_upset;

  always_comb begin
    err_stored_d = '0;
    if (db_refused) begin
      err_stored_d.code                   = ERR_DOORBELL;
      err_stored_d.queue_index[QID_W-1:0] = queue_sel;
      err_stored_d.info                   = 16'(write_index);
    end else begin
      err_stored_d.code                   = ERR_SCRUB;
      err_stored_d.queue_index[QID_W-1:0] = scrub_report_queue;
    end
  end

  mrn_tmr_reg #(
    .WIDTH(1)
  ) u_err_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (db_refused || scrub_report),
    .q_o    (err_valid_q),
    .upset_o(err_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH($bits(err_stored_t))
  ) u_err_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (db_refused || scrub_report),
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

  assign err.valid             = err_valid_q;
  assign err.entry             = err_entry_q;

  assign qctl.eng_offline      = eng_offline_q;
  assign qctl.age_limit        = age_limit_q;
  assign comb.base             = {comb_base_q, COMB_LSB'(0)};
  assign comb.inv_valid        = comb_inv_q;
  assign comb.inv_buf          = comb_inv_buf_q;
  assign cq.irq_enable         = irq_enable_q;
  assign cq.err_irq_enable     = err_irq_enable_q;
  assign cq.log_clear_overflow = log_clear_ovf_q;

  // Acknowledges and statistics clears act in the cycle after their write,
  // so that a signal or count in that cycle is kept.
  logic                  irq_status_write;
  logic [IRQ_GROUPS-1:0] irq_clear_q;
  logic                  err_irq_clear_q;
  logic [           3:0] stat_clear_q;
  logic [           2:0] clear_upset;

  assign irq_status_write = global_write && (global_word == G_IRQ_STATUS);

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
    .d_i    ((write_done && paddr_i == STAT_CLEAR_ADDR) ? pwdata_i[3:0] : '0),
    .q_o    (stat_clear_q),
    .upset_o(clear_upset[2])
  );

  assign cq.irq_clear     = irq_clear_q;
  assign cq.err_irq_clear = err_irq_clear_q;
  assign cq.stat_clear    = stat_clear_q;
  assign cq.log_pop       = log_pop_q;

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

  assign own_upset = (|apb_upset) || (|commit_upset) || (|cap_upset) || scrub_upset ||
                     (|queue_upset) || (|ring_upset) || (|global_upset) || (|group_upset) ||
                     (|ecc_upset) || (|err_upset) || (|clear_upset) || (|status_upset);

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
  assign unused_inputs = ^{pstrb_i, pprot_i, paddr_i[1:0], read_single, read_double};

endmodule
