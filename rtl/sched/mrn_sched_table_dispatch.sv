// =============================================================================
// mrn_sched_table_dispatch.sv
// Job table dispatch, engine buffers and waiting counts
// =============================================================================

module mrn_sched_table_dispatch
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_sched_table_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  parameter int unsigned NE = NUM_ENGINES,
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned EW = (NE > 1) ? $clog2(NE) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1,
  localparam int unsigned PEND_W = $clog2(JE + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  // allocation and capture
  input  logic              alloc_i,
  input  logic [NQ-1:0]     alloc_oh_i,
  input  logic              alloc_dec_i,
  input  logic              cap_fire_i,
  input  logic [JW-1:0]     cap_entry_i,
  input  job_t              cap_job_i,
  input  status_e           cap_status_i,

  // entry view
  input  ent_state_e        state_i              [JE],
  input  logic [JE-1:0]     wait_i,
  input  logic [JE-1:0]     older_i              [JE],
  input  logic [JE-1:0]     same_i               [JE],
  input  logic [QW-1:0]     queue_i              [JE],
  input  logic              cnt_dec_i            [JE],
  input  logic              op_dec_i             [JE],
  input  logic              need_main_i          [JE],
  input  logic [JE-1:0]     aborted_i,
  input  logic [JE-1:0]     comb_need_i,
  input  logic [JE-1:0]     locked_i,
  input  logic [JE-1:0]     owe_i,

  // dispatch
  output logic              job_valid_o,
  input  logic              job_ready_i,
  output job_t              job_o,
  output logic              disp_fire_o,
  output logic [JW-1:0]     disp_entry_o,
  output logic [EW-1:0]     pick_engine_o,
  output logic              pick_ibuf_o,
  output logic [JE-1:0]     queue_head_o,

  // engine input buffers
  input  logic [NE-1:0]     eng_offline_i,
  input  logic [NE-1:0]     rel_valid_i,
  input  logic [NE-1:0]     rel_buf_i,
  output logic [1:0]        resv_o               [NE],
  output logic [JW-1:0]     buf_entry_o          [NE][2],
  output logic [NE-1:0]     eng_owed_o,

  // waiting counts
  input  logic              drop_fire_i,
  input  logic [JW-1:0]     drop_entry_i,
  input  logic [PEND_W-1:0] recall_queue_count_i [NQ],
  input  logic [PEND_W-1:0] recall_dec_count_i,
  input  logic [PEND_W-1:0] recall_enc_count_i,
  output logic [PEND_W-1:0] q_pend_o             [NQ],
  output logic [PEND_W-1:0] dec_pend_o,
  output logic [PEND_W-1:0] enc_pend_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  logic [1:0]          resv_q      [NE];
  logic [JW-1:0]       buf_entry_q [NE][2];
  logic [EW-1:0]       eng_of_q    [JE];
  logic                job_new_q;
  logic [JW-1:0]       job_entry_q;
  logic                job_valid_q;
  logic [EW-1:0]       job_engine_q;
  logic                job_ibuf_q;
  job_t                ram_job;
  logic [PEND_W-1:0]   q_pend_q    [NQ];
  logic [PEND_W-1:0]   dec_pend_q;
  logic [PEND_W-1:0]   enc_pend_q;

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
      queue_head[i] = wait_i[i] && ((older_i[i] & same_i[i] & wait_i) == '0);
      cand[i]       = queue_head[i] && !aborted_i[i] && (!comb_need_i[i] || locked_i[i]) &&
                      (!op_dec_i[i] || eng_avail);
    end
    disp_entry = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if (cand[i] && ((cand & older_i[i]) == '0)) disp_entry = JW'(i);
    end
  end

  assign take      = !job_valid_q || job_ready_i;
  assign disp_fire = take && (cand != '0);
  assign bad_cap   = cap_fire_i && (cap_status_i != ST_OK);

  assign disp_fire_o   = disp_fire;
  assign disp_entry_o  = disp_entry;
  assign pick_engine_o = pick_engine;
  assign pick_ibuf_o   = pick_ibuf;
  assign queue_head_o  = queue_head;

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
    .d_i     (op_dec_i[disp_entry] ? pick_engine : '0),
    .q_o     (job_engine_q),
    .upset_o (job_upset[3])
  );

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_job_ibuf (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (take && disp_fire),
    .d_i     (op_dec_i[disp_entry] ? pick_ibuf : 1'b0),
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
        if (disp_fire && op_dec_i[disp_entry] && (32'(pick_engine) == e) &&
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
  // Engine buffer entries
  // ===========================================================================
  // The entry that holds each engine input buffer is kept, so that a release
  // or a recall names its job.
  logic [1:0]         buf_entry_en [NE];
  logic [NE-1:0][1:0] buf_entry_upset;
  logic [JE-1:0]      eng_of_upset;

  always_comb begin
    for (int unsigned e = 0; e < NE; e++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        buf_entry_en[e][b] = disp_fire && op_dec_i[disp_entry] && (32'(pick_engine) == e) &&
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

  assign buf_entry_o = buf_entry_q;

  // An engine owes a report for every decode dispatched to it until the
  // report or a recall, which covers the payload write after the buffer
  // release.
  always_comb begin
    eng_owed_o = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if ((state_i[i] == E_RUN) && need_main_i[i] && op_dec_i[i]) eng_owed_o[eng_of_q[i]] = 1'b1;
      if (owe_i[i]) eng_owed_o[eng_of_q[i]] = 1'b1;
    end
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
                     - PEND_W'(job_new_q && (queue_i[job_entry_q] == QW'(q)))
                     - PEND_W'(bad_cap_q && (queue_i[bad_entry_q] == QW'(q)))
                     - PEND_W'(drop_fire_i && (queue_i[drop_entry_i] == QW'(q)))
                     + recall_queue_count_i[q];
    end
    dec_pend_base = dec_pend_q
                  - PEND_W'(job_new_q && cnt_dec_i[job_entry_q])
                  - PEND_W'(bad_cap_q && cnt_dec_i[bad_entry_q])
                  - PEND_W'(drop_fire_i && cnt_dec_i[drop_entry_i])
                  + recall_dec_count_i;
    enc_pend_base = enc_pend_q
                  - PEND_W'(job_new_q && !cnt_dec_i[job_entry_q])
                  - PEND_W'(bad_cap_q && !cnt_dec_i[bad_entry_q])
                  - PEND_W'(drop_fire_i && !cnt_dec_i[drop_entry_i])
                  + recall_enc_count_i;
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
  // Copy disagreement
  // ===========================================================================
  assign upset_o = |{bad_upset, snapshot_upset, job_upset, resv_upset, buf_entry_upset,
                     eng_of_upset, q_pend_upset, pend_upset};

endmodule

