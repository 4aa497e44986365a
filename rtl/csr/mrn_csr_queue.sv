// =============================================================================
// mrn_csr_queue.sv
// Ring registers, doorbell rule and queue commands
// =============================================================================

module mrn_csr_queue
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_csr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // completed write and its word address
  input  logic                  write_done_i,
  input  logic [APB_ADDR_W-1:2] paddr_i,
  input  logic [APB_DATA_W-1:0] pwdata_i,
  output logic                  pslverr_o,

  // queue window decode
  output logic [QID_W-1:0] queue_sel_o,
  output logic             shadow_write_o,
  output logic             cmd_write_o,
  output logic             db_log_o,

  // registers for the read multiplexer
  output logic [AXI_ADDR_W-1:SQ_BASE_LSB] sq_base_o   [NUM_QUEUES],
  output logic [AXI_ADDR_W-1:CQ_BASE_LSB] cq_base_o   [NUM_QUEUES],
  output logic [                     2:0] ring_log2_o [NUM_QUEUES],
  output logic [              RIDX_W-1:0] sq_prod_o   [NUM_QUEUES],
  output logic [              RIDX_W-1:0] cq_cons_o   [NUM_QUEUES],
  output logic [          NUM_QUEUES-1:0] db_refused_o,
  output logic [          NUM_QUEUES-1:0] stopped_o,

  mrn_qctl_if.csr qctl,
  mrn_cq_if.csr   cq,

  output logic upset_o
);

  // ring entries S, 0 while the queue is disabled
  function automatic logic [RIDX_W:0] ring_entries(logic [2:0] log2);
    if (log2 == 3'd0 || 32'(log2) > MAX_RING_LOG) return '0;
    return (RIDX_W + 1)'(1'b1) << log2;
  endfunction

  // ===========================================================================
  // Queue window
  // ===========================================================================
  logic             is_queue;
  logic [      3:0] queue_word;
  logic [      3:0] queue_raw;
  logic             queue_in_range;
  logic [QID_W-1:0] queue_sel;
  logic             queue_write;

  assign is_queue       = (paddr_i[11:10] == 2'b01);
  assign queue_word     = paddr_i[5:2];
  assign queue_raw      = paddr_i[9:6];
  assign queue_in_range = (32'(queue_raw) < NUM_QUEUES);
  assign queue_sel      = queue_raw[QID_W-1:0];
  assign queue_write    = write_done_i && is_queue && queue_in_range;

  // ===========================================================================
  // Queue state
  // ===========================================================================
  logic [AXI_ADDR_W-1:SQ_BASE_LSB] sq_base_q    [NUM_QUEUES];
  logic [AXI_ADDR_W-1:CQ_BASE_LSB] cq_base_q    [NUM_QUEUES];
  logic [                     2:0] ring_log2_q  [NUM_QUEUES];
  logic [              RIDX_W-1:0] sq_prod_q    [NUM_QUEUES];
  logic [              RIDX_W-1:0] cq_cons_q    [NUM_QUEUES];
  logic [          NUM_QUEUES-1:0] db_refused_q;
  logic [          NUM_QUEUES-1:0] stopped_q;
  logic [          NUM_QUEUES-1:0] cmd_pause_q;
  logic [          NUM_QUEUES-1:0] cmd_resume_q;
  logic [          NUM_QUEUES-1:0] cmd_abort_q;

  // ===========================================================================
  // Selected queue and write checks
  // ===========================================================================
  logic [              RIDX_W-1:0] sel_sq_prod;
  logic [              RIDX_W-1:0] sel_sq_cons;
  logic [              RIDX_W-1:0] sel_cq_prod;
  logic [              RIDX_W-1:0] sel_cq_cons;
  logic                            sel_busy;
  logic [              RIDX_W-1:0] write_index;
  logic [          NUM_QUEUES-1:0] db_ok_vec;
  logic [          NUM_QUEUES-1:0] cons_ok_vec;
  logic                            db_ok;
  logic                            cons_ok;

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

  // writes that the contexts and the error log act on
  assign queue_sel_o    = queue_sel;
  assign shadow_write_o = wr_shadow;
  assign cmd_write_o    = wr_cmd;
  assign db_log_o       = db_refused;

  // ===========================================================================
  // Queue registers
  // ===========================================================================
  localparam int unsigned QUEUE_REGS = 10;

  logic [NUM_QUEUES-1:0] ring_clear;
  logic [NUM_QUEUES-1:0] ring_clear_q;
  logic [           2:0] ring_size_q;
  logic [NUM_QUEUES-1:0] queue_upset;
  logic [           1:0] ring_upset;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    logic                  selected;
    logic [QUEUE_REGS-1:0] reg_upset;
    logic [    RIDX_W-1:0] sq_prod_d;
    logic [    RIDX_W-1:0] cq_cons_d;
    logic                  db_refused_d;
    logic                  stopped_d;

    assign selected      = (queue_sel == QID_W'(unsigned'(q)));
    assign ring_clear[q] = wr_ring_size && selected;

    // bases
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
      .upset_o(reg_upset[2])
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
      .upset_o(reg_upset[3])
    );

    mrn_tmr_reg #(
      .WIDTH(RIDX_W)
    ) u_cq_cons (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (cq_cons_d),
      .q_o    (cq_cons_q[q]),
      .upset_o(reg_upset[4])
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
      .upset_o(reg_upset[5])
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
      .upset_o(reg_upset[6])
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
      .upset_o(reg_upset[7])
    );

    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_cmd_resume (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (wr_cmd && selected && pwdata_i[CMD_RESUME]),
      .q_o    (cmd_resume_q[q]),
      .upset_o(reg_upset[8])
    );

    mrn_tmr_reg #(
      .WIDTH(1)
    ) u_cmd_abort (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (wr_cmd && selected && pwdata_i[CMD_ABORT]),
      .q_o    (cmd_abort_q[q]),
      .upset_o(reg_upset[9])
    );

    assign queue_upset[q]    = |reg_upset;

    assign qctl.sq_base[q]   = {sq_base_q[q], SQ_BASE_LSB'(0)};
    assign qctl.ring_log2[q] = ring_log2_q[q];
    assign qctl.sq_prod[q]   = sq_prod_q[q];
    assign cq.cq_base[q]     = {cq_base_q[q], CQ_BASE_LSB'(0)};
    assign cq.ring_log2[q]   = ring_log2_q[q];
    assign cq.cq_cons[q]     = cq_cons_q[q];

    assign sq_base_o[q]      = sq_base_q[q];
    assign cq_base_o[q]      = cq_base_q[q];
    assign ring_log2_o[q]    = ring_log2_q[q];
    assign sq_prod_o[q]      = sq_prod_q[q];
    assign cq_cons_o[q]      = cq_cons_q[q];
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
    .upset_o(ring_upset[1])
  );

  assign qctl.ring_clear = ring_clear_q;
  assign cq.ring_clear   = ring_clear_q;
  assign qctl.cmd_pause  = cmd_pause_q;
  assign qctl.cmd_resume = cmd_resume_q;
  assign qctl.cmd_abort  = cmd_abort_q;

  assign db_refused_o    = db_refused_q;
  assign stopped_o       = stopped_q;
  assign upset_o         = (|queue_upset) || (|ring_upset);

endmodule
