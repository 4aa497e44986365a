// =============================================================================
// tb.sv
// Unit testbench of mrn_sched
// =============================================================================

module tb;
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import sched_tb_pkg::*;

  localparam int RUN_CYCLES   = 30000;
  localparam int RESET_AT     = 12000;
  localparam int DRAIN_CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // ===========================================================================
  // Interfaces and DUT
  // ===========================================================================
  mrn_qctl_if qctl ();
  mrn_rd_if   desc_rd ();
  mrn_job_if  job ();
  mrn_eng_if  eng [NUM_ENGINES] ();
  mrn_rpt_if  rpt_enc ();
  mrn_rpt_if  rpt_rrec ();
  mrn_rpt_if  rpt_eng [NUM_ENGINES] ();
  mrn_cpl_if  cpl ();
  mrn_ctl_if  ctl ();
  mrn_lock_if lock ();
  mrn_err_if  err ();

  mrn_sched u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .qctl     (qctl),
    .desc_rd  (desc_rd),
    .job      (job),
    .eng      (eng),
    .rpt_enc  (rpt_enc),
    .rpt_rrec (rpt_rrec),
    .rpt_eng  (rpt_eng),
    .cpl      (cpl),
    .ctl      (ctl),
    .lock     (lock),
    .err      (err)
  );

  sched_env env;

  // ===========================================================================
  // Context port of the register stand-in
  // ===========================================================================
  ctx_t              active_ctx [NUM_QUEUES];
  ctx_t              shadow_ctx [NUM_QUEUES];
  logic [15:0]       gen        [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] commit_vec;
  logic [NUM_QUEUES-1:0] ecc_vec;

  ctx_t              cap_ctx_now;
  logic [15:0]       cap_gen_now;
  logic              cap_dbl_now;
  ctx_t              cap_ctx_q  [2];
  logic [15:0]       cap_gen_q  [2];
  logic              cap_dbl_q  [2];

  // A commit pulse in the capture cycle is captured. The result comes back
  // two cycles later, as from the register block.
  always_comb begin
    cap_ctx_now = commit_vec[qctl.cap_queue] ? shadow_ctx[qctl.cap_queue]
                                             : active_ctx[qctl.cap_queue];
    cap_gen_now = gen[qctl.cap_queue] + 16'(commit_vec[qctl.cap_queue]);
    cap_dbl_now = ecc_vec[qctl.cap_queue] && !commit_vec[qctl.cap_queue];
  end

  always @(posedge clk) begin
    cap_ctx_q[0] <= cap_ctx_now;
    cap_gen_q[0] <= cap_gen_now;
    cap_dbl_q[0] <= cap_dbl_now;
    cap_ctx_q[1] <= cap_ctx_q[0];
    cap_gen_q[1] <= cap_gen_q[0];
    cap_dbl_q[1] <= cap_dbl_q[0];
  end

  assign qctl.cap_ctx     = cap_ctx_q[1];
  assign qctl.cap_gen     = cap_gen_q[1];
  assign qctl.cap_ecc_dbl = cap_dbl_q[1];

  assign desc_rd.dat_bytes = 5'd16;

  // ===========================================================================
  // Lock table stand-in
  // ===========================================================================
  // Contents-valid after a release is answered in the release cycle itself,
  // and the present value without a release.
  logic [NUM_COMB_BUFS-1:0] lock_cvalid;
  logic [NUM_COMB_BUFS-1:0] lock_inv_pend;

  always_comb begin
    if (!lock.rel_valid) begin
      lock.rel_valid_after = (32'(lock.rel_buf) < NUM_COMB_BUFS) && lock_cvalid[lock.rel_buf];
    end else if ((32'(lock.rel_buf) < NUM_COMB_BUFS) && lock_inv_pend[lock.rel_buf]) begin
      lock.rel_valid_after = 1'b0;
    end else if (lock.rel_flip) begin
      lock.rel_valid_after = !lock.rel_last;
    end else if (lock.rel_first) begin
      lock.rel_valid_after = 1'b0;
    end else begin
      lock.rel_valid_after = (32'(lock.rel_buf) < NUM_COMB_BUFS) && lock_cvalid[lock.rel_buf];
    end
  end

  // ===========================================================================
  // Engine stand-in signals
  // ===========================================================================
  logic [NUM_ENGINES-1:0] rel_vec;
  logic [NUM_ENGINES-1:0] rel_buf_vec;
  logic [NUM_ENGINES-1:0] busy_vec;
  logic [NUM_ENGINES-1:0] recall_vec;
  logic [NUM_ENGINES-1:0] rpt_vec;
  job_t                   rpt_job    [NUM_ENGINES];
  status_e                rpt_status [NUM_ENGINES];
  logic [15:0]            rpt_metric [NUM_ENGINES];
  logic [31:0]            rpt_cycles [NUM_ENGINES];
  logic [NUM_ENGINES-1:0] eng_hs_vec;
  logic [NUM_ENGINES-1:0] offline_vec;

  // ===========================================================================
  // Drive stand-in outputs on the falling edge
  // ===========================================================================
  task automatic drive();
    env.live_job_valid = job.valid;
    env.live_job       = job.job;
    for (int q = 0; q < NUM_QUEUES; q++) env.live_aborting[q] = ctl.abort_q[q];
    if (rst_n) begin
      env.firmware();
      env.memory_drive();
      env.drive_units();
    end else begin
      env.idle_outputs();
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      rel_vec[e]     = env.eng_rel[e];
      rel_buf_vec[e] = env.eng_rel_buf[e];
      recall_vec[e]  = env.eng_recall[e];
      busy_vec[e]    = env.eng_busy[e];
      rpt_vec[e]     = env.eng_rpt_valid[e];
      rpt_job[e]     = env.eng_rpt_job[e];
      rpt_status[e]  = status_e'(env.eng_rpt_status[e]);
      rpt_metric[e]  = env.eng_rpt_metric[e];
      rpt_cycles[e]  = env.eng_rpt_cycles[e];
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      qctl.sq_base[q]     = env.sq_base[q];
      qctl.ring_log2[q]   = 3'(env.ring_log2[q]);
      qctl.sq_prod[q]     = 7'(env.sq_prod[q]);
      qctl.q_prio[q]      = env.active_ctx[q].prio;
      qctl.q_is_decode[q] = env.active_ctx[q].is_decode;
      qctl.ring_clear[q]  = env.ring_clear[q];
      qctl.cmd_pause[q]   = env.cmd_pause[q];
      qctl.cmd_resume[q]  = env.cmd_resume[q];
      qctl.cmd_commit[q]  = env.commit_now[q];
      active_ctx[q]       = env.active_ctx[q];
      shadow_ctx[q]       = env.shadow_ctx[q];
      gen[q]              = env.gen[q];
      commit_vec[q]       = env.commit_now[q];
      ecc_vec[q]          = env.ecc_dbl[q];
    end
    for (int q = 0; q < NUM_QUEUES; q++) qctl.cmd_abort[q] = env.abort_cmd[q];
    qctl.age_limit   = env.age_limit;
    for (int e = 0; e < NUM_ENGINES; e++) qctl.eng_offline[e] = env.eng_offline[e];

    desc_rd.req_ready = env.req_ready;
    desc_rd.dat_valid = env.dat_valid;
    desc_rd.dat_data  = env.dat_data;
    desc_rd.dat_last  = env.dat_last;
    desc_rd.dat_err   = env.dat_err;

    job.ready = env.job_ready;

    lock.acq_done    = env.acq_done;
    lock.acq_granted = env.acq_granted;
    lock.acq_bad     = env.acq_bad;
    for (int b = 0; b < NUM_COMB_BUFS; b++) begin
      lock_cvalid[b]   = env.lk_cvalid[b];
      lock_inv_pend[b] = env.lk_inv_pend[b];
    end

    rpt_enc.valid  = env.enc_rpt_valid;
    rpt_enc.job_id = env.enc_rpt_job.job_id;
    rpt_enc.status = status_e'(env.enc_rpt_status);
    rpt_enc.metric = env.enc_rpt_metric;
    rpt_enc.cycles = env.enc_rpt_cycles;

    rpt_rrec.valid  = env.rrec_rpt_valid;
    rpt_rrec.job_id = env.rrec_rpt_job.job_id;
    rpt_rrec.status = status_e'(env.rrec_rpt_status);
    rpt_rrec.metric = 16'hDEAD;
    rpt_rrec.cycles = 32'hDEAD;

    cpl.ready       = env.cpl_ready;
    cpl.done        = env.cpl_done;
    cpl.done_job_id = (JOB_ID_W + 1)'(env.cpl_done_job);
    cpl.done_err    = env.cpl_done_err;
  endtask

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_eng
    assign eng[e].rel_valid  = rel_vec[e];
    assign eng[e].rel_buf    = rel_buf_vec[e];
    assign eng[e].rel_recall = recall_vec[e];
    assign eng[e].busy       = busy_vec[e];
    assign rpt_eng[e].valid  = rpt_vec[e];
    assign rpt_eng[e].job_id = rpt_job[e].job_id;
    assign rpt_eng[e].status = rpt_status[e];
    assign rpt_eng[e].metric = rpt_metric[e];
    assign rpt_eng[e].cycles = rpt_cycles[e];
    assign eng_hs_vec[e]     = rpt_eng[e].valid && rpt_eng[e].ready;
    assign offline_vec[e]    = eng[e].offline;
  end

  // ===========================================================================
  // Sample the DUT on the rising edge
  // ===========================================================================
  task automatic sample();
    bit req_hs;
    bit beat_hs;
    bit job_hs;
    bit cpl_hs;
    bit enc_hs;
    bit rrec_hs;

    env.s_req_valid  = desc_rd.req_valid;
    env.s_req_addr   = desc_rd.req_addr;
    env.s_req_len    = int'(desc_rd.req_len);
    env.s_cap_valid  = qctl.cap_valid;
    env.s_cap_queue  = int'(qctl.cap_queue);
    env.s_job_valid  = job.valid;
    env.s_job        = job.job;
    env.s_cpl_valid  = cpl.valid;
    env.s_cpl_job_id = int'(cpl.job_id);
    env.s_cpl_joined = cpl.joined;
    // a record held at the port may hold a picked one behind it
    env.s_pick_open  = !(cpl.valid && !cpl.ready);
    env.s_cpl_group  = int'(cpl.irq_group);
    env.s_cpl_rec    = cpl.rec;
    env.s_err_valid  = err.valid;
    env.s_err_entry  = err.entry;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      env.s_sq_cons[q]       = int'(qctl.sq_cons[q]);
      env.s_q_paused[q]      = qctl.q_paused[q];
      env.s_q_idle[q]        = qctl.q_idle[q];
      env.s_q_cpl_stopped[q] = qctl.q_cpl_stopped[q];
    end

    req_hs  = desc_rd.req_valid && desc_rd.req_ready;
    beat_hs = desc_rd.dat_valid && desc_rd.dat_ready;
    job_hs  = job.valid && job.ready;
    cpl_hs  = cpl.valid && cpl.ready;
    enc_hs  = rpt_enc.valid && rpt_enc.ready;
    rrec_hs = rpt_rrec.valid && rpt_rrec.ready;

    if (ctl.abort_q != qctl.q_aborting) env.fail("abort broadcast differs from ABORTING");
    for (int q = 0; q < NUM_QUEUES; q++) env.s_aborting[q] = qctl.q_aborting[q];

    for (int e = 0; e < NUM_ENGINES; e++) begin
      env.s_offline[e]  = offline_vec[e];
      env.s_eng_busy[e] = qctl.eng_busy[e];
    end
    // the grant register holds the pick of the cycle before
`ifndef MRN_NETLIST
    if (u_dut.pick) env.arb.add_grant(int'(u_dut.grant_queue), env.cycle - 1, int'(u_dut.pick_idx));
`endif
    env.check_rewind();
    env.sample_status();
    env.sample_present(job_hs);
    env.snapshot_arb();
    env.check_record_order(cpl_hs);
    env.sample_units(eng_hs_vec, enc_hs, rrec_hs);
    env.capture_arrive();
    env.sample_fetch(req_hs, beat_hs);
    env.sample_dispatch(job_hs);
    env.sample_record(cpl_hs);
    env.sample_done();
    env.sample_lock(lock.acq_valid, int'(lock.acq_job_id), int'(lock.acq_buf), int'(lock.acq_op),
                    int'(lock.acq_a_len), int'(lock.acq_e_len), lock.acq_first, lock.rel_valid,
                    int'(lock.rel_buf), lock.rel_flip, lock.rel_last, lock.rel_first,
                    lock.rel_valid_after, lock.inv_valid, int'(lock.inv_buf));
    env.update_record_ready();
    env.sample_error_log();
    env.apply_commits();
    env.mark_abort();
    env.check_abort_end();
    env.check_many_end();
    env.check_abort_hold();
    env.cycle++;
  endtask

  always @(posedge clk) begin
    if (env != null && rst_n) sample();
  end

  // early records of aborted jobs taken by the job table, and drops of jobs
  // whose engine report the table still owes
  always @(posedge clk) begin
    if (env != null && rst_n && (u_dut.u_table.early != '0)) env.early_seen++;
    if (env != null && rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (env.drop_now[e] && u_dut.u_table.owe_q[env.drop_entry[e]]) env.drops_owed++;
      end
    end
  end

  always @(negedge clk) begin
    if (env != null) drive();
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  int total_completed;
  int total_errors;
  int pick_stats [9];

  // kinds of single abort run, and the figures of each
  bit abort_held;
  bit abort_decoding;

  task automatic report_abort();
    $display("sched unit: abort of queue %0d, ring of %0d, %0d records after the command, ended after %0d cycles with every other queue loaded",
             env.abort_q, 1 << env.ring_log2[env.abort_q], env.abort_records, env.abort_settle);
    abort_held     = abort_held || env.abort_held;
    abort_decoding = abort_decoding || env.abort_decoding;
  endtask

  // fetch picks of both halves of the run, before and after the reset
  task automatic add_pick_stats();
    env.arb.flush();
    while (env.arb.messages.size() > 0) env.fail(env.arb.messages.pop_front());
    pick_stats[0] += env.arb.picks_seen;
    pick_stats[1] += env.arb.checks;
    pick_stats[2] += env.arb.unsure;
    pick_stats[3] += env.arb.promoted_picks;
    pick_stats[4] += env.arb.tag_picks;
    pick_stats[5] += env.arb.held_queue_limit;
    pick_stats[6] += env.arb.held_class_room;
    pick_stats[7] += env.arb.held_lock;
    pick_stats[8] += env.arb.held_tag_hold;
  endtask

  initial begin
    int seed;
    int phase_start;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // traffic, then a reset in mid-traffic
    env = new();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (env.cycle < RESET_AT) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    add_pick_stats();
    total_completed = env.completed;
    total_errors    = env.errors;
    repeat (3) @(posedge clk);
    check_reset_state();

    // a fresh firmware and memory side, doorbell in the first cycle
    env = new();
    env.first_doorbell();

    // every third seed changes queue classes often, so that jobs of one
    // queue wait for different resources
    if (seed % 3 == 0) env.flip_rate = 50;
    @(negedge clk);
    rst_n = 1'b1;
    while (env.cycle < RUN_CYCLES) @(posedge clk);

    // drain
    env.submit_on = 1'b0;
    env.churn_on  = 1'b0;
    while (!env.drained() && env.cycle < RUN_CYCLES + DRAIN_CYCLES) @(posedge clk);
    if (!env.drained()) begin
      env.dump();
      for (int i = 0; i < JOB_ENTRIES; i++) begin
        $display("entry %0d state %0d queue %0d idx %0d opdec %0d", i,
                 u_dut.u_table.state_q[i], u_dut.u_table.queue_q[i], u_dut.u_table.ring_idx_q[i],
                 u_dut.u_table.op_dec_q[i]);
      end
      $display("resv %b %b dec_pend %0d enc_pend %0d", u_dut.u_table.resv_q[0],
               u_dut.u_table.resv_q[NUM_ENGINES-1], u_dut.u_table.dec_pend_q, u_dut.u_table.enc_pend_q);
      env.fail("traffic did not drain");
    end
    // abort of one queue with a full ring, then drain again
    // Two seeds in three time the abort command to a recall of one of the
    // queue's jobs (V7), the third aborts while other queues' long decodes
    // hold the queue's jobs in the engines' input buffers. Odd seeds of the
    // third kind abort a decoding queue that does not combine while one of
    // its jobs waits in the job register, and rate recovery then takes no
    // job for a few hundred cycles. Seeds 4, 10 and so on abort, under the
    // same long decodes, while an engine decodes a job of the queue.
    env.abort_decoding  = (seed % 6 == 4);
    env.abort_on_recall = (seed % 3 != 2) && !env.abort_decoding;
    env.abort_held      = (seed % 3 == 2) && (seed % 2 == 1);
    env.start_abort();
    while (!env.abort_ended && env.cycle < RUN_CYCLES + 2 * DRAIN_CYCLES) @(posedge clk);
    if (!env.abort_ended) env.fail("abort did not end");
    while (!env.drained() && env.cycle < RUN_CYCLES + 3 * DRAIN_CYCLES) @(posedge clk);
    if (!env.drained()) env.fail("traffic did not drain after the abort");
    report_abort();

    // aborts while a job of the queue waits complete behind another queue's
    // decode, first one with its rate-recovery report in, then a refused
    // combining job
    for (int k = 0; k < 2; k++) begin
      int limit;
      limit = env.cycle + 2 * DRAIN_CYCLES;
      env.start_drop(k == 1);
      while (!env.abort_ended && env.cycle < limit) @(posedge clk);
      if (!env.abort_ended) env.fail("abort with a buffered job did not end");
      while (!env.drained() && env.cycle < limit + DRAIN_CYCLES) @(posedge clk);
      if (!env.drained()) begin
        env.dump();
        env.fail("traffic did not drain after the abort with a buffered job");
      end
      report_abort();
    end
    env.abort_drop = 1'b0;

    // several queues aborted at once, then drain again
    phase_start = env.cycle;
    env.start_many(1'b0);
    while (!env.many_ended && env.cycle < phase_start + 2 * DRAIN_CYCLES) @(posedge clk);
    if (!env.many_ended) env.fail("aborts of several queues did not end");
    while (!env.drained() && env.cycle < phase_start + 3 * DRAIN_CYCLES) @(posedge clk);
    if (!env.drained()) env.fail("traffic did not drain after the aborts of several queues");
    env.many_report();

    // overlapping aborts written during the first one's tag reads
    phase_start = env.cycle;
    env.start_many(1'b1);
    while (!env.many_ended && env.cycle < phase_start + 2 * DRAIN_CYCLES) @(posedge clk);
    if (!env.many_ended) env.fail("overlapping aborts did not end");
    while (!env.drained() && env.cycle < phase_start + 3 * DRAIN_CYCLES) @(posedge clk);
    if (!env.drained()) env.fail("traffic did not drain after the overlapping aborts");
    env.many_report();
    repeat (20) @(posedge clk);
    if (env.errors == 0) env.check_idle();

    add_pick_stats();
    total_completed += env.completed;
    total_errors    += env.errors;
    $display("sched unit: %0d records completed, %0d dispatched, %0d record starts checked, %0d ring clears, %0d errors",
             total_completed, env.dispatched_count, env.order_checks, env.rings_cleared, total_errors);
    $display("sched unit: %0d fetch picks, %0d checked with one winner, %0d within the reference's bounds with several, %0d promoted, %0d tag reads",
             pick_stats[0], pick_stats[1], pick_stats[2], pick_stats[3], pick_stats[4]);
    $display("sched unit: queues at or above the winner's priority held by the two-job limit %0d, class room %0d, a lock wait %0d, a tag read %0d",
             pick_stats[5], pick_stats[6], pick_stats[7], pick_stats[8]);
    $display("sched unit: %0d locks granted, %0d refused while owned, %0d refused as bad, %0d recalls (after the reset)",
             env.lock_grants, env.lock_refusals, env.lock_mismatches, env.recall_count);
    $display("sched unit: %0d grouped tag reads of up to %0d, %0d invalidates, %0d cycles checked for other fetches during the tag reads of single aborts",
             env.abort_groups, env.abort_group_max, env.inv_seen, env.hold_checks);
    $display("sched unit: tag reads rewound after a failed record: %0d, records of rewound reads that left after the failure: %0d",
             env.rewinds, env.late_records);
    $display("sched unit: abort driven in the cycle of a recall of its job: %0d, recalled jobs retired without a rerun: %0d",
             env.abort_recall_timed, env.recall_ended);
    $display("sched unit: records of aborted jobs that left before their engine report: %0d (%0d taken by the table)",
             env.early_records, env.early_seen);
    $display("sched unit: combining jobs rejected in construction: %0d records, %0d of them COMB_FIRST with a lock",
             env.cons_bad_records, env.cons_bad_first);
    if (env.cons_bad_records == 0 || env.cons_bad_first == 0) begin
      $error("no record of a combining COMB_FIRST job rejected in construction");
      total_errors++;
    end
    if (abort_held) begin
      $display("sched unit: abort with a job of the queue in the job register: %0d", env.held_aborts);
      if (env.held_aborts == 0) begin
        $error("no abort with a job of the queue in the job register");
        total_errors++;
      end
    end
    if (abort_decoding) begin
      $display("sched unit: abort while a job of the queue is decoded: %0d", env.decode_aborts);
      if (env.decode_aborts == 0) begin
        $error("no abort while a job of the queue is decoded");
        total_errors++;
      end
    end
    $display("sched unit: aborts with a job behind another queue's decode: %0d of %0d, drops of buffered jobs: %0d, %0d of them refused combining jobs, %0d with an engine report owed",
             env.drop_aborts, env.drop_phases, env.drops, env.drops_refused, env.drops_owed);
    $display("sched unit: dropped jobs: %0d records, %0d retired, %0d lock releases",
             env.drop_records, env.drop_retired, env.drop_releases);
    if (env.drop_aborts != env.drop_phases || env.drops == 0 || env.drops_refused == 0 ||
        env.drop_releases == 0) begin
      $error("no abort with a job behind another queue's decode, or no drop of a job or of a refused combining job");
      total_errors++;
    end
    if (env.drop_retired != env.drops) begin
      $error("%0d dropped jobs retired, %0d dropped", env.drop_retired, env.drops);
      total_errors++;
    end
    $display("sched unit: grouped tag reads with an error on one descriptor: %0d, aborted COMB_FIRST records with COMB_BUF outside the build: %0d",
             env.group_one_err, env.inv_outside);
    foreach (env.many_lines[k]) $display("sched unit: %s", env.many_lines[k]);
    $display("sched unit: %0d cycles with several aborting queues waiting for a share", env.share_contend);
    if (pick_stats[1] + pick_stats[2] != pick_stats[0]) begin
      $error("%0d fetch picks left unchecked", pick_stats[0] - pick_stats[1] - pick_stats[2]);
      total_errors++;
    end
    if (pick_stats[1] == 0 || pick_stats[3] == 0 || pick_stats[4] == 0 || pick_stats[5] == 0 ||
        pick_stats[6] == 0) begin
      $error("a kind of fetch pick was never checked");
      total_errors++;
    end
    if (NUM_QUEUES > 4 && env.share_contend == 0) begin
      $error("no two aborting queues waited for a share together");
      total_errors++;
    end
    if (env.hold_checks == 0) begin
      $error("no cycle of the abort's tag reads was checked");
      total_errors++;
    end
    if (NUM_COMB_BUFS < 64 && !abort_held && env.inv_outside == 0) begin
      $error("no aborted COMB_FIRST record with a COMB_BUF outside the build");
      total_errors++;
    end
    if (env.abort_groups > 0 && env.group_one_err == 0) begin
      $error("no grouped tag read with an error on one descriptor");
      total_errors++;
    end
    if (total_errors != 0) $fatal(1, "sched unit: FAILED");
    $display("1 passed, 0 failed");
    $finish;
  end

  // outputs held idle in reset
  task automatic check_reset_state();
    if (desc_rd.req_valid || job.valid || cpl.valid || err.valid) begin
      env.fail("request driven in reset");
      total_errors++;
    end
  endtask

endmodule
