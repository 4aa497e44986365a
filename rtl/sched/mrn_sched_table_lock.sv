// =============================================================================
// mrn_sched_table_lock.sv
// Job table combining lock acquire and release
// =============================================================================

module mrn_sched_table_lock
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // allocation and capture
  input  logic              alloc_i,
  input  logic [JW-1:0]     free_entry_i,
  input  logic              cap_fire_i,
  input  logic [JW-1:0]     cap_entry_i,
  input  job_t              cap_job_i,

  // entry view
  input  logic [JE-1:0]     queue_head_i,
  input  logic [JE-1:0]     comb_need_i,
  input  logic [JE-1:0]     aborted_i,
  input  logic [JE-1:0]     older_i      [JE],
  input  logic [QW-1:0]     queue_i      [JE],
  input  status_e           status_i     [JE],
  input  logic [CBUF_W-1:0] cbuf_i       [JE],
  input  logic [JE-1:0]     cbuf_ok_i,
  input  logic              cfirst_i     [JE],
  input  logic              clast_i      [JE],

  // combining locks
  output logic              acq_valid_o,
  output logic [JW-1:0]     acq_job_id_o,
  output logic [CBUF_W-1:0] acq_buf_o,
  output logic [3:0]        acq_op_o,
  output logic [ALEN_W-1:0] acq_a_len_o,
  output logic [ELEN_W-1:0] acq_e_len_o,
  output logic              acq_first_o,
  input  logic              acq_done_i,
  input  logic              acq_granted_i,
  input  logic              acq_bad_i,
  output logic              rel_valid_o,
  output logic [CBUF_W-1:0] rel_buf_o,
  output logic              rel_flip_o,
  output logic              rel_last_o,
  output logic              rel_first_o,
  input  logic              rel_valid_after_i,
  output logic              inv_valid_o,
  output logic [CBUF_W-1:0] inv_buf_o,
  output logic              bad_log_o,
  output logic [JW-1:0]     bad_log_entry_o,

  // record hand-off
  input  logic              send_i,
  input  logic [JW-1:0]     send_entry_i,

  // acquire pipeline and lock flags
  output logic              acq_busy_o,
  output logic [NQ-1:0]     lock_wait_o,
  output logic [JE-1:0]     locked_o,
  output logic [JE-1:0]     sent_o,
  output logic [JE-1:0]     cvalid_o,
  output logic [JE-1:0]     cfinal_o,
  output logic              send_cvalid_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  logic [JE-1:0] locked_q;
  logic [JE-1:0] cvalid_q;
  logic [JE-1:0] cfinal_q;
  logic [JE-1:0] sent_q;

  // ===========================================================================
  // Lock acquire
  // ===========================================================================
  // The oldest queue head that needs a lock asks for it. One acquire is in
  // the pipeline at a time: parameter read, request, answer. A refused
  // acquire leaves the entry waiting, so it is asked again.
  typedef struct packed {
    logic [3:0]        op;
    logic [ALEN_W-1:0] a_len;
    logic [ELEN_W-1:0] e_len;
  } seq_t;

  seq_t          cap_seq;
  seq_t          acq_seq;
  logic [JE-1:0] want_lock;
  logic          acq_start;
  logic [JW-1:0] acq_pick;
  logic          acq_read_q;
  logic          acq_req_q;
  logic          acq_wait_q;
  logic [JW-1:0] acq_entry_q;
  logic          acq_busy;
  logic          lock_grant;
  logic          lock_bad;
  logic [NQ-1:0] lock_wait;
  logic [NQ-1:0] lock_wait_q;
  logic [5:0]    acq_upset;
  logic          lock_wait_upset;
  logic          seq_upset;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      want_lock[i] = queue_head_i[i] && comb_need_i[i] && !locked_q[i] && !aborted_i[i];
    end
    acq_pick = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if (want_lock[i] && ((want_lock & older_i[i]) == '0)) acq_pick = JW'(i);
    end
    lock_wait = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if (want_lock[i]) lock_wait[queue_i[i]] = 1'b1;
    end
  end

  // The fetch sees the lock wait of a queue one cycle late, which lets at
  // most one more descriptor of that queue in, within its two-job limit.
  mrn_tmr_reg #(
    .WIDTH (NQ)
  ) u_lock_wait (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (lock_wait),
    .q_o     (lock_wait_q),
    .upset_o (lock_wait_upset)
  );

  assign lock_wait_o = lock_wait_q;

  assign acq_busy   = acq_read_q || acq_req_q || acq_wait_q;
  assign acq_start  = !acq_busy && (want_lock != '0);
  assign lock_grant = acq_wait_q && acq_done_i && acq_granted_i;
  assign lock_bad   = acq_wait_q && acq_done_i && acq_bad_i;

  // acquire pipeline
  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_acq_read (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (acq_start),
    .q_o     (acq_read_q),
    .upset_o (acq_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_acq_req (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (acq_read_q),
    .q_o     (acq_req_q),
    .upset_o (acq_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_acq_wait (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (acq_req_q),
    .q_o     (acq_wait_q),
    .upset_o (acq_upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH (JW)
  ) u_acq_entry (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (acq_start),
    .d_i     (acq_pick),
    .q_o     (acq_entry_q),
    .upset_o (acq_upset[3])
  );

  // The entry's buffer fields are registered in the read stage, so that the
  // request reaches the lock table's decision straight from registers.
  logic [CBUF_W-1:0] acq_buf_q;
  logic              acq_first_q;

  mrn_tmr_reg #(
    .WIDTH (CBUF_W)
  ) u_acq_buf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (acq_read_q),
    .d_i     (cbuf_i[acq_entry_q]),
    .q_o     (acq_buf_q),
    .upset_o (acq_upset[4])
  );

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_acq_first (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (acq_read_q),
    .d_i     (cfirst_i[acq_entry_q]),
    .q_o     (acq_first_q),
    .upset_o (acq_upset[5])
  );

  assign cap_seq = '{op: cap_job_i.op, a_len: cap_job_i.a_len, e_len: cap_job_i.e_len};

  mrn_tmr_ram #(
    .WIDTH ($bits(seq_t)),
    .DEPTH (JE)
  ) u_seq (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .we_i    (cap_fire_i),
    .waddr_i (cap_entry_i),
    .wdata_i (cap_seq),
    .wmask_i ({$bits(seq_t){1'b1}}),
    .re_i    (acq_start),
    .raddr_i (acq_pick),
    .rdata_o (acq_seq),
    .upset_o (seq_upset)
  );

  assign acq_valid_o  = acq_req_q;
  assign acq_job_id_o = acq_entry_q;
  assign acq_buf_o    = acq_buf_q;
  assign acq_first_o  = acq_first_q;
  assign acq_op_o     = acq_seq.op;
  assign acq_a_len_o  = acq_seq.a_len;
  assign acq_e_len_o  = acq_seq.e_len;

  // ===========================================================================
  // Lock release at the record hand-off
  // ===========================================================================
  // rel_valid_after comes back in the same cycle and goes into the record.
  // The entry keeps it in case the record write fails and is sent again.
  assign rel_valid_o = send_i && locked_q[send_entry_i];
  assign rel_buf_o   = cbuf_i[send_entry_i];
  assign rel_flip_o  = status_i[send_entry_i] inside {ST_OK, ST_CRC_FAIL};
  assign rel_last_o  = clast_i[send_entry_i];
  assign rel_first_o = cfirst_i[send_entry_i];

  // An aborted COMB_FIRST job that never held its lock still ends the old
  // sequence. The lock table clears contents-valid at once, or at the owner's
  // release when the buffer is owned. A COMB_BUF at or above the build's
  // buffer count (a tag read is not checked) names no buffer and clears
  // nothing.
  assign inv_valid_o = send_i && !sent_q[send_entry_i] && !locked_q[send_entry_i] &&
                       comb_need_i[send_entry_i] && cfirst_i[send_entry_i] &&
                       aborted_i[send_entry_i] && cbuf_ok_i[send_entry_i];
  assign inv_buf_o   = cbuf_i[send_entry_i];

  // A rule 8 refusal is logged, and its record shows the buffer valid as the
  // check found it.
  assign bad_log_o       = lock_bad;
  assign bad_log_entry_o = acq_entry_q;

  // COMB_VALID is fixed at the first hand-off, or at a rule 8 refusal, and
  // kept for a record sent again after a failed write. A job that releases
  // nothing takes the buffer's contents-valid as the lock table shows it
  // then, and an aborted COMB_FIRST job takes 0, as does a job whose COMB_BUF
  // names no buffer of the build.
  logic          send_cvalid;
  logic [JE-1:0] locked_d;
  logic [JE-1:0] cvalid_d;
  logic [JE-1:0] cfinal_d;
  logic [JE-1:0] sent_d;
  logic [3:0]    flag_upset;

  assign send_cvalid = !inv_valid_o && cbuf_ok_i[send_entry_i] && rel_valid_after_i;

  always_comb begin
    locked_d = locked_q;
    cvalid_d = cvalid_q;
    cfinal_d = cfinal_q;
    sent_d   = sent_q;
    if (alloc_i) begin
      locked_d[free_entry_i] = 1'b0;
      cfinal_d[free_entry_i] = 1'b0;
      sent_d[free_entry_i]   = 1'b0;
    end
    if (lock_grant) locked_d[acq_entry_q] = 1'b1;
    if (lock_bad) begin
      cvalid_d[acq_entry_q] = 1'b1;
      cfinal_d[acq_entry_q] = 1'b1;
    end
    if (send_i) begin
      sent_d[send_entry_i]   = 1'b1;
      locked_d[send_entry_i] = 1'b0;
      if (!cfinal_q[send_entry_i]) begin
        cvalid_d[send_entry_i] = send_cvalid;
        cfinal_d[send_entry_i] = 1'b1;
      end
    end
  end

  mrn_tmr_reg #(
    .WIDTH (JE)
  ) u_locked (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (locked_d),
    .q_o     (locked_q),
    .upset_o (flag_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (JE)
  ) u_cvalid (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (cvalid_d),
    .q_o     (cvalid_q),
    .upset_o (flag_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH (JE)
  ) u_cfinal (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (cfinal_d),
    .q_o     (cfinal_q),
    .upset_o (flag_upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH (JE)
  ) u_sent (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (sent_d),
    .q_o     (sent_q),
    .upset_o (flag_upset[3])
  );

  assign acq_busy_o    = acq_busy;
  assign locked_o      = locked_q;
  assign sent_o        = sent_q;
  assign cvalid_o      = cvalid_q;
  assign cfinal_o      = cfinal_q;
  assign send_cvalid_o = send_cvalid;

  // the snapshot store keeps the rest of the job
  logic unused_job;
  assign unused_job = ^{cap_job_i.job_id, cap_job_i.queue, cap_job_i.ring_idx, cap_job_i.tag,
                        cap_job_i.rnti, cap_job_i.in_addr, cap_job_i.out_addr,
                        cap_job_i.comb_first, cap_job_i.comb_last, cap_job_i.comb_buf,
                        cap_job_i.ctx, cap_job_i.gen, cap_job_i.engine, cap_job_i.ibuf};

  // ===========================================================================
  // Copy disagreement
  // ===========================================================================
  assign upset_o = |{lock_wait_upset, acq_upset, seq_upset, flag_upset};

endmodule
