// =============================================================================
// mrn_sched_table.sv
// Job table, waiting list, dispatch and report merge
// =============================================================================

module mrn_sched_table
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  parameter int unsigned NE = NUM_ENGINES,
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned EW = (NE > 1) ? $clog2(NE) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1,
  localparam int unsigned PEND_W = $clog2(JE + 1)
) (
  input  logic                clk_i,
  input  logic                rst_ni,

  // allocation from the registered fetch grant
  input  logic                alloc_i,
  input  logic [QW-1:0]       alloc_queue_i,
  input  logic [NQ-1:0]       alloc_oh_i,
  input  logic [RIDX_W-1:0]   alloc_idx_i,
  input  logic                alloc_dec_i,
  output logic                free_valid_o,
  output logic [JW-1:0]       free_entry_o,

  // capture
  input  logic                cap_fire_i,
  input  logic [JW-1:0]       cap_entry_i,
  input  job_t                cap_job_i,
  input  status_e             cap_status_i,

  // dispatch
  output logic                job_valid_o,
  input  logic                job_ready_i,
  output job_t                job_o,

  // engine input buffers
  input  logic [NE-1:0]       eng_offline_i,
  input  logic [NE-1:0]       rel_valid_i,
  input  logic [NE-1:0]       rel_buf_i,
  input  logic [NE-1:0]       rel_recall_i,
  input  logic [NE-1:0]       eng_busy_i,
  output logic [1:0]          resv_o [NE],
  output logic [NE-1:0]       eng_owed_o,

  // combining locks
  output logic                acq_valid_o,
  output logic [JW-1:0]       acq_job_id_o,
  output logic [CBUF_W-1:0]   acq_buf_o,
  output logic [3:0]          acq_op_o,
  output logic [ALEN_W-1:0]   acq_a_len_o,
  output logic [ELEN_W-1:0]   acq_e_len_o,
  output logic                acq_first_o,
  input  logic                acq_done_i,
  input  logic                acq_granted_i,
  input  logic                acq_bad_i,
  output logic                rel_valid_o,
  output logic [CBUF_W-1:0]   rel_buf_o,
  output logic                rel_flip_o,
  output logic                rel_last_o,
  output logic                rel_first_o,
  input  logic                rel_valid_after_i,
  output logic                inv_valid_o,
  output logic [CBUF_W-1:0]   inv_buf_o,
  output logic                bad_log_o,
  output logic [JW-1:0]       bad_log_entry_o,

  // abort
  input  logic [NQ-1:0]       abort_mark_i,

  // reports
  input  logic                enc_valid_i,
  input  logic [JW-1:0]       enc_id_i,
  input  status_e             enc_status_i,
  input  logic [METRIC_W-1:0] enc_metric_i,
  input  logic [CYCLE_W-1:0]  enc_cycles_i,
  input  logic                rrec_valid_i,
  input  logic [JW-1:0]       rrec_id_i,
  input  status_e             rrec_status_i,
  input  logic [NE-1:0]       eng_valid_i,
  input  logic [JW-1:0]       eng_id_i     [NE],
  input  status_e             eng_status_i [NE],
  input  logic [METRIC_W-1:0] eng_metric_i [NE],
  input  logic [CYCLE_W-1:0]  eng_cycles_i [NE],

  // retire point
  input  logic                send_i,
  input  logic [JW-1:0]       send_entry_i,
  input  logic                done_ok_i,
  input  logic                done_err_i,
  input  logic [JW-1:0]       done_entry_i,
  output logic [JE-1:0]       ready_vec_o,
  output logic [QW-1:0]       ent_queue_o  [JE],
  output cpl_rec_t            ent_rec_o    [JE],
  output logic [GRP_W-1:0]    ent_group_o  [JE],

  // occupancy for fetch eligibility
  output logic [PEND_W-1:0]   q_pend_o     [NQ],
  output logic [NQ-1:0]       lock_wait_o,
  output logic [PEND_W-1:0]   dec_pend_o,
  output logic [PEND_W-1:0]   enc_pend_o,

  // queues with a job whose record has left before its engine report
  output logic [NQ-1:0]       owed_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  typedef enum logic [2:0] {
    E_FREE  = 3'd0,
    E_FETCH = 3'd1,
    E_WAIT  = 3'd2,
    E_RUN   = 3'd3,
    E_DONE  = 3'd4,
    E_SENT  = 3'd5,
    E_OWED  = 3'd6
  } ent_state_e;

  // ---------------------------------------------------------------------------
  // Entry fields
  // ---------------------------------------------------------------------------
  ent_state_e          state_q     [JE];
  logic [QW-1:0]       queue_q     [JE];
  logic [JW-1:0]       buf_entry_q [NE][2];
  logic [EW-1:0]       eng_of_q    [JE];
  logic [RIDX_W-1:0]   ring_idx_q  [JE];
  logic [TAG_W-1:0]    tag_q       [JE];
  logic [GEN_W-1:0]    gen_q       [JE];
  logic [GRP_W-1:0]    group_q     [JE];
  logic                cnt_dec_q   [JE];
  logic                op_dec_q    [JE];
  logic                comb_q      [JE];
  status_e             status_q    [JE];
  logic [METRIC_W-1:0] metric_q    [JE];
  logic [CYCLE_W-1:0]  cycles_q    [JE];
  logic                need_main_q [JE];
  logic                need_rrec_q [JE];
  logic [JE-1:0]       older_q     [JE];
  logic [JE-1:0]       same_q      [JE];
  logic [CBUF_W-1:0]   cbuf_q      [JE];
  logic                cfirst_q    [JE];
  logic                clast_q     [JE];
  logic [JE-1:0]       cbuf_ok_q;
  logic [JE-1:0]       locked_q;
  logic [JE-1:0]       cvalid_q;
  logic [JE-1:0]       cfinal_q;
  logic [JE-1:0]       sent_q;
  logic [JE-1:0]       hold_buf_q;
  logic [JE-1:0]       owe_q;

  logic [1:0]          resv_q      [NE];
  logic                job_new_q;
  logic [JW-1:0]       job_entry_q;
  logic                job_valid_q;
  logic [EW-1:0]       job_engine_q;
  logic                job_ibuf_q;
  job_t                ram_job;

  logic [PEND_W-1:0]   q_pend_q    [NQ];
  logic [PEND_W-1:0]   dec_pend_q;
  logic [PEND_W-1:0]   enc_pend_q;

  // ---------------------------------------------------------------------------
  // Status precedence
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] status_rank(status_e status);
    case (status)
      ST_ABORTED:  return 3'd5;
      ST_BAD_DESC: return 3'd4;
      ST_AXI_ERR:  return 3'd3;
      ST_CRC_FAIL: return 3'd2;
      ST_OK:       return 3'd1;
      default:     return 3'd0;
    endcase
  endfunction

  function automatic status_e status_merge(status_e a, status_e b);
    return (status_rank(b) > status_rank(a)) ? b : a;
  endfunction

  // ===========================================================================
  // Free entry
  // ===========================================================================
  // The next free entry is chosen a cycle ahead from the entries free after
  // this cycle, so the allocation does not wait for the entry states.
  logic [JE-1:0] free_vec;
  logic [JE-1:0] owe_clear;
  logic [JE-1:0] free_next;
  logic          free_valid_q;
  logic [JW-1:0] free_entry_q;
  logic [JW-1:0] free_next_entry;
  logic [1:0]    free_upset;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      free_vec[i]  = (state_q[i] == E_FREE);
      free_next[i] = (free_vec[i] && !(alloc_i && (free_entry_q == JW'(i)))) ||
                     ((state_q[i] == E_SENT) && done_ok_i && (done_entry_i == JW'(i)) &&
                      !(owe_q[i] && !owe_clear[i])) ||
                     ((state_q[i] == E_OWED) && owe_clear[i]);
    end
    free_next_entry = '0;
    for (int unsigned i = JE; i > 0; i--) begin
      if (free_next[i-1]) free_next_entry = JW'(i - 1);
    end
  end

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_free_valid (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (free_next != '0),
    .q_o     (free_valid_q),
    .upset_o (free_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (JW)
  ) u_free_entry (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (free_next_entry),
    .q_o     (free_entry_q),
    .upset_o (free_upset[1])
  );

  assign free_valid_o = free_valid_q;
  assign free_entry_o = free_entry_q;

  // ===========================================================================
  // Dispatch choice
  // ===========================================================================
  logic [NE-1:0] eng_two_free;
  logic [NE-1:0] eng_one_free;
  logic          eng_avail;
  logic [EW-1:0] pick_engine;
  logic          pick_ibuf;
  logic [JE-1:0] cand;
  logic          disp_fire;
  logic [JW-1:0] disp_entry;
  logic          take;
  logic          bad_cap;
  logic [JE-1:0] wait_vec;
  logic [JE-1:0] aborted;
  logic [JE-1:0] comb_need;
  logic [JE-1:0] queue_head;

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      eng_two_free[e] = !eng_offline_i[e] && (resv_q[e] == 2'b00);
      eng_one_free[e] = !eng_offline_i[e] && (resv_q[e] != 2'b11);
    end
    eng_avail   = (eng_one_free != '0);
    pick_engine = '0;
    for (int unsigned e = NE; e > 0; e--) begin
      if (eng_one_free[e-1]) pick_engine = EW'(e - 1);
    end
    for (int unsigned e = NE; e > 0; e--) begin
      if (eng_two_free[e-1]) pick_engine = EW'(e - 1);
    end
    pick_ibuf = resv_q[pick_engine][0];
  end

  // A job waits behind every older waiting job of its own queue. A combining
  // job also waits for its lock, and an aborted job is never dispatched.
  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      wait_vec[i]  = (state_q[i] == E_WAIT);
      aborted[i]   = (status_q[i] == ST_ABORTED);
      comb_need[i] = op_dec_q[i] && comb_q[i];
    end
    for (int unsigned i = 0; i < JE; i++) begin
      queue_head[i] = wait_vec[i] && ((older_q[i] & same_q[i] & wait_vec) == '0);
      cand[i]       = queue_head[i] && !aborted[i] && (!comb_need[i] || locked_q[i]) &&
                      (!op_dec_q[i] || eng_avail);
    end
    disp_entry = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if (cand[i] && ((cand & older_q[i]) == '0)) disp_entry = JW'(i);
    end
  end

  assign take      = !job_valid_q || job_ready_i;
  assign disp_fire = take && (cand != '0);
  assign bad_cap   = cap_fire_i && (cap_status_i != ST_OK);

  // A job that fails its checks leaves the waiting count one cycle after its
  // capture, to keep the checks off the path into the fetch arbiter.
  logic          bad_cap_q;
  logic [JW-1:0] bad_entry_q;
  logic [1:0]    bad_upset;

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_bad_cap (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (bad_cap),
    .q_o     (bad_cap_q),
    .upset_o (bad_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (JW)
  ) u_bad_entry (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (cap_entry_i),
    .q_o     (bad_entry_q),
    .upset_o (bad_upset[1])
  );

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
  logic [3:0]    acq_upset;
  logic          lock_wait_upset;
  logic          seq_upset;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      want_lock[i] = queue_head[i] && comb_need[i] && !locked_q[i] && !aborted[i];
    end
    acq_pick = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if (want_lock[i] && ((want_lock & older_q[i]) == '0)) acq_pick = JW'(i);
    end
    lock_wait = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if (want_lock[i]) lock_wait[queue_q[i]] = 1'b1;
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
  assign acq_buf_o    = cbuf_q[acq_entry_q];
  assign acq_first_o  = cfirst_q[acq_entry_q];
  assign acq_op_o     = acq_seq.op;
  assign acq_a_len_o  = acq_seq.a_len;
  assign acq_e_len_o  = acq_seq.e_len;

  // ===========================================================================
  // Abort drop
  // ===========================================================================
  // Aborted waiting jobs leave for the retire point one a cycle. A lock
  // refused as bad takes the slot first, and an entry with an acquire in the
  // pipeline stays until its answer.
  logic [JE-1:0] drop_vec;
  logic          drop_fire;
  logic [JW-1:0] drop_entry;
  logic [JW-1:0] abort_entry;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      drop_vec[i] = wait_vec[i] && aborted[i] && !(acq_busy && (acq_entry_q == JW'(i)));
    end
    abort_entry = '0;
    for (int unsigned i = JE; i > 0; i--) begin
      if (drop_vec[i-1]) abort_entry = JW'(i - 1);
    end
  end

  assign drop_fire  = lock_bad || (drop_vec != '0);
  assign drop_entry = lock_bad ? acq_entry_q : abort_entry;

  // ===========================================================================
  // Lock release at the record hand-off
  // ===========================================================================
  // rel_valid_after comes back in the same cycle and goes into the record.
  // The entry keeps it in case the record write fails and is sent again.
  assign rel_valid_o = send_i && locked_q[send_entry_i];
  assign rel_buf_o   = cbuf_q[send_entry_i];
  assign rel_flip_o  = status_q[send_entry_i] inside {ST_OK, ST_CRC_FAIL};
  assign rel_last_o  = clast_q[send_entry_i];
  assign rel_first_o = cfirst_q[send_entry_i];

  // An aborted COMB_FIRST job that never held its lock still ends the old
  // sequence. The lock table clears contents-valid at once, or at the owner's
  // release when the buffer is owned. A COMB_BUF at or above the build's
  // buffer count (a tag read is not checked) names no buffer and clears
  // nothing.
  assign inv_valid_o = send_i && !sent_q[send_entry_i] && !locked_q[send_entry_i] &&
                       comb_need[send_entry_i] && cfirst_q[send_entry_i] &&
                       aborted[send_entry_i] && cbuf_ok_q[send_entry_i];
  assign inv_buf_o   = cbuf_q[send_entry_i];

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

  assign send_cvalid = !inv_valid_o && cbuf_ok_q[send_entry_i] && rel_valid_after_i;

  always_comb begin
    locked_d = locked_q;
    cvalid_d = cvalid_q;
    cfinal_d = cfinal_q;
    sent_d   = sent_q;
    if (alloc_i) begin
      locked_d[free_entry_o] = 1'b0;
      cfinal_d[free_entry_o] = 1'b0;
      sent_d[free_entry_o]   = 1'b0;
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

  // ===========================================================================
  // Snapshot store
  // ===========================================================================
  logic       snapshot_upset;
  logic [4:0] job_upset;

  mrn_tmr_ram #(
    .WIDTH ($bits(job_t)),
    .DEPTH (JE)
  ) u_snapshot (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .we_i    (cap_fire_i),
    .waddr_i (cap_entry_i),
    .wdata_i (cap_job_i),
    .wmask_i ({$bits(job_t){1'b1}}),
    .re_i    (disp_fire),
    .raddr_i (disp_entry),
    .rdata_o (ram_job),
    .upset_o (snapshot_upset)
  );

  always_comb begin
    job_o        = ram_job;
    job_o.engine = job_engine_q;
    job_o.ibuf   = job_ibuf_q;
  end

  assign job_valid_o = job_valid_q;

  // A dispatched job leaves the waiting counts when it is presented, one
  // cycle after its choice, to keep the choice off the counters.
  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_job_new (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (disp_fire),
    .q_o     (job_new_q),
    .upset_o (job_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (JW)
  ) u_job_entry (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (disp_entry),
    .q_o     (job_entry_q),
    .upset_o (job_upset[1])
  );

  // job register
  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_job_valid (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (take),
    .d_i     (disp_fire),
    .q_o     (job_valid_q),
    .upset_o (job_upset[2])
  );

  mrn_tmr_reg #(
    .WIDTH (EW)
  ) u_job_engine (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (take && disp_fire),
    .d_i     (op_dec_q[disp_entry] ? pick_engine : '0),
    .q_o     (job_engine_q),
    .upset_o (job_upset[3])
  );

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_job_ibuf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (take && disp_fire),
    .d_i     (op_dec_q[disp_entry] ? pick_ibuf : 1'b0),
    .q_o     (job_ibuf_q),
    .upset_o (job_upset[4])
  );

  // ===========================================================================
  // Engine buffer reservations
  // ===========================================================================
  logic [1:0]    resv_d [NE];
  logic [NE-1:0] resv_upset;

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      resv_d[e] = resv_q[e];
      for (int unsigned b = 0; b < 2; b++) begin
        if (rel_valid_i[e] && (rel_buf_i[e] == 1'(b))) resv_d[e][b] = 1'b0;
        if (disp_fire && op_dec_q[disp_entry] && (32'(pick_engine) == e) &&
            (pick_ibuf == 1'(b))) begin
          resv_d[e][b] = 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < NE; e++) begin : g_resv
    mrn_tmr_reg #(
      .WIDTH (2)
    ) u_resv (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (resv_d[e]),
      .q_o     (resv_q[e]),
      .upset_o (resv_upset[e])
    );
  end

  assign resv_o = resv_q;

  // ===========================================================================
  // Recall from an offline engine
  // ===========================================================================
  // The engine names a recalled job by its input buffer. The job keeps its
  // entry, age, generation and lock, and waits again (recall_hit). A job
  // whose status is no longer OK at the recall, because rate recovery
  // reported an error for it or its queue was aborted, is not run again: it
  // is done with that status (recall_end) and releases its lock with no
  // flip. Rate recovery reports a combining job before its buffer completes,
  // so the report is in the status when the recall comes. An abort command
  // in the recall cycle marks the job after the recall has returned it to
  // waiting, and the abort drop then moves it to DONE.
  logic [JE-1:0]     recall_hit;
  logic [JE-1:0]     recall_end;
  logic [JE-1:0]     rel_hit;
  logic [JE-1:0]     early;
  logic [NE-1:0]     recall_fire;
  logic [PEND_W-1:0] recall_queue_count [NQ];
  logic [PEND_W-1:0] recall_dec_count;
  logic [PEND_W-1:0] recall_enc_count;

  // Each engine buffer's entry is looked up from registers, and the engine's
  // buffer select only picks between the two answers, which keeps the select
  // off the occupancy counters.
  logic [NE-1:0][1:0]         buf_ok;
  logic [NE-1:0][1:0]         buf_dec;
  logic [NE-1:0][1:0][NQ-1:0] buf_queue;
  logic [NE-1:0]              recall_ok;

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        buf_ok[e][b]  = (status_q[buf_entry_q[e][b]] == ST_OK);
        buf_dec[e][b] = cnt_dec_q[buf_entry_q[e][b]];
        for (int unsigned q = 0; q < NQ; q++) begin
          buf_queue[e][b][q] = (queue_q[buf_entry_q[e][b]] == QW'(q));
        end
      end
    end
  end

  always_comb begin
    recall_hit       = '0;
    recall_end       = '0;
    rel_hit          = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      if (rel_valid_i[e]) rel_hit[buf_entry_q[e][rel_buf_i[e]]] = 1'b1;
    end
    recall_dec_count = '0;
    recall_enc_count = '0;
    for (int unsigned q = 0; q < NQ; q++) recall_queue_count[q] = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      recall_fire[e] = rel_valid_i[e] && rel_recall_i[e];
      recall_ok[e]   = recall_fire[e] && buf_ok[e][rel_buf_i[e]];
      if (recall_fire[e] && !buf_ok[e][rel_buf_i[e]]) begin
        recall_end[buf_entry_q[e][rel_buf_i[e]]] = 1'b1;
      end else if (recall_fire[e]) begin
        recall_hit[buf_entry_q[e][rel_buf_i[e]]] = 1'b1;
      end
      for (int unsigned q = 0; q < NQ; q++) begin
        recall_queue_count[q] = recall_queue_count[q] +
                                PEND_W'(recall_ok[e] && buf_queue[e][rel_buf_i[e]][q]);
      end
      recall_dec_count = recall_dec_count + PEND_W'(recall_ok[e] && buf_dec[e][rel_buf_i[e]]);
      recall_enc_count = recall_enc_count + PEND_W'(recall_ok[e] && !buf_dec[e][rel_buf_i[e]]);
    end
  end

  logic [1:0]         buf_entry_en [NE];
  logic [NE-1:0][1:0] buf_entry_upset;
  logic [JE-1:0]      eng_of_upset;

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        buf_entry_en[e][b] = disp_fire && op_dec_q[disp_entry] && (32'(pick_engine) == e) &&
                             (pick_ibuf == 1'(b));
      end
    end
  end

  for (genvar e = 0; e < NE; e++) begin : g_engine
    for (genvar b = 0; b < 2; b++) begin : g_buf
      mrn_tmr_reg #(
        .WIDTH     (JW),
        .HAS_RESET (1'b0)
      ) u_buf_entry (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .en_i    (buf_entry_en[e][b]),
        .d_i     (disp_entry),
        .q_o     (buf_entry_q[e][b]),
        .upset_o (buf_entry_upset[e][b])
      );
    end
  end

  for (genvar i = 0; i < JE; i++) begin : g_eng_of
    mrn_tmr_reg #(
      .WIDTH     (EW),
      .HAS_RESET (1'b0)
    ) u_eng_of (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (disp_fire && (disp_entry == JW'(i))),
      .d_i     (pick_engine),
      .q_o     (eng_of_q[i]),
      .upset_o (eng_of_upset[i])
    );
  end

  // An engine owes a report for every decode dispatched to it until the
  // report or a recall, which covers the payload write after the buffer
  // release.
  always_comb begin
    eng_owed_o = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if ((state_q[i] == E_RUN) && need_main_q[i] && op_dec_q[i]) eng_owed_o[eng_of_q[i]] = 1'b1;
      if (owe_q[i]) eng_owed_o[eng_of_q[i]] = 1'b1;
    end
  end

  // ===========================================================================
  // Report merge
  // ===========================================================================
  logic                main_hit    [JE];
  status_e             main_status [JE];
  logic [METRIC_W-1:0] main_metric [JE];
  logic [CYCLE_W-1:0]  main_cycles [JE];
  logic                rrec_hit    [JE];
  status_e             merged      [JE];

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      main_hit[i]    = enc_valid_i && (enc_id_i == JW'(i));
      main_status[i] = enc_status_i;
      main_metric[i] = enc_metric_i;
      main_cycles[i] = enc_cycles_i;
      for (int unsigned e = 0; e < NE; e++) begin
        if (eng_valid_i[e] && (eng_id_i[e] == JW'(i))) begin
          main_hit[i]    = 1'b1;
          main_status[i] = eng_status_i[e];
          main_metric[i] = eng_metric_i[e];
          main_cycles[i] = eng_cycles_i[e];
        end
      end
      rrec_hit[i] = rrec_valid_i && (rrec_id_i == JW'(i));
      merged[i]   = status_q[i];
      if (main_hit[i]) merged[i] = status_merge(merged[i], main_status[i]);
      if (rrec_hit[i]) merged[i] = status_merge(merged[i], rrec_status_i);
    end
  end

  // ===========================================================================
  // Early record of an aborted job waiting in an engine input buffer
  // ===========================================================================
  // An aborted decode job whose input buffer the engine has not released yet
  // and whose rate-recovery report has arrived will only be skipped by the
  // engine: no decode and no payload write follow. It may wait there behind
  // a decode of another queue, so its record does not wait for the engine:
  // the entry moves to DONE with the engine report owed (owe_q), and is freed
  // only once the engine has reported it, after its record's write result.
  // The queue stays aborting and not idle while such a report is owed.
  //
  // The buffer counts as held from the job's hand-off, not from the dispatch
  // choice, because rate recovery can leave a job in the job register for
  // longer than its record write takes.
  //
  // A job that its engine is decoding gets no early record, because the
  // engine stops it at an operation boundary, reports the cycles it ran and
  // may still write its payload. The engine takes its buffers in hand-off
  // order, so it decodes the older held buffer (first_buf_q) while busy. It
  // sees the abort in the same cycle as the table, so a job taken before the
  // abort cycle is busy by then and one taken later is skipped.
  logic [NE-1:0] first_buf_q;
  logic [NE-1:0] first_buf_d;
  logic [JE-1:0] decoding;
  logic          first_buf_upset;

  always_comb begin
    first_buf_d = first_buf_q;
    for (int unsigned e = 0; e < NE; e++) begin
      if (rel_valid_i[e]) begin
        first_buf_d[e] = !rel_buf_i[e];
      end else if ((resv_q[e] == 2'b00) && disp_fire && op_dec_q[disp_entry] &&
                   (32'(pick_engine) == e)) begin
        first_buf_d[e] = pick_ibuf;
      end
    end
  end

  mrn_tmr_reg #(
    .WIDTH (NE)
  ) u_first_buf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (first_buf_d),
    .q_o     (first_buf_q),
    .upset_o (first_buf_upset)
  );

  always_comb begin
    decoding = '0;
    for (int unsigned e = 0; e < NE; e++) begin
      if (eng_busy_i[e]) decoding[buf_entry_q[e][first_buf_q[e]]] = 1'b1;
    end
  end

  always_comb begin
    owed_o = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      early[i]     = (state_q[i] == E_RUN) && aborted[i] && op_dec_q[i] && need_main_q[i] &&
                     !need_rrec_q[i] && hold_buf_q[i] && !decoding[i] && !rel_hit[i] &&
                     !main_hit[i] && !rrec_hit[i];
      owe_clear[i] = main_hit[i] || recall_hit[i] || recall_end[i];
      if (owe_q[i]) owed_o[queue_q[i]] = 1'b1;
    end
  end

  logic [JE-1:0] hold_buf_d;
  logic [JE-1:0] owe_d;
  logic [1:0]    owe_upset;

  always_comb begin
    hold_buf_d = hold_buf_q;
    owe_d      = owe_q;
    for (int unsigned i = 0; i < JE; i++) begin
      if (rel_hit[i]) hold_buf_d[i] = 1'b0;
      if (early[i]) owe_d[i] = 1'b1;
      else if (owe_clear[i]) owe_d[i] = 1'b0;
    end
    if (job_valid_q && job_ready_i && op_dec_q[ram_job.job_id]) begin
      hold_buf_d[ram_job.job_id] = 1'b1;
    end
  end

  mrn_tmr_reg #(
    .WIDTH (JE)
  ) u_hold_buf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (hold_buf_d),
    .q_o     (hold_buf_q),
    .upset_o (owe_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (JE)
  ) u_owe (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (owe_d),
    .q_o     (owe_q),
    .upset_o (owe_upset[1])
  );

  // ===========================================================================
  // Entry state
  // ===========================================================================
  ent_state_e                    state_d     [JE];
  logic [$bits(ent_state_e)-1:0] state_bits  [JE];
  logic                          need_main_d [JE];
  logic                          need_rrec_d [JE];
  logic [JE-1:0]                 state_upset;
  logic [JE-1:0]                 need_main_upset;
  logic [JE-1:0]                 need_rrec_upset;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      state_d[i]     = state_q[i];
      need_main_d[i] = need_main_q[i];
      need_rrec_d[i] = need_rrec_q[i];
      case (state_q[i])
        E_FREE: begin
          if (alloc_i && (free_entry_o == JW'(i))) state_d[i] = E_FETCH;
        end
        E_FETCH: begin
          if (cap_fire_i && (cap_entry_i == JW'(i))) begin
            state_d[i] = (cap_status_i == ST_OK) ? E_WAIT : E_DONE;
          end
        end
        E_WAIT: begin
          if (drop_fire && (drop_entry == JW'(i))) begin
            state_d[i] = E_DONE;
          end else if (disp_fire && (disp_entry == JW'(i))) begin
            state_d[i]     = E_RUN;
            need_main_d[i] = 1'b1;
            need_rrec_d[i] = op_dec_q[i] && comb_q[i];
          end
        end
        E_RUN: begin
          if (main_hit[i]) need_main_d[i] = 1'b0;
          if (rrec_hit[i]) need_rrec_d[i] = 1'b0;
          if (recall_hit[i] || recall_end[i]) begin
            state_d[i]     = recall_end[i] ? E_DONE : E_WAIT;
            need_main_d[i] = 1'b0;
            need_rrec_d[i] = 1'b0;
          end else if (early[i]) begin
            state_d[i]     = E_DONE;
            need_main_d[i] = 1'b0;
          end else if (!(need_main_q[i] && !main_hit[i]) &&
                       !(need_rrec_q[i] && !rrec_hit[i])) begin
            state_d[i] = E_DONE;
          end
        end
        E_DONE: begin
          if (send_i && (send_entry_i == JW'(i))) state_d[i] = E_SENT;
        end
        E_SENT: begin
          if (done_ok_i && (done_entry_i == JW'(i))) begin
            state_d[i] = (owe_q[i] && !owe_clear[i]) ? E_OWED : E_FREE;
          end else if (done_err_i && (done_entry_i == JW'(i))) begin
            state_d[i] = E_DONE;
          end
        end
        E_OWED: begin
          if (owe_clear[i]) state_d[i] = E_FREE;
        end
        default: state_d[i] = E_FREE;
      endcase
    end
  end

  // The copies hold plain bits, so the voted state is cast back to its enum.
  for (genvar i = 0; i < JE; i++) begin : g_state
    mrn_tmr_reg #(
      .WIDTH       ($bits(ent_state_e)),
      .RESET_VALUE (E_FREE)
    ) u_state (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (state_d[i]),
      .q_o     (state_bits[i]),
      .upset_o (state_upset[i])
    );

    assign state_q[i] = ent_state_e'(state_bits[i]);

    mrn_tmr_reg #(
      .WIDTH (1)
    ) u_need_main (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (need_main_d[i]),
      .q_o     (need_main_q[i]),
      .upset_o (need_main_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH (1)
    ) u_need_rrec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (need_rrec_d[i]),
      .q_o     (need_rrec_q[i]),
      .upset_o (need_rrec_upset[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Entry data, written at allocation, capture and report
  // ---------------------------------------------------------------------------
  // The ring index is written a cycle after the allocation, to keep the
  // entry write enables off the fetch pick. It is read only by the record,
  // many cycles later.
  logic                alloc_late_q;
  logic [JW-1:0]       alloc_entry_q;
  logic [RIDX_W-1:0]   alloc_idx_q;
  logic [2:0]          alloc_upset;

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_alloc_late (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (alloc_i),
    .q_o     (alloc_late_q),
    .upset_o (alloc_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH     (JW),
    .HAS_RESET (1'b0)
  ) u_alloc_entry (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (free_entry_o),
    .q_o     (alloc_entry_q),
    .upset_o (alloc_upset[1])
  );

  mrn_tmr_reg #(
    .WIDTH     (RIDX_W),
    .HAS_RESET (1'b0)
  ) u_alloc_idx (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (alloc_idx_i),
    .q_o     (alloc_idx_q),
    .upset_o (alloc_upset[2])
  );

  // field writes
  logic [JE-1:0]              ent_alloc;
  logic [JE-1:0]              ent_cap;
  logic [JE-1:0]              ent_report;
  status_e                    status_d    [JE];
  logic [JE-1:0]              status_load;
  logic [$bits(status_e)-1:0] status_bits [JE];

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      ent_alloc[i]  = alloc_i && (free_entry_o == JW'(i));
      ent_cap[i]    = cap_fire_i && (cap_entry_i == JW'(i));
      ent_report[i] = (state_q[i] == E_RUN) && main_hit[i];

      status_d[i] = status_q[i];
      if (ent_alloc[i]) status_d[i] = ST_OK;
      if (ent_cap[i]) status_d[i] = cap_status_i;
      if ((state_q[i] == E_RUN) && (main_hit[i] || rrec_hit[i])) status_d[i] = merged[i];
      if (lock_bad && (acq_entry_q == JW'(i))) status_d[i] = status_merge(status_q[i], ST_BAD_DESC);

      // An abort marks every job of the queue whose record was never handed
      // off, and wins over a capture or report in the same cycle.
      if (abort_mark_i[queue_q[i]] && !sent_q[i] &&
          (state_q[i] inside {E_FETCH, E_WAIT, E_RUN, E_DONE})) begin
        status_d[i] = ST_ABORTED;
      end

      // The status loads only on these events, so that a reset without one
      // leaves every copy at its reset value.
      status_load[i] = ent_alloc[i] || ent_cap[i] ||
                       ((state_q[i] == E_RUN) && (main_hit[i] || rrec_hit[i])) ||
                       (lock_bad && (acq_entry_q == JW'(i))) ||
                       (abort_mark_i[queue_q[i]] && !sent_q[i] &&
                        (state_q[i] inside {E_FETCH, E_WAIT, E_RUN, E_DONE}));
    end
  end

  // per-entry field registers
  logic [JE-1:0] ring_idx_upset;
  logic [JE-1:0] queue_upset;
  logic [JE-1:0] cnt_dec_upset;
  logic [JE-1:0] status_upset;
  logic [JE-1:0] metric_upset;
  logic [JE-1:0] cycles_upset;
  logic [JE-1:0] tag_upset;
  logic [JE-1:0] gen_upset;
  logic [JE-1:0] group_upset;
  logic [JE-1:0] op_dec_upset;
  logic [JE-1:0] comb_upset;
  logic [JE-1:0] cbuf_upset;
  logic [JE-1:0] cbuf_ok_upset;
  logic [JE-1:0] cfirst_upset;
  logic [JE-1:0] clast_upset;

  for (genvar i = 0; i < JE; i++) begin : g_entry
    // written at allocation
    mrn_tmr_reg #(
      .WIDTH     (RIDX_W),
      .HAS_RESET (1'b0)
    ) u_ring_idx (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (alloc_late_q && (alloc_entry_q == JW'(i))),
      .d_i     (alloc_idx_q),
      .q_o     (ring_idx_q[i]),
      .upset_o (ring_idx_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (QW),
      .HAS_RESET (1'b0)
    ) u_queue (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_alloc[i]),
      .d_i     (alloc_queue_i),
      .q_o     (queue_q[i]),
      .upset_o (queue_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_cnt_dec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_alloc[i]),
      .d_i     (alloc_dec_i),
      .q_o     (cnt_dec_q[i]),
      .upset_o (cnt_dec_upset[i])
    );

    // status and report
    mrn_tmr_reg #(
      .WIDTH     ($bits(status_e)),
      .HAS_RESET (1'b0)
    ) u_status (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (status_load[i]),
      .d_i     (status_d[i]),
      .q_o     (status_bits[i]),
      .upset_o (status_upset[i])
    );

    assign status_q[i] = status_e'(status_bits[i]);

    mrn_tmr_reg #(
      .WIDTH     (METRIC_W),
      .HAS_RESET (1'b0)
    ) u_metric (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_alloc[i] || ent_report[i]),
      .d_i     (ent_report[i] ? main_metric[i] : '0),
      .q_o     (metric_q[i]),
      .upset_o (metric_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (CYCLE_W),
      .HAS_RESET (1'b0)
    ) u_cycles (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_alloc[i] || ent_report[i]),
      .d_i     (ent_report[i] ? main_cycles[i] : '0),
      .q_o     (cycles_q[i]),
      .upset_o (cycles_upset[i])
    );

    // written at capture
    mrn_tmr_reg #(
      .WIDTH     (TAG_W),
      .HAS_RESET (1'b0)
    ) u_tag (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.tag),
      .q_o     (tag_q[i]),
      .upset_o (tag_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (GEN_W),
      .HAS_RESET (1'b0)
    ) u_gen (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.gen),
      .q_o     (gen_q[i]),
      .upset_o (gen_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (GRP_W),
      .HAS_RESET (1'b0)
    ) u_group (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.ctx.irq_group[GRP_W-1:0]),
      .q_o     (group_q[i]),
      .upset_o (group_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_op_dec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (op_is_decode(cap_job_i.op)),
      .q_o     (op_dec_q[i]),
      .upset_o (op_dec_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_comb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.ctx.comb_en),
      .q_o     (comb_q[i]),
      .upset_o (comb_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (CBUF_W),
      .HAS_RESET (1'b0)
    ) u_cbuf (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.comb_buf),
      .q_o     (cbuf_q[i]),
      .upset_o (cbuf_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_cbuf_ok (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (32'(cap_job_i.comb_buf) < NUM_COMB_BUFS),
      .q_o     (cbuf_ok_q[i]),
      .upset_o (cbuf_ok_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_cfirst (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.comb_first),
      .q_o     (cfirst_q[i]),
      .upset_o (cfirst_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH     (1),
      .HAS_RESET (1'b0)
    ) u_clast (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (ent_cap[i]),
      .d_i     (cap_job_i.comb_last),
      .q_o     (clast_q[i]),
      .upset_o (clast_upset[i])
    );
  end

  // same_q marks the entries of one queue, set for both directions one cycle
  // after the allocation, to keep the queue compares off the pick path. A
  // new entry is younger than every entry in use and waits for its capture,
  // so no dispatch choice reads its row or column before then. A stale
  // column written in the cycle of a second allocation is rewritten by that
  // allocation's own update in the next cycle.
  // The late allocation (alloc_late_q, alloc_entry_q) is the one that also
  // writes the ring index.
  logic [QW-1:0] same_queue_q;
  logic [JE-1:0] same_d [JE];
  logic          same_queue_upset;
  logic [JE-1:0] same_upset;

  mrn_tmr_reg #(
    .WIDTH     (QW),
    .HAS_RESET (1'b0)
  ) u_same_queue (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (alloc_queue_i),
    .q_o     (same_queue_q),
    .upset_o (same_queue_upset)
  );

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      same_d[i] = same_q[i];
      if (alloc_entry_q == JW'(i)) begin
        for (int unsigned j = 0; j < JE; j++) same_d[i][j] = (queue_q[j] == same_queue_q);
      end else begin
        same_d[i][alloc_entry_q] = (queue_q[i] == same_queue_q);
      end
    end
  end

  for (genvar i = 0; i < JE; i++) begin : g_same
    mrn_tmr_reg #(
      .WIDTH (JE)
    ) u_same (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (alloc_late_q),
      .d_i     (same_d[i]),
      .q_o     (same_q[i]),
      .upset_o (same_upset[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Allocation order
  // ---------------------------------------------------------------------------
  // older_q[i] holds the entries allocated before entry i. A new entry is
  // younger than every entry in use, and its column is cleared for the rest.
  logic [JE-1:0] older_d [JE];
  logic [JE-1:0] older_upset;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      older_d[i] = older_q[i];
      if (free_entry_o == JW'(i)) older_d[i] = ~free_vec;
      else older_d[i][free_entry_o] = 1'b0;
    end
  end

  for (genvar i = 0; i < JE; i++) begin : g_older
    mrn_tmr_reg #(
      .WIDTH (JE)
    ) u_older (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (alloc_i),
      .d_i     (older_d[i]),
      .q_o     (older_q[i]),
      .upset_o (older_upset[i])
    );
  end

  // ===========================================================================
  // Occupancy counters
  // ===========================================================================
  // A bad capture, a dispatch, a drop, the recalls and an allocation can
  // fall in one cycle, and all are counted. The allocation comes from the
  // registered fetch grant, and no fetch pick falls in its cycle.
  logic [PEND_W-1:0] q_pend_base [NQ];
  logic [PEND_W-1:0] dec_pend_base;
  logic [PEND_W-1:0] enc_pend_base;

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      q_pend_base[q] = q_pend_q[q]
                     - PEND_W'(job_new_q && (queue_q[job_entry_q] == QW'(q)))
                     - PEND_W'(bad_cap_q && (queue_q[bad_entry_q] == QW'(q)))
                     - PEND_W'(drop_fire && (queue_q[drop_entry] == QW'(q)))
                     + recall_queue_count[q];
    end
    dec_pend_base = dec_pend_q
                  - PEND_W'(job_new_q && cnt_dec_q[job_entry_q])
                  - PEND_W'(bad_cap_q && cnt_dec_q[bad_entry_q])
                  - PEND_W'(drop_fire && cnt_dec_q[drop_entry])
                  + recall_dec_count;
    enc_pend_base = enc_pend_q
                  - PEND_W'(job_new_q && !cnt_dec_q[job_entry_q])
                  - PEND_W'(bad_cap_q && !cnt_dec_q[bad_entry_q])
                  - PEND_W'(drop_fire && !cnt_dec_q[drop_entry])
                  + recall_enc_count;
  end

  logic [PEND_W-1:0] q_pend_d [NQ];
  logic [NQ-1:0]     q_pend_upset;
  logic [1:0]        pend_upset;

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      q_pend_d[q] = q_pend_base[q] + PEND_W'(alloc_i && alloc_oh_i[q]);
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_q_pend
    mrn_tmr_reg #(
      .WIDTH (PEND_W)
    ) u_q_pend (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (q_pend_d[q]),
      .q_o     (q_pend_q[q]),
      .upset_o (q_pend_upset[q])
    );
  end

  mrn_tmr_reg #(
    .WIDTH (PEND_W)
  ) u_dec_pend (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (dec_pend_base + PEND_W'(alloc_i && alloc_dec_i)),
    .q_o     (dec_pend_q),
    .upset_o (pend_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (PEND_W)
  ) u_enc_pend (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (enc_pend_base + PEND_W'(alloc_i && !alloc_dec_i)),
    .q_o     (enc_pend_q),
    .upset_o (pend_upset[1])
  );

  assign q_pend_o   = q_pend_q;
  assign dec_pend_o = dec_pend_q;
  assign enc_pend_o = enc_pend_q;

  // ===========================================================================
  // Retire view
  // ===========================================================================
  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      ready_vec_o[i]          = (state_q[i] == E_DONE);
      ent_queue_o[i]          = queue_q[i];
      ent_group_o[i]          = group_q[i];
      ent_rec_o[i]            = '0;
      ent_rec_o[i].tag        = tag_q[i];
      ent_rec_o[i].status     = status_q[i];
      ent_rec_o[i].comb_valid = comb_need[i] && (cfinal_q[i] ? cvalid_q[i] : send_cvalid);
      ent_rec_o[i].queue[QW-1:0] = queue_q[i];
      ent_rec_o[i].ring_idx   = ring_idx_q[i];
      ent_rec_o[i].gen        = gen_q[i];
      ent_rec_o[i].cycles     = cycles_q[i];
      if (op_dec_q[i] && (status_q[i] inside {ST_OK, ST_CRC_FAIL})) ent_rec_o[i].metric = metric_q[i];
    end
  end

  // ===========================================================================
  // Copy disagreement
  // ===========================================================================
  assign upset_o = |{free_upset, bad_upset, lock_wait_upset, acq_upset, seq_upset, flag_upset,
                     snapshot_upset, job_upset, resv_upset, buf_entry_upset, eng_of_upset,
                     first_buf_upset, owe_upset, state_upset, need_main_upset, need_rrec_upset,
                     alloc_upset, ring_idx_upset, queue_upset, cnt_dec_upset, status_upset,
                     metric_upset, cycles_upset, tag_upset, gen_upset, group_upset, op_dec_upset,
                     comb_upset, cbuf_upset, cbuf_ok_upset, cfirst_upset, clast_upset,
                     same_queue_upset, same_upset, older_upset, q_pend_upset, pend_upset};

endmodule
