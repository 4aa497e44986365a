// =============================================================================
// mrn_sched_fetch.sv
// Descriptor read, capture and descriptor checks
// =============================================================================

module mrn_sched_fetch
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter int unsigned NQ          = NUM_QUEUES,
  parameter int unsigned FETCH_DEPTH = 16,
  parameter int unsigned GROUP_MAX   = 4,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned CNT_W = $clog2(FETCH_DEPTH + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,

  // registered grant of the arbiter
  input  logic                  pick_valid_i,
  input  logic [QW-1:0]         pick_queue_i,
  input  logic [RIDX_W-1:0]     pick_idx_i,
  input  logic [JOB_ID_W-1:0]   pick_entry_i,
  input  logic                  pick_abort_i,
  input  logic                  pick_ring_end_i,
  input  logic [AXI_ADDR_W-1:0] pick_addr_i,
  output logic                  take_o,
  output logic                  room_o,

  // descriptor read channel
  output logic                  req_valid_o,
  input  logic                  req_ready_i,
  output logic [AXI_ADDR_W-1:0] req_addr_o,
  output logic [15:0]           req_len_o,
  input  logic                  dat_valid_i,
  input  logic [AXI_DATA_W-1:0] dat_data_i,
  input  logic                  dat_last_i,
  input  logic                  dat_err_i,

  // context capture
  output logic                  cap_valid_o,
  output logic [QW-1:0]         cap_queue_o,
  input  ctx_t                  cap_ctx_i,
  input  logic [GEN_W-1:0]      cap_gen_i,
  input  logic                  cap_ecc_dbl_i,
  input  logic [NQ-1:0]         cap_abort_i,

  // captured job into the table
  output logic                  cap_fire_o,
  output logic [JOB_ID_W-1:0]   cap_entry_o,
  output job_t                  cap_job_o,
  output status_e               cap_status_o,
  output logic                  cap_pause_o,

  // captured tag read into the tag buffer
  output logic                  tag_fire_o,
  output logic                  tag_last_o,

  // error log
  output logic                  err_valid_o,
  output err_entry_t            err_entry_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  localparam int unsigned PEND_W   = QW + 1 + JOB_ID_W + RIDX_W + AXI_ADDR_W;
  localparam int unsigned GROUP_W  = $clog2(GROUP_MAX + 1);
  localparam int unsigned PTR_W    = (FETCH_DEPTH > 1) ? $clog2(FETCH_DEPTH) : 1;

  // A tag read carries its tag-buffer share in place of a job-table entry.
  typedef struct packed {
    logic [QW-1:0]         qid;
    logic                  tag_read;
    logic [JOB_ID_W-1:0]   entry;
    logic [RIDX_W-1:0]     idx;
    logic [AXI_ADDR_W-1:0] addr;
  } pend_t;

  logic                  req_valid_q;
  logic [AXI_ADDR_W-1:0] req_addr_q;
  logic [GROUP_W-1:0]    req_count_q;
  logic                  group_q;
  logic                  group_full;
  logic                  group_on;
  logic                  ring_end;
  logic                  beat_odd_q;
  logic                  req_valid_d;
  logic [AXI_ADDR_W-1:0] req_addr_d;
  logic [GROUP_W-1:0]    req_count_d;
  logic                  group_d;

  pend_t                 pend_in;
  pend_t                 head;
  logic                  fifo_ready;
  logic                  fifo_valid;
  logic [CNT_W-1:0]      fifo_count;
  pend_t                 pend_q [FETCH_DEPTH];
  logic [PTR_W-1:0]      pend_wr_q;
  logic [PTR_W-1:0]      pend_rd_q;
  logic [CNT_W-1:0]      pend_count_q;
  logic                  pend_push;
  logic                  pend_pop;

  logic [AXI_DATA_W-1:0] low_beat_q;
  logic                  beat_err_q;
  desc_t                 desc;
  logic                  read_err;
  logic                  last_beat;
  logic                  is_dec_op;
  logic                  comb_job;
  logic [5:0]            rule_fail;
  logic                  bad;
  logic                  abort_read;

  err_entry_t            err_entry_q;
  logic                  err_valid_q;
  err_entry_t            err_entry_d;
  logic                  err_valid_d;
  logic                  unused_fifo;
  logic                  unused_desc;

  logic [11:0]            upset;
  logic [FETCH_DEPTH-1:0] pend_upset;

  // ===========================================================================
  // Request register
  // ===========================================================================
  // Abort reads of one queue are gathered into one request of up to
  // GROUP_MAX descriptors. The group stays open while the queue is picked
  // again in the next cycle, and closes at the end of the ring or when full.
  // Whether the picked descriptor sits in the last slot of its ring is
  // formed per queue from registers and only selected by the grant.
  assign ring_end   = pick_ring_end_i;
  assign group_full = group_q ? (32'(req_count_q) + 2 > GROUP_MAX) : (GROUP_MAX < 2);
  assign group_on   = pick_valid_i && pick_abort_i && !group_full && !ring_end;

  // The arbiter may pick when the request register is free in the next
  // cycle, whatever the read channel does then. A grant that leaves a group
  // open keeps it free, so the picks of a group follow back to back, while
  // other reads are picked at most every other cycle.
  assign take_o = pick_valid_i ? group_on : (!group_q && (!req_valid_q || req_ready_i));

  assign req_valid_o = req_valid_q;
  assign req_addr_o  = req_addr_q;
  assign req_len_o   = 16'(32'(req_count_q) * DESC_BYTES);

  always_comb begin
    req_valid_d = req_valid_q;
    req_addr_d  = req_addr_q;
    req_count_d = req_count_q;
    group_d     = group_q;
    if (pick_valid_i) begin
      if (group_q) begin
        req_count_d = req_count_q + 1'b1;
      end else begin
        req_addr_d  = pick_addr_i;
        req_count_d = GROUP_W'(1);
      end
      if (group_on) begin
        group_d     = 1'b1;
        req_valid_d = 1'b0;
      end else begin
        group_d     = 1'b0;
        req_valid_d = 1'b1;
      end
    end else if (group_q) begin
      group_d     = 1'b0;
      req_valid_d = 1'b1;
    end else if (req_ready_i) begin
      req_valid_d = 1'b0;
    end
  end

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_req_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (req_valid_d),
    .q_o    (req_valid_q),
    .upset_o(upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (AXI_ADDR_W)
  ) u_req_addr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (req_addr_d),
    .q_o    (req_addr_q),
    .upset_o(upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH (GROUP_W)
  ) u_req_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (req_count_d),
    .q_o    (req_count_q),
    .upset_o(upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH       (1),
    .RESET_VALUE (1'b0)
  ) u_group (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (group_d),
    .q_o    (group_q),
    .upset_o(upset[3])
  );

  // ===========================================================================
  // Reads in flight, in request order
  // ===========================================================================
  // The grant is written into the FIFO as it loads the request register, so
  // the entry is in the FIFO before any beat of its read. The room counts
  // the grant of this cycle.
  assign pend_in = '{
    qid: pick_queue_i,
    tag_read: pick_abort_i,
    entry: pick_entry_i,
    idx: pick_idx_i,
    addr: pick_addr_i
  };
  assign room_o  = (32'(fifo_count) + 32'(pick_valid_i)) < FETCH_DEPTH;

  // the read channel returns only what was asked for
  assign unused_fifo = fifo_valid ^ fifo_ready;

  // The FIFO is built here rather than from mrn_fifo, so that its pointers
  // and entries are voted registers on the large build.
  assign fifo_ready = (pend_count_q != CNT_W'(FETCH_DEPTH));
  assign fifo_valid = (pend_count_q != '0);
  assign fifo_count = pend_count_q;
  assign pend_push  = pick_valid_i && fifo_ready;
  assign pend_pop   = fifo_valid && last_beat;

  function automatic logic [PTR_W-1:0] next_slot(logic [PTR_W-1:0] slot);
    return (slot == PTR_W'(FETCH_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  mrn_tmr_reg #(
    .WIDTH (PTR_W)
  ) u_pend_wr (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (pend_push),
    .d_i    (next_slot(pend_wr_q)),
    .q_o    (pend_wr_q),
    .upset_o(upset[4])
  );

  mrn_tmr_reg #(
    .WIDTH (PTR_W)
  ) u_pend_rd (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (pend_pop),
    .d_i    (next_slot(pend_rd_q)),
    .q_o    (pend_rd_q),
    .upset_o(upset[5])
  );

  mrn_tmr_reg #(
    .WIDTH (CNT_W)
  ) u_pend_count (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (pend_count_q + CNT_W'(pend_push) - CNT_W'(pend_pop)),
    .q_o    (pend_count_q),
    .upset_o(upset[6])
  );

  for (genvar i = 0; i < FETCH_DEPTH; i++) begin : g_pend
    mrn_tmr_reg #(
      .WIDTH     (PEND_W),
      .HAS_RESET (1'b0)
    ) u_pend (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (pend_push && (pend_wr_q == PTR_W'(i))),
      .d_i    (pend_in),
      .q_o    (pend_q[i]),
      .upset_o(pend_upset[i])
    );
  end

  assign head = pend_q[pend_rd_q];

  // ===========================================================================
  // Descriptor beats
  // ===========================================================================
  // Every descriptor is two beats, also inside a grouped read, so its second
  // beat ends it.
  assign last_beat = dat_valid_i && beat_odd_q;

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_beat_err (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (dat_valid_i),
    .d_i    (beat_odd_q ? 1'b0 : (beat_err_q || dat_err_i)),
    .q_o    (beat_err_q),
    .upset_o(upset[7])
  );

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_beat_odd (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (dat_valid_i),
    .d_i    (!beat_odd_q && !dat_last_i),
    .q_o    (beat_odd_q),
    .upset_o(upset[8])
  );

  mrn_tmr_reg #(
    .WIDTH     (AXI_DATA_W),
    .HAS_RESET (1'b0)
  ) u_low_beat (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (dat_valid_i && !beat_odd_q),
    .d_i    (dat_data_i),
    .q_o    (low_beat_q),
    .upset_o(upset[9])
  );

  assign desc     = desc_t'({dat_data_i, low_beat_q});
  assign read_err = beat_err_q || dat_err_i;

  // reserved words and bits
  assign unused_desc = ^{desc.word7, desc.word6, desc.word3, desc.rsvd2b, desc.rsvd2a,
                         desc.rsvd0c, desc.rsvd0b, desc.rsvd0a};

  // ===========================================================================
  // Capture, never delayed
  // ===========================================================================
  assign cap_valid_o = last_beat;
  assign cap_queue_o = head.qid;

  // ===========================================================================
  // Capture stages
  // ===========================================================================
  // mrn_csr returns the context, generation and check result two cycles after
  // the capture, so the descriptor waits for them here. Every job takes the
  // same two cycles, and nothing stalls.
  localparam int unsigned CAP_STAGES = 2;

  typedef struct packed {
    pend_t head;
    job_t  job;
    logic  read_err;
    logic  read_last;
    logic  dec_op;
    logic  op_bad;
    logic  out_misaligned;
  } cap_stage_t;

  cap_stage_t cap_in;
  cap_stage_t cap_stage_q [CAP_STAGES];
  logic       cap_valid_q [CAP_STAGES];
  cap_stage_t cap;
  logic       cap_fire;

  logic [CAP_STAGES-1:0] cap_valid_upset;
  logic [CAP_STAGES-1:0] cap_stage_upset;

  always_comb begin
    cap_in                    = '0;
    cap_in.head               = head;
    cap_in.read_err           = read_err;
    cap_in.read_last          = dat_last_i;
    cap_in.dec_op             = op_is_decode(desc.op);
    cap_in.op_bad             = !op_is_valid(desc.op);
    cap_in.out_misaligned     = desc.out_addr[3:0] != 4'd0;
    cap_in.job.job_id         = head.entry;
    cap_in.job.queue          = head.qid;
    cap_in.job.ring_idx       = head.idx;
    cap_in.job.tag            = read_err ? '0 : desc.tag;
    cap_in.job.op             = desc.op;
    cap_in.job.rnti           = desc.rnti;
    cap_in.job.a_len          = desc.a_len;
    cap_in.job.e_len          = desc.e_len;
    cap_in.job.in_addr        = desc.in_addr;
    cap_in.job.out_addr       = desc.out_addr;
    cap_in.job.comb_first     = desc.comb_first && !read_err;
    cap_in.job.comb_last      = desc.comb_last;
    cap_in.job.comb_buf       = desc.comb_buf;
  end

  for (genvar k = 0; k < CAP_STAGES; k++) begin : g_cap
    logic       valid_in;
    cap_stage_t stage_in;

    if (k == 0) begin : g_first
      assign valid_in = last_beat;
      assign stage_in = cap_in;
    end else begin : g_next
      assign valid_in = cap_valid_q[k-1];
      assign stage_in = cap_stage_q[k-1];
    end

    mrn_tmr_reg #(
      .WIDTH (1)
    ) u_cap_valid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (1'b1),
      .d_i    (valid_in),
      .q_o    (cap_valid_q[k]),
      .upset_o(cap_valid_upset[k])
    );

    mrn_tmr_reg #(
      .WIDTH     ($bits(cap_stage_t)),
      .HAS_RESET (1'b0)
    ) u_cap_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (valid_in),
      .d_i    (stage_in),
      .q_o    (cap_stage_q[k]),
      .upset_o(cap_stage_upset[k])
    );
  end

  assign cap      = cap_stage_q[CAP_STAGES-1];
  assign cap_fire = cap_valid_q[CAP_STAGES-1];

  // ===========================================================================
  // Descriptor checks, rules 1 to 6
  // ===========================================================================
  assign is_dec_op = cap.dec_op;
  assign comb_job  = is_dec_op && cap_ctx_i.comb_en;

  assign rule_fail[0] = cap.op_bad;
  assign rule_fail[1] = is_dec_op != cap_ctx_i.is_decode;
  assign rule_fail[2] = cap_ecc_dbl_i;
  assign rule_fail[3] = cap.out_misaligned;
  assign rule_fail[4] = is_dec_op && ((32'd1 << cap_ctx_i.list_log2) > MAX_L);
  assign rule_fail[5] = comb_job && (32'(cap.job.comb_buf) >= NUM_COMB_BUFS);
  assign bad          = (rule_fail != '0);

  always_comb begin
    cap_job_o             = cap.job;
    cap_job_o.ctx         = cap_ctx_i;
    cap_job_o.ctx.comb_en = cap_ctx_i.comb_en && !cap.read_err;
    cap_job_o.gen         = cap_gen_i;
  end

  // A read of an aborting queue is only for the tag. It is not checked, so
  // it neither logs nor pauses.
  assign abort_read = cap_abort_i[cap.head.qid];

  always_comb begin
    if (abort_read) cap_status_o = ST_ABORTED;
    else if (cap.read_err) cap_status_o = ST_AXI_ERR;
    else if (bad) cap_status_o = ST_BAD_DESC;
    else cap_status_o = ST_OK;
  end

  assign cap_fire_o  = cap_fire && !cap.head.tag_read;
  assign tag_fire_o  = cap_fire && cap.head.tag_read;
  assign tag_last_o  = cap.read_last;
  assign cap_entry_o = cap.head.entry;
  assign cap_pause_o = cap_fire && !cap.read_err && !abort_read && rule_fail[2];

  // ===========================================================================
  // Error log entry
  // ===========================================================================
  // A failed read is logged by mrn_dma with its address, so only descriptor
  // faults are logged here.
  assign err_valid_d = cap_fire && !cap.read_err && !abort_read && bad;

  always_comb begin
    err_entry_d.code  = rule_fail[2] ? ERR_ECC_DOUBLE : ERR_BAD_DESC;
    err_entry_d.queue = '0;
    err_entry_d.queue[QW-1:0] = cap.head.qid;
    err_entry_d.rsvd  = '0;
    err_entry_d.info  = cap.job.tag;
    err_entry_d.addr  = cap.head.addr;
  end

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_err_valid (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (1'b1),
    .d_i    (err_valid_d),
    .q_o    (err_valid_q),
    .upset_o(upset[10])
  );

  mrn_tmr_reg #(
    .WIDTH     ($bits(err_entry_t)),
    .HAS_RESET (1'b0)
  ) u_err_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .en_i   (cap_fire),
    .d_i    (err_entry_d),
    .q_o    (err_entry_q),
    .upset_o(upset[11])
  );

  assign err_valid_o = err_valid_q;
  assign err_entry_o = err_entry_q;

  assign upset_o = (upset != '0) || (pend_upset != '0) || (cap_valid_upset != '0) ||
                   (cap_stage_upset != '0);

endmodule
