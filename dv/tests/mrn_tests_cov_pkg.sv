// =============================================================================
// mrn_tests_cov_pkg.sv
// Directed tests for cover points
// =============================================================================

package mrn_tests_cov_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;
  import mrn_tests_recfg_pkg::*;
  import mrn_tests_irq_pkg::*;

  // ===========================================================================
  // Aborted jobs of every operation
  // ===========================================================================
  class test_cov_abort_ops extends mrn_recfg_test;
    task abort_after(int q, int delay);
      int unsigned abort_cycle;
      env.clocks(delay);
      abort_queue(q, abort_cycle);
      wait_queue(q, 40000);
      resume_after_abort(q);
    endtask

    virtual task body();
      int enc_q = 0;
      int dec_q = (NUM_QUEUES > 1) ? 1 : 0;
      env.setup_queue(enc_q, 5, enc_ctx());
      env.setup_queue(dec_q, 5, dec_ctx(MAX_LIST_LOG2, 0));

      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 6; i++) begin
          env.queue_job(enc_job(enc_q, OP_ENC_BCH, 32, 864));
          env.queue_job(enc_job(enc_q, OP_ENC_UCI, 60 + 40 * i, 900));
        end
        env.doorbell(enc_q);
        abort_after(enc_q, 20 + 150 * round);

        for (int i = 0; i < 6; i++)
          env.queue_job(dec_job(dec_q, OP_DEC_DCI, 40 + 8 * i, 432, 3.0));
        env.doorbell(dec_q);
        abort_after(dec_q, 20 + 300 * round);
      end

      // traffic after the aborts
      repeat (3) env.submit(enc_job(enc_q, OP_ENC_BCH, 32, 864));
      repeat (3) env.submit(enc_job(enc_q, OP_ENC_UCI, 100, 700));
      repeat (3) env.submit(dec_job(dec_q, OP_DEC_DCI, 56, 432, 3.0));
    endtask
  endclass

  // ===========================================================================
  // Abort swept across the places a job can be
  // ===========================================================================
  // Long and short decodes alternate, so a short one that finishes first waits
  // at the retire point behind a long one on the other engine.
  class test_cov_abort_place extends mrn_recfg_test;
    virtual task body();
      int unsigned abort_cycle;
      int          delays[] = '{0, 10, 30, 60, 100, 160, 250, 400, 600, 900, 1300, 1800, 2500};
      env.setup_queue(0, 5, dec_ctx(MAX_LIST_LOG2, 0));

      foreach (delays[d]) begin
        for (int i = 0; i < 4; i++)
          env.queue_job(i % 2 == 0 ? dec_job(0, OP_DEC_UCI, 117, 1024, 3.0) :
                                     dec_job(0, OP_DEC_UCI, 12, 24, 6.0));
        env.doorbell(0);
        env.clocks(delays[d]);
        abort_queue(0, abort_cycle);
        wait_queue(0, 40000);
        resume_after_abort(0);
      end

      // records held at the write response, so finished jobs wait to retire
      if (NUM_QUEUES > 1) begin
        env.setup_queue(1, 5, enc_ctx());
        env.axi.hold_b[0] = 1;
        for (int i = 0; i < 14; i++) env.queue_job(enc_job(1, OP_ENC_DCI, 40, 216));
        env.doorbell(1);
        env.clocks(1500);
        abort_queue(1, abort_cycle);
        env.clocks(50);
        env.axi.hold_b[0] = 0;
        wait_queue(1, 40000);
        resume_after_abort(1);
        repeat (2) env.submit(enc_job(1, OP_ENC_DCI, 40, 216));
      end
      repeat (2) env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 3.0));
    endtask
  endclass

  // ===========================================================================
  // Engine offline swept across construction, rate recovery and input buffer
  // ===========================================================================
  class test_cov_recall_place extends mrn_recfg_test;
    virtual task body();
      int delays[] = '{0, 8, 16, 30, 50, 80, 120, 180, 260, 400, 600, 900};
      env.setup_queue(0, 5, dec_ctx(MAX_LIST_LOG2, 0));

      foreach (delays[d]) begin
        int mask = (d % 2 == 0) ? env.all_engines() : 1;
        for (int i = 0; i < 3; i++) env.queue_job(dec_job(0, OP_DEC_UCI, 117, 1024 + 512 * i, 3.0));
        env.doorbell(0);
        env.clocks(delays[d]);
        env.engines_offline(mask);
        env.clocks(600);
        env.engines_offline(0);
        env.wait_done(100000);
      end
      repeat (2) env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 3.0));
    endtask
  endclass

  // ===========================================================================
  // ENC_UCI bus errors and BAD_DESC rule 4 on every operation
  // ===========================================================================
  class test_cov_uci_err extends mrn_test;
    virtual task body();
      mrn_tb_job job;
      int        dec_q        = (NUM_QUEUES > 1) ? 1 : 0;
      int        operations[] = '{OP_ENC_DCI, OP_ENC_BCH, OP_ENC_UCI};
      env.setup_queue(0, 4, enc_ctx());
      env.clear_log();

      // payload read and codeword write errors
      job = enc_job(0, OP_ENC_UCI, 100, 700);
      env.queue_job(job);
      job.exp_axi_err = 1;
      env.axi.add_err_range(job.in_addr, job.in_addr, RESP_SLVERR, 1'b1, 1'b0);
      job = enc_job(0, OP_ENC_UCI, 15, 300);
      env.queue_job(job);
      job.exp_axi_err = 1;
      env.axi.add_err_range(job.out_addr, job.out_addr, RESP_DECERR, 1'b0, 1'b1);
      env.doorbell(0);
      env.wait_done(100000);
      env.expect_log(LOG_AXI_READ, "ENC_UCI payload read SLVERR");

      // unaligned output
      foreach (operations[i]) begin
        job = enc_job(0, operations[i], operations[i] == OP_ENC_BCH ? 32 : 40,
                      operations[i] == OP_ENC_BCH ? 864 : 216);
        job.misalign_out = 1;
        env.submit(job);
      end
      if (dec_q != 0) begin
        env.setup_queue(dec_q, 4, dec_ctx(0, 0));
        job = dec_job(dec_q, OP_DEC_DCI, 40, 216);
        job.misalign_out = 1;
        env.submit(job);
      end
      env.wait_done(100000);
      env.expect_log(LOG_BAD_DESC, "BAD_DESC rule 4");

      repeat (3) env.submit(enc_job(0, OP_ENC_UCI, 100, 700));
    endtask
  endclass

  // ===========================================================================
  // Coalescing on the upper interrupt groups
  // ===========================================================================
  class test_cov_irq_groups extends mrn_irq_test;
    virtual task body();
      attach();
      for (int q = 0; q < IRQ_GROUPS; q++) env.setup_queue(q, 5, enc_ctx(0, q));
      env.apb.write(REG_IRQ_ENABLE, model.group_mask());

      for (int g = 0; g < IRQ_GROUPS; g++) begin
        set_coal(g, 1, 0);
        run_jobs(g, 2, "threshold 1");
        ack(32'h1 << g);
        set_coal(g, 4, 0);
        run_jobs(g, 4, "threshold 4");
        ack(32'h1 << g);
        set_coal(g, 8, 400);
        run_jobs(g, 2, "timer");
        env.clocks(500);
        ack(32'h1 << g);
      end
      tb_info(summary());
    endtask
  endclass

  // ===========================================================================
  // Record bursts of every length
  // ===========================================================================
  // Record write responses are held while a run of encodes finishes, so the
  // records collect and leave in bursts when the responses are let go. Records
  // of the job table leave in short bursts, so the long ones come from tag records.
  class test_cov_bursts extends mrn_recfg_test;
    localparam int LEAD     = 2;
    localparam int TAG_RUN  = 16;
    localparam int HELD_RUN = 24;

    // A run of tag records is cut where slot n of the completion ring opens a
    // 4 KB page. Queue 0 gets two encodes whose records wait behind the held
    // writes, and it is then paused with 16 more accepted descriptors and
    // aborted. The waiting records may join the run, so n is swept past both.
    task split_run(int cut);
      int unsigned cycle;
      int          mark;
      place_ring(0, cut);

      env.axi.hold_b[0] = 1;
      fill_write_channel(1);
      mark = env.sb.record_aws.size();
      repeat (LEAD) begin
        env.submit(enc_job(0, OP_ENC_DCI, 40, 108));
        env.clocks(400);
      end
      env.apb.qwrite(0, Q_CMD, CMD_PAUSE);
      for (int i = 0; i < TAG_RUN; i++) env.queue_job(enc_job(0, OP_ENC_DCI, 40, 108));
      env.doorbell(0);
      abort_queue(0, cycle);
      env.clocks(400 + 40 * TAG_RUN);
      env.axi.hold_b[0] = 0;
      wait_queue(0, 20000);
      wait_queue(1, 20000);

      tb_info($sformatf("records with slot %0d opening a page left in bursts of%s", cut,
                        burst_lengths(0, mark)));
      resume_after_abort(0);
      env.wait_done(20000);
    endtask

    // The same cut with the record write addresses held instead, so that the
    // tag records gather behind the first burst of the abort while it waits
    // for its request and no record slot is taken by another queue.
    task held_run(int cut);
      int unsigned cycle;
      int          mark;
      place_ring(0, cut);

      mark = env.sb.record_aws.size();
      env.apb.qwrite(0, Q_CMD, CMD_PAUSE);
      for (int i = 0; i < HELD_RUN; i++) env.queue_job(enc_job(0, OP_ENC_DCI, 40, 108));
      env.doorbell(0);
      env.axi.hold_aw[0] = 1;
      abort_queue(0, cycle);
      env.clocks(400 + 40 * HELD_RUN);
      env.axi.hold_aw[0] = 0;
      wait_queue(0, 20000);

      tb_info($sformatf("held records with slot %0d opening a page left in bursts of%s", cut,
                        burst_lengths(0, mark)));
      resume_after_abort(0);
      env.wait_done(20000);
    endtask

    virtual task body();
      env.setup_queue(0, 6, enc_ctx());
      for (int count = 1; count <= 20; count++) begin
        env.axi.hold_b[0] = 1;
        for (int i = 0; i < count; i++) env.queue_job(enc_job(0, OP_ENC_DCI, 40, 108));
        env.doorbell(0);
        env.clocks(300 + 60 * count);
        env.axi.hold_b[0] = 0;
        env.wait_done(100000);
      end
      env.axi.set_backpressure(30, 80);
      for (int count = 1; count <= 16; count++) begin
        for (int i = 0; i < count; i++) env.queue_job(enc_job(0, OP_ENC_DCI, 40, 108));
        env.doorbell(0);
        env.wait_done(100000);
      end
      env.axi.set_backpressure(2, 20);

      // Codeword responses held as well, so that records become ready together
      for (int count = 2; count <= 16; count++) begin
        env.axi.hold_b[0] = 1;
        env.axi.hold_b[2] = 1;
        for (int i = 0; i < count; i++) env.queue_job(enc_job(0, OP_ENC_DCI, 40, 108));
        env.doorbell(0);
        env.clocks(300 + 60 * count);
        env.axi.hold_b[2] = 0;
        env.clocks(20);
        env.axi.hold_b[0] = 0;
        env.wait_done(100000);
      end

      // tag record runs cut by a page
      if (NUM_QUEUES > 1) begin
        env.setup_queue(1, 4, enc_ctx());
        for (int cut = LEAD + 7; cut <= LEAD + TAG_RUN - 1; cut++) split_run(cut);
      end
      for (int cut = 5; cut <= HELD_RUN - 1; cut++) held_run(cut);
    endtask
  endclass

  // ===========================================================================
  // Record bursts of 9 to 15 behind a held codeword address
  // ===========================================================================
  // A codeword write of queue 1 is held at the write address channel, so that
  // record bursts wait for their request while the completion writer's record
  // slots stay free. Queues 2 and 3 are aborted first with lone tag records,
  // whose bursts take the write client's first requests. Queue 0, whose
  // completion ring has a 4 KB page opening at slot n, is then aborted with
  // n + 4 accepted descriptors, so that its tag records gather behind the
  // waiting bursts and the page cuts the run at n. The block chooses where
  // bursts split, so a length that does not form is reported and not failed,
  // and every record is checked by the scoreboard.
  class test_cov_burst_lengths extends mrn_recfg_test;
    localparam int EXTRA = 4;

    bit blocked;

    // With a codeword response held the encoder issued no second codeword
    // write, so held responses cannot fill the channel. A held address blocks
    // every later write instead.
    task block_write_address();
      int unsigned start = env.apb_vif.cycle;
      env.axi.hold_aw[2] = 1;
      env.submit(enc_job(1, OP_ENC_DCI, 40, 108));
      do begin
        @(posedge env.apb_vif.clk);
        blocked = env.axi_vif.awvalid === 1'b1 && env.axi_vif.awid == 4'd2;
      end while (!blocked && env.apb_vif.cycle < start + 3000);
    endtask

    // Up to two lone records of queue 2, split because its slot 1 opens a
    // page, and a third from queue 3, because a run never crosses queues
    task lead_records(int lead);
      int unsigned cycle;
      place_ring(2, 1);
      env.apb.qwrite(2, Q_CMD, CMD_PAUSE);
      for (int i = 0; i < lead && i < 2; i++) env.queue_job(enc_job(2, OP_ENC_DCI, 40, 108));
      env.doorbell(2);
      abort_queue(2, cycle);
      if (lead > 2) begin
        env.apb.qwrite(3, Q_CMD, CMD_PAUSE);
        env.queue_job(enc_job(3, OP_ENC_DCI, 40, 108));
        env.doorbell(3);
        abort_queue(3, cycle);
      end
      env.clocks(300);
    endtask

    task gather(int length, int lead, output bit formed);
      int unsigned cycle;
      int          mark;
      place_ring(0, length);
      mark = env.sb.record_aws.size();
      block_write_address();
      lead_records(lead);

      env.apb.qwrite(0, Q_CMD, CMD_PAUSE);
      for (int i = 0; i < length + EXTRA; i++) env.queue_job(enc_job(0, OP_ENC_DCI, 40, 108));
      env.doorbell(0);
      abort_queue(0, cycle);
      env.clocks(400 + 40 * (length + EXTRA));
      env.axi.hold_aw[2] = 0;
      for (int q = 0; q < 4; q++) wait_queue(q, 20000);

      // lengths seen at the write address channel
      formed = 0;
      for (int i = mark; i < env.sb.record_aws.size(); i++)
        if (env.sb.record_aws[i].q == 0 && env.sb.record_aws[i].beats == length) formed = 1;
      tb_info($sformatf("run of %0d with the codeword address %s and %0d lead records left in bursts of%s",
                        length, blocked ? "held" : "not seen", lead, burst_lengths(0, mark)));
      check_abort_bursts(env, 0, cycle, env.apb_vif.cycle);

      resume_after_abort(0);
      resume_after_abort(2);
      if (lead > 2) resume_after_abort(3);
      env.wait_done(20000);
    endtask

    // Three lead records leave the run enough slots if the write client takes
    // up to two requests while the address channel is blocked, and two are
    // tried where three leave the run short.
    virtual task body();
      int    lengths[] = '{9, 11, 12, 13, 14, 15};
      string summary   = "";
      env.setup_queue(1, 4, enc_ctx());
      env.setup_queue(3, 4, enc_ctx());

      foreach (lengths[i]) begin
        bit formed = 0;
        int lead   = 3;
        gather(lengths[i], lead, formed);
        if (!formed) begin
          lead = 2;
          gather(lengths[i], lead, formed);
        end
        summary = {summary, formed ? $sformatf(" %0d (lead %0d)", lengths[i], lead) :
                                     $sformatf(" %0d (not formed)", lengths[i])};
      end
      tb_info($sformatf("record bursts formed:%s", summary));
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_cov_test_select(string name);
    case (name)
      "cov_abort_ops":     begin test_cov_abort_ops     t = new(); return t; end
      "cov_abort_place":   begin test_cov_abort_place   t = new(); return t; end
      "cov_recall_place":  begin test_cov_recall_place  t = new(); return t; end
      "cov_uci_err":       begin test_cov_uci_err       t = new(); return t; end
      "cov_irq_groups":    begin test_cov_irq_groups    t = new(); return t; end
      "cov_bursts":        begin test_cov_bursts        t = new(); return t; end
      "cov_burst_lengths": begin test_cov_burst_lengths t = new(); return t; end
      default:             return null;
    endcase
  endfunction

endpackage
