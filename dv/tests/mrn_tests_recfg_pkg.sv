// =============================================================================
// mrn_tests_recfg_pkg.sv
// Reconfiguration tests
// =============================================================================

package mrn_tests_recfg_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  class mrn_recfg_test extends mrn_test;
    bit stop_feed;
    int feeders;

    function int other_engine(int e);
      return (e + 1) % NUM_ENGINES;
    endfunction

    function int pending_of(int q);
      int count = 0;
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == q && env.sb.all_jobs[i].done_count == 0 &&
            !env.sb.all_jobs[i].no_record)
          count++;
      return count;
    endfunction

    function int llr_reads(mrn_tb_job job);
      bit [31:0] aligned = job.in_addr & ~32'hF;
      return env.sb.reads_of(aligned) + ((aligned != job.in_addr) ? env.sb.reads_of(job.in_addr) : 0);
    endfunction

    function mrn_tb_job comb_job(int q, int buffer, int a_len, int e_len, bit first, bit last,
                                 real es_n0_db = 1.0);
      mrn_tb_job job = dec_job(q, OP_DEC_UCI, a_len, e_len, es_n0_db);
      job.comb_buf   = buffer;
      job.comb_first = first;
      job.comb_last  = last;
      return job;
    endfunction

    function bit record_comb_valid(mrn_tb_job job);
      bit [31:0] addr = env.sb.cq_base[job.q] + 16 * (job.idx % (1 << env.sb.ring_log2[job.q]));
      bit [31:0] word = env.axi.peek32(addr);
      return word[19];
    endfunction

    task expect_status(mrn_tb_job job, int status, string what);
      if (job.done_count != 1)
        tb_error($sformatf("%s: %s has %0d records", job.name(), what, job.done_count));
      else if (job.status_seen != status)
        tb_error($sformatf("%s: %s status %0d, expected %0d", job.name(), what, job.status_seen,
                           status));
    endtask

    task wait_queue(int q, int unsigned max_cycles);
      int unsigned start = env.apb_vif.cycle;
      while (pending_of(q) > 0 && env.apb_vif.cycle < start + max_cycles) env.clocks(10);
      if (pending_of(q) > 0)
        tb_error($sformatf("q%0d: %0d jobs without a record after %0d cycles", q, pending_of(q),
                           max_cycles));
    endtask

    // Abort of a queue with every job in flight expected ABORTED
    task abort_queue(int q, output int unsigned cycle);
      env.apb.qwrite(q, Q_CMD, CMD_ABORT);
      cycle = env.apb.last_cycle;
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == q && env.sb.all_jobs[i].done_count == 0) begin
          if (!env.sb.all_jobs[i].fetched) env.sb.all_jobs[i].must_abort = 1;
          else env.sb.all_jobs[i].abort_ok = 1;
        end
    endtask

    // A queue stays ABORTING after its last record while an engine still owes
    // the skip of a job that got its record early, which can take the rest of
    // a decode, so firmware waits for ABORTING to clear before a resume.
    task wait_abort_end(int q);
      bit [31:0]   value;
      int unsigned start = env.apb_vif.cycle;
      do begin
        env.apb.qread(q, Q_STATUS, value);
        if (!(value[0] && !value[2])) env.clocks(8);
      end while (!(value[0] && !value[2]) && env.apb_vif.cycle < start + 40000);
      if (!value[0] || value[2])
        tb_error($sformatf("q%0d STATUS 0x%04h 40000 cycles after its abort", q, value[15:0]));
    endtask

    task resume_after_abort(int q);
      wait_abort_end(q);
      env.apb.qwrite(q, Q_CMD, CMD_RESUME);
    endtask

    task wait_offline_idle(int e, int unsigned max_cycles, output bit idle);
      bit [31:0]   value;
      int unsigned start = env.apb_vif.cycle;
      idle = 0;
      while (!idle && env.apb_vif.cycle < start + max_cycles) begin
        env.apb.read(REG_ENG_STATUS, value);
        idle = value[8 + e];
        if (value[e] && value[8 + e])
          tb_error($sformatf("ENG_STATUS 0x%03h: engine %0d decoding and offline", value[11:0], e));
        if (!idle) env.clocks(8);
      end
      if (!idle)
        tb_error($sformatf("engine %0d not offline and idle after %0d cycles", e, max_cycles));
    endtask

    // While an engine stays offline, OFFLINE_IDLE stays set and DECODING clear.
    task watch_offline(int mask, int unsigned cycles);
      bit [31:0]   value;
      int unsigned start = env.apb_vif.cycle;
      bit          reported = 0;
      while (env.apb_vif.cycle < start + cycles) begin
        env.apb.read(REG_ENG_STATUS, value);
        for (int e = 0; e < NUM_ENGINES; e++)
          if (mask[e] && (value[e] || !value[8 + e]) && !reported) begin
            tb_error($sformatf("ENG_STATUS 0x%03h at cycle %0d while engine %0d stays offline",
                               value[11:0], env.apb.last_cycle, e));
            reported = 1;
          end
        env.clocks(16);
      end
    endtask
  endclass

  // ===========================================================================
  // Engine offline in the cycle of a dispatch to it
  // ===========================================================================
  // The descriptor's last R beat is placed on a known cycle, and ENG_CTRL is
  // written at every offset from it up to a few cycles past the job's first LLR
  // read, so one of the writes meets the dispatch.
  class test_eng_offline_dispatch extends mrn_recfg_test;
    int engine = NUM_ENGINES - 1;

    // The poller is stopped first, so that the timed APB write finds the bus free.
    task hold_descriptor(mrn_tb_job job, output int unsigned last_beat);
      int unsigned waited = 0;
      env.poll_on = 0;
      env.clocks(12);
      env.axi.hold_desc          = 1;
      env.axi.desc_release_cycle = 32'hFFFF_FFFF;
      env.submit(job);
      while ((env.axi.rd_q[0].size() == 0 || env.axi.rd_q[0][0].ready_cycle > env.apb_vif.cycle)
             && waited < 5000) begin
        env.clocks(1);
        waited++;
      end
      @(posedge env.apb_vif.clk);
      env.axi.desc_release_cycle = env.apb_vif.cycle + 10;
      last_beat = env.apb_vif.cycle + 11;
    endtask

    virtual task body();
      int          first_llr;
      int unsigned last_beat;
      int          rest_mask = env.all_engines() & ~(1 << engine);
      mrn_tb_job   job;
      bit          seen;
      bit          idle;

      env.axi.set_backpressure(0, 0);
      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0));
      if (rest_mask != 0) begin
        env.engines_offline(rest_mask);
        wait_offline_idle(other_engine(engine), 5000, idle);
      end

      // first LLR read of a job dispatched to the engine, from the descriptor's last beat
      job = dec_job(0, OP_DEC_UCI, 40, 256, 3.0);
      hold_descriptor(job, last_beat);
      env.wait_ar(1, job.in_addr & ~32'hF, job.in_addr + job.e_len, 5000, seen);
      first_llr = int'(env.sb.ar_cycle[1]) - int'(last_beat);
      env.axi.hold_desc = 0;
      env.poll_on = 1;
      env.wait_done(20000);
      if (!seen || job.capture_cycle != last_beat) begin
        tb_error($sformatf("calibration job: LLR read %0b, last beat %0d planned %0d", seen,
                           job.capture_cycle, last_beat));
        return;
      end
      tb_info($sformatf("first LLR read %0d cycles after the descriptor's last beat", first_llr));
      if (first_llr > 60) first_llr = 60;

      for (int offset = -2; offset <= first_llr + 3; offset++) begin
        int reads;
        job = dec_job(0, OP_DEC_UCI, 40, 256, 3.0);
        hold_descriptor(job, last_beat);
        while (env.apb_vif.cycle != last_beat + offset - 2) @(posedge env.apb_vif.clk);
        env.engines_offline(env.all_engines());
        env.poll_on = 1;
        if (int'(env.apb.last_cycle) - int'(last_beat) != offset)
          tb_error($sformatf("ENG_CTRL written at t + %0d, planned t + %0d",
                             int'(env.apb.last_cycle) - int'(last_beat), offset));
        env.axi.hold_desc = 0;

        // nothing decodes while every engine is offline
        wait_offline_idle(engine, 3000, idle);
        env.clocks(400);
        if (job.done_count != 0)
          tb_error($sformatf("%s: completed with every engine offline (t + %0d)", job.name(),
                             offset));
        env.engines_offline((NUM_ENGINES > 1) ? (1 << engine) : 0);
        env.wait_done(6000);
        if (job.done_count == 0) begin
          env.engines_offline(0);
          env.wait_done(6000);
        end
        reads = llr_reads(job);
        tb_info($sformatf("offline at t + %0d: LLRs read %0d times, decoded by engine %0d",
                          offset, reads, env.sb.engine_of(job)));
        if (rest_mask != 0 && env.sb.engine_of(job) == engine)
          tb_error($sformatf("%s: decoded by offline engine %0d", job.name(), engine));
        env.engines_offline(rest_mask);
        if (rest_mask != 0) wait_offline_idle(other_engine(engine), 5000, idle);
      end
      env.engines_offline(0);
      repeat (4) env.submit(dec_job(0, OP_DEC_UCI, 40, 256, 3.0));
    endtask
  endclass

  // ===========================================================================
  // Recalled job holding a lock, waiting list full of jobs waiting for it
  // ===========================================================================
  class test_eng_offline_lock extends mrn_recfg_test;
    localparam int BUFFER = 11;

    mrn_offline_monitor access_monitor;

    virtual task body();
      int        first = 0;
      int        second = other_engine(0);
      mrn_tb_job long_job;
      mrn_tb_job chain[4];
      mrn_tb_job fill[$];
      bit        seen;
      bit        idle;
      int        reads;

      access_monitor = new(env);
      fork
        access_monitor.run();
      join_none

      env.axi.latency   = 100;
      env.axi.b_latency = 40;
      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0));
      env.setup_queue(1, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      env.setup_queue(2, 4, dec_ctx(1, 0));

      // only the first engine online
      if (NUM_ENGINES > 1) begin
        env.engines_offline(1 << second);
        wait_offline_idle(second, 5000, idle);
        if (idle) access_monitor.watch(second, env.apb.last_cycle);
      end

      // a long decode, then the chain's first repetition in the engine's second buffer
      long_job = dec_job(0, OP_DEC_UCI, 300, 1024, 3.0);
      env.submit(long_job);
      foreach (chain[rep]) begin
        chain[rep] = comb_job(1, BUFFER, 117, 8192, rep == 0, rep == 3, -6.0);
        env.queue_job(chain[rep]);
      end
      env.doorbell(1);
      env.wait_ar(1, chain[0].in_addr & ~32'hF, chain[0].in_addr + 8191, 20000, seen);
      if (!seen) tb_error("first repetition never read its LLRs");

      // the second engine back, and more decodes to fill the waiting list
      if (NUM_ENGINES > 1) begin
        env.engines_offline(0);
        access_monitor.release_at(second, env.apb.last_cycle);
      end
      for (int i = 0; i < 6; i++) begin
        mrn_tb_job job = dec_job((i < 3) ? 0 : 2, OP_DEC_UCI, 117, 1024, 3.0);
        fill.push_back(job);
        env.submit(job);
      end
      env.clocks(300);
      if (long_job.done_count != 0 || chain[0].done_count != 0)
        tb_error("the long decode or the first repetition ended before the offline");

      // first engine offline while the repetition holds its lock
      env.engines_offline(1 << first);
      wait_offline_idle(first, 10000, idle);
      if (idle) begin
        access_monitor.watch(first, env.apb.last_cycle);
        if (NUM_ENGINES == 1) access_monitor.watch(access_monitor.ALL, env.apb.last_cycle);
      end
      if (NUM_ENGINES == 1) begin
        watch_offline(1, 4000);
        env.engines_offline(0);
        access_monitor.release_at(first, env.apb.last_cycle);
        access_monitor.release_at(access_monitor.ALL, env.apb.last_cycle);
      end
      env.wait_done(200000);
      reads = llr_reads(chain[0]);
      tb_info($sformatf("first repetition: LLRs read %0d times, decoded by engine %0d", reads,
                        env.sb.engine_of(chain[0])));
      if (reads < 2) tb_error("first repetition was not recalled, so the case was not reached");
      if (NUM_ENGINES > 1 && env.sb.engine_of(chain[0]) != second)
        tb_error($sformatf("recalled repetition decoded by engine %0d", env.sb.engine_of(chain[0])));
      env.engines_offline(0);
      access_monitor.release_at(first, env.apb.last_cycle);
      repeat (3) env.submit(comb_job(1, BUFFER, 117, 8192, 1'b1, 1'b1, -6.0));
    endtask
  endclass

  // ===========================================================================
  // Every engine offline: decodes wait, encodes go on
  // ===========================================================================
  class test_eng_offline_all extends mrn_recfg_test;
    mrn_offline_monitor access_monitor;

    virtual task body();
      mrn_tb_job decodes[$];
      mrn_tb_job encodes[$];
      bit        idle;

      access_monitor = new(env);
      fork
        access_monitor.run();
      join_none
      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0));
      env.setup_queue(1, 4, enc_ctx());
      env.setup_queue(2, 4, dec_ctx(1, 0, 1'b1));
      for (int i = 0; i < 6; i++) env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 3.0));
      env.clocks(1500);

      // every engine offline while decodes run
      env.engines_offline(env.all_engines());
      for (int e = 0; e < NUM_ENGINES; e++) begin
        wait_offline_idle(e, 10000, idle);
        if (idle) access_monitor.watch(e, env.apb.last_cycle);
      end
      if (idle) access_monitor.watch(access_monitor.ALL, env.apb.last_cycle);
      for (int i = 0; i < 6; i++) begin
        mrn_tb_job job = dec_job((i % 2) ? 2 : 0, OP_DEC_UCI, 60, 512, 2.0);
        job.comb_buf   = 2;
        job.comb_first = (i == 1);
        decodes.push_back(job);
        env.submit(job);
        job = enc_job(1, (i % 2) ? OP_ENC_BCH : OP_ENC_DCI, (i % 2) ? 32 : 80, 864);
        encodes.push_back(job);
        env.submit(job);
      end
      watch_offline(env.all_engines(), 8000);
      foreach (encodes[i])
        if (encodes[i].done_count != 1)
          tb_error($sformatf("%s: encode without a record while the engines are offline",
                             encodes[i].name()));
      foreach (decodes[i])
        if (decodes[i].done_count != 0)
          tb_error($sformatf("%s: decode completed with every engine offline", decodes[i].name()));

      // one engine back online takes all the decodes
      env.engines_offline(env.all_engines() & ~1);
      access_monitor.release_at(0, env.apb.last_cycle);
      access_monitor.release_at(access_monitor.ALL, env.apb.last_cycle);
      env.wait_done(100000);
      foreach (decodes[i])
        if (env.sb.engine_of(decodes[i]) != 0)
          tb_error($sformatf("%s: decoded by engine %0d, only engine 0 is online",
                             decodes[i].name(), env.sb.engine_of(decodes[i])));
      env.engines_offline(0);
      for (int e = 1; e < NUM_ENGINES; e++) access_monitor.release_at(e, env.apb.last_cycle);
      repeat (4) env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 3.0));
    endtask
  endclass

  // ===========================================================================
  // Engines toggled offline and online through a long run
  // ===========================================================================
  class test_eng_offline_toggle extends mrn_recfg_test;
    localparam int STEPS = 120;

    task feed_decode(int q);
      feeders++;
      while (!stop_feed) begin
        int        op = ($urandom_range(1, 0) == 0) ? OP_DEC_UCI : OP_DEC_DCI;
        mrn_tb_job job = env.gen.random_op(op, 1024);
        job.q = q;
        env.make_llrs(job, $urandom_range(6, 1), 20);
        env.submit(job);
        env.clocks($urandom_range(200, 20));
      end
      feeders--;
    endtask

    task feed_chain(int q, int buffer);
      feeders++;
      while (!stop_feed) begin
        int a_len = $urandom_range(100, 20);
        int e_len = env.gen.pick_e(OP_DEC_UCI, a_len, 150, 900);
        int reps  = $urandom_range(5, 2);
        for (int rep = 0; rep < reps; rep++)
          env.submit(comb_job(q, buffer, a_len, e_len, rep == 0, rep == reps - 1, -3.0));
      end
      feeders--;
    endtask

    task feed_enc(int q);
      feeders++;
      while (!stop_feed) begin
        env.submit(enc_job(q, OP_ENC_UCI, $urandom_range(200, 20), $urandom_range(900, 250)));
        env.clocks($urandom_range(300, 50));
      end
      feeders--;
    endtask

    virtual task body();
      int unsigned decodes;
      env.axi.set_backpressure(3, 30);
      env.setup_queue(0, 5, dec_ctx(MAX_LIST_LOG2, 1));
      env.setup_queue(1, 5, dec_ctx(1, 0, 1'b1, 1));
      env.setup_queue(2, 4, enc_ctx());
      if (NUM_QUEUES > 3) env.setup_queue(3, 5, dec_ctx(0, 0, 1'b1));
      fork
        feed_decode(0);
        feed_chain(1, 4);
        feed_enc(2);
      join_none
      if (NUM_QUEUES > 3) fork
        feed_chain(3, 12);
      join_none
      for (int step = 0; step < STEPS; step++) begin
        int mask = $urandom_range(env.all_engines(), 0);
        env.engines_offline(mask);
        env.clocks($urandom_range(600, 150));
        if (step % 20 == 19) begin
          env.commit(0, dec_ctx($urandom_range(MAX_LIST_LOG2, 0), $urandom_range(2, 0)));
          env.engines_offline(0);
          env.clocks(600);
        end
      end
      env.engines_offline(0);
      decodes = env.sb.decodes_ok;
      stop_feed = 1;
      wait (feeders == 0);
      tb_info($sformatf("%0d offline changes, %0d decodes completed", STEPS, decodes));
    endtask
  endclass

  // ===========================================================================
  // mrn_abort(q); mrn_engine_offline(1) back to back in traffic
  // ===========================================================================
  class test_abort_offline extends mrn_recfg_test;
    int abort_q = (NUM_QUEUES > 5) ? 5 : NUM_QUEUES - 1;
    int engine  = (NUM_ENGINES > 1) ? 1 : 0;

    virtual task body();
      int unsigned abort_cycle;
      bit          idle;
      env.axi.latency   = 60;
      env.axi.b_latency = 40;
      env.axi.set_backpressure(3, 20);
      env.setup_queue(abort_q, 5, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      env.setup_queue(0, 4, dec_ctx(1, 0));
      env.setup_queue(1, 4, enc_ctx());

      for (int i = 0; i < 24; i++) begin
        mrn_tb_job job = comb_job(abort_q, i % 3, 117, 1024, i < 3, 1'b0, -2.0);
        env.queue_job(job);
      end
      env.doorbell(abort_q);
      for (int i = 0; i < 6; i++) begin
        env.submit(dec_job(0, OP_DEC_UCI, 60, 512, 2.0));
        env.submit(enc_job(1, OP_ENC_DCI, 60, 432));
      end
      env.clocks(3500);

      // the two calls with nothing between them
      abort_queue(abort_q, abort_cycle);
      env.engines_offline(1 << engine);
      tb_info($sformatf("abort at cycle %0d, offline at %0d", abort_cycle, env.apb.last_cycle));
      for (int i = 0; i < 4; i++) env.submit(dec_job(0, OP_DEC_UCI, 60, 512, 2.0));
      if (NUM_ENGINES > 1) wait_queue(abort_q, 20000);
      wait_offline_idle(engine, 10000, idle);
      env.engines_offline(0);
      wait_queue(abort_q, 20000);
      resume_after_abort(abort_q);

      // the buffers keep what the last completed repetitions left
      for (int i = 0; i < 3; i++)
        env.submit(comb_job(abort_q, i, 117, 1024, !env.sb.comb[i].valid, 1'b1, -2.0));
    endtask
  endclass

  // ===========================================================================
  // Abort of a COMB_FIRST job holding its lock, and of one still in the ring
  // ===========================================================================
  class test_abort_comb_first extends mrn_recfg_test;
    localparam int BUFFER = 5;

    // A valid two-repetition sequence on the buffer
    task old_sequence(int q);
      for (int rep = 0; rep < 2; rep++) env.submit(comb_job(q, BUFFER, 117, 1024, rep == 0, 1'b0));
      env.wait_done(40000);
      if (!env.sb.comb[BUFFER].valid) tb_error("old sequence left its buffer invalid");
    endtask

    // A repetition of the old sizes without COMB_FIRST finds the buffer invalid.
    task repetition_after(int q, string what);
      mrn_tb_job job = comb_job(q, BUFFER, 117, 1024, 1'b0, 1'b0);
      if (env.sb.comb[BUFFER].valid) tb_error($sformatf("%s: buffer still valid in the model", what));
      env.submit(job);
      env.wait_done(40000);
      if (job.done_count != 1) tb_error($sformatf("%s: no record", what));
    endtask

    virtual task body();
      int unsigned abort_cycle;
      mrn_tb_job   first;
      mrn_tb_job   blockers[$];
      bit          seen;

      env.setup_queue(0, 5, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));

      // holding its lock, write-back responses held so it cannot retire first
      old_sequence(0);
      env.axi.hold_b[1] = 1;
      first = comb_job(0, BUFFER, 40, 512, 1'b1, 1'b0);
      env.submit(first);
      env.wait_ar(1, first.in_addr & ~32'hF, first.in_addr + 511, 20000, seen);
      if (!seen) tb_error("COMB_FIRST job never read its LLRs");
      env.clocks(20);
      abort_queue(0, abort_cycle);
      first.must_abort = 1;
      env.clocks(200);
      env.axi.hold_b[1] = 0;
      wait_queue(0, 20000);
      expect_status(first, ST_ABORTED, "COMB_FIRST holding its lock");
      if (record_comb_valid(first)) tb_error("aborted COMB_FIRST job reports its buffer valid");
      resume_after_abort(0);
      repetition_after(0, "repetition after the aborted lock holder");

      // still in the ring, behind decodes of other buffers
      old_sequence(0);
      for (int i = 0; i < 10; i++) begin
        mrn_tb_job job = comb_job(0, BUFFER + 1 + i, 117, 1024, 1'b1, 1'b1);
        blockers.push_back(job);
        env.queue_job(job);
      end
      first = comb_job(0, BUFFER, 40, 512, 1'b1, 1'b0);
      env.queue_job(first);
      env.doorbell(0);
      env.clocks(300);
      if (first.fetched) tb_error("COMB_FIRST job fetched before the abort");
      abort_queue(0, abort_cycle);
      wait_queue(0, 20000);
      expect_status(first, ST_ABORTED, "COMB_FIRST in the ring");
      if (record_comb_valid(first)) tb_error("aborted COMB_FIRST job in the ring reports its buffer valid");
      resume_after_abort(0);
      repetition_after(0, "repetition after the aborted COMB_FIRST in the ring");
    endtask
  endclass

  // ===========================================================================
  // Abort while a combining write-back is partly issued
  // ===========================================================================
  class test_abort_comb_wb extends mrn_recfg_test;
    localparam int BUFFER = 7;

    virtual task body();
      int unsigned abort_cycle;
      mrn_tb_job   chain[4];
      bit [31:0]   buffer_lo = COMB_REGION + 2048 * BUFFER;
      bit          seen;

      env.axi.set_backpressure(4, 40);
      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      env.setup_queue(1, 4, enc_ctx());
      for (int rep = 0; rep < 2; rep++) begin
        chain[rep] = comb_job(0, BUFFER, 117, 1024, rep == 0, 1'b0, -3.0);
        env.submit(chain[rep]);
      end
      env.wait_done(40000);

      // abort on the first write-back burst of the third repetition
      env.axi.hold_b[1] = 1;
      chain[2] = comb_job(0, BUFFER, 117, 1024, 1'b0, 1'b0, -3.0);
      env.submit(chain[2]);
      repeat (3) env.submit(enc_job(1, OP_ENC_DCI, 100, 864));
      env.wait_aw(1, buffer_lo, buffer_lo + 2047, 40000, seen);
      if (!seen) tb_error("third repetition wrote no combining write-back");
      abort_queue(0, abort_cycle);
      chain[2].must_abort = 1;
      tb_info($sformatf("abort %0d cycles after the write-back's first AW",
                        abort_cycle - env.sb.aw_cycle[1]));
      env.clocks(300);
      env.axi.hold_b[1] = 0;
      wait_queue(0, 20000);
      expect_status(chain[2], ST_ABORTED, "repetition aborted mid write-back");
      resume_after_abort(0);

      // the next repetition combines with the contents before the aborted one
      chain[3] = comb_job(0, BUFFER, 117, 1024, 1'b0, 1'b1, -3.0);
      env.submit(chain[3]);
      env.wait_done(40000);
      if (chain[3].done_count != 1) tb_error("no record for the repetition after the abort");
    endtask
  endclass

  // ===========================================================================
  // Pause, commit and resume as firmware uses them
  // ===========================================================================
  // The commit's effect on other queues is measured as in commit_isolation: the
  // same seeded traffic runs twice, once without the commit, and other queues'
  // jobs are compared up to the point where the queue's next jobs would run at
  // the new list size.
  class test_pause_commit extends mrn_recfg_test;
    localparam int LIMIT  = 16;
    localparam int PAUSE  = (NUM_ENGINES > 1) ? 4500 : 3000;
    localparam int WINDOW = 8000;

    int        commit_q = (NUM_QUEUES > 5) ? 5 : NUM_QUEUES - 1;
    int        list_hi  = MAX_LIST_LOG2;
    int        list_lo  = MAX_LIST_LOG2 - 1;
    mrn_tb_job plan[$];
    mrn_tb_job late[$];
    int unsigned replay_seed;

    function bit [15:0] ctx_of(int q);
      case (q)
        0:       return enc_ctx(1);
        1:       return dec_ctx(1, 0, 1'b0, 1);
        2:       return enc_ctx(0, 1);
        default: return dec_ctx(list_hi, 1, 1'b1);
      endcase
    endfunction


    // On the large build the paused queue's combining chain is captured
    // only after 3,000 cycles, so the pause comes later there, and the other
    // queues get more jobs to keep two engines busy across the commit.
    function void make_plan();
      int per_queue = (NUM_ENGINES > 1) ? 24 : 14;
      for (int n = 0; n < per_queue; n++) begin
        mrn_tb_job job;
        job = enc_job(0, (n % 3 == 0) ? OP_ENC_BCH : OP_ENC_DCI, (n % 3 == 0) ? 32 :
                      $urandom_range(140, 12), 864);
        plan.push_back(job);
        job = dec_job(1, OP_DEC_UCI, $urandom_range(120, 20), $urandom_range(700, 200), 2.0);
        plan.push_back(job);
        job = enc_job(2, OP_ENC_UCI, $urandom_range(300, 20), $urandom_range(1500, 400));
        plan.push_back(job);
      end

      // combining decodes on the paused queue, a chain of each buffer
      for (int n = 0; n < 4; n++) begin
        mrn_tb_job job = comb_job(commit_q, 17 % NUM_COMB_BUFS + n % 2, 117, 1024, n < 2,
                                  1'b0, -1.0);
        plan.push_back(job);
      end
      foreach (plan[i]) plan[i].in_offset = $urandom_range(15, 0);

      // the same buffers after the commit, ending both chains
      for (int n = 0; n < 4; n++) begin
        mrn_tb_job job = comb_job(commit_q, 17 % NUM_COMB_BUFS + n % 2, 117, 1024, 1'b0,
                                  n >= 2, -1.0);
        job.in_offset = $urandom_range(15, 0);
        late.push_back(job);
      end
    endfunction

    task replay(bit with_commit, output mrn_tb_job jobs[$], output int unsigned start);
      bit [31:0] value;
      reset_dut();
      env.apb.write(REG_COMB_BASE, COMB_REGION);
      env.axi.replay_start(replay_seed);
      start = env.apb_vif.cycle;
      env.data_next = DATA_REGION;
      env.setup_queue(0, 5, ctx_of(0));
      env.setup_queue(1, 5, ctx_of(1));
      env.setup_queue(2, 5, ctx_of(2));
      env.setup_queue(commit_q, 5, ctx_of(commit_q));
      env.poll_on = 1;
      foreach (plan[i]) begin
        mrn_tb_job job = plan[i].clone();
        env.queue_job(job);
        jobs.push_back(job);
      end
      ring_all();

      // pause, commit the smaller list size, resume
      while (env.apb_vif.cycle < start + PAUSE) @(posedge env.apb_vif.clk);
      env.apb.qwrite(commit_q, Q_CMD, CMD_PAUSE);
      if (with_commit) env.commit(commit_q, dec_ctx(list_lo, 1, 1'b1));
      else env.clocks(6);
      env.apb.qwrite(commit_q, Q_CMD, CMD_RESUME);

      // the paused queue's later jobs, after the comparison window
      while (env.apb_vif.cycle < start + PAUSE + WINDOW) @(posedge env.apb_vif.clk);
      foreach (late[i]) begin
        mrn_tb_job job = late[i].clone();
        env.queue_job(job);
        jobs.push_back(job);
      end
      env.doorbell(commit_q);
      env.wait_done(200000);
      env.sb.final_check();
      env.apb.qread(commit_q, Q_GEN, value);
      if (value[15:0] != env.sb.current_gen(commit_q))
        tb_error($sformatf("q%0d GEN %0d, %0d commits written", commit_q, value[15:0],
                           env.sb.current_gen(commit_q)));
    endtask

    virtual task body();
      mrn_tb_job   quiet[$];
      mrn_tb_job   busy[$];
      int unsigned quiet_start;
      int unsigned busy_start;
      int          worst = -1000000;
      int          compared = 0;
      int          after_commit = 0;
      int unsigned diverge = PAUSE + WINDOW;
      int          paused_jobs = 0;
      int          at_low = 0;
      replay_seed = $urandom;
      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);
      make_plan();
      replay(1'b0, quiet, quiet_start);
      replay(1'b1, busy, busy_start);

      // every job of the paused queue ran at the list size of its generation
      foreach (busy[i]) begin
        if (busy[i].q != commit_q || busy[i].done_count != 1) continue;
        paused_jobs++;
        if (busy[i].cap_ctx[2:1] != list_lo) continue;
        at_low++;
        if (busy[i].capture_cycle - busy_start < diverge) diverge = busy[i].capture_cycle - busy_start;
      end
      tb_info($sformatf("q%0d: %0d jobs, %0d of them at L = %0d after the commit", commit_q,
                        paused_jobs, at_low, 1 << list_lo));
      if (at_low < late.size()) tb_error("jobs after the commit did not capture it");

      foreach (quiet[i]) begin
        int delta;
        if (quiet[i].q == commit_q) continue;
        if (quiet[i].done_count != 1 || busy[i].done_count != 1) continue;
        if (quiet[i].done_cycle - quiet_start >= diverge || busy[i].done_cycle - busy_start >= diverge)
          continue;
        delta = int'(busy[i].done_cycle - busy_start) - int'(quiet[i].done_cycle - quiet_start);
        compared++;
        if (quiet[i].done_cycle - quiet_start > PAUSE) after_commit++;
        if (delta > worst) worst = delta;
        if (delta > LIMIT)
          tb_error($sformatf("%s: completes %0d cycles later with the commit", quiet[i].name(),
                             delta));
      end
      tb_info($sformatf("%0d jobs of other queues compared up to cycle %0d, %0d of them after the commit, worst delay %0d cycles",
                        compared, diverge, after_commit, worst));
      if (after_commit < 5) tb_error($sformatf("only %0d jobs compared after the commit", after_commit));
      boundary();
    endtask

    // Pause with a descriptor read of the queue issued, commit of the other list
    // size around that job's capture boundary, resume. The scoreboard decodes
    // at the list size the rule gives, and the generation is checked here.
    task boundary();
      int        offsets[] = '{-1, 0, 1};
      bit        high = 0;
      bit [15:0] gen_before;
      env.poll_on = 0;
      env.axi.set_backpressure(0, 0);
      env.commit(commit_q, dec_ctx(list_hi, 1));
      foreach (offsets[i]) begin
        mrn_tb_job   job = dec_job(commit_q, OP_DEC_UCI, 60, 400, 1.0);
        int          offset = COMMIT_BOUNDARY + offsets[i];
        int unsigned last_beat;
        gen_before = env.sb.current_gen(commit_q);
        commit_at_offset(job, offset, dec_ctx(high ? list_hi : list_lo, high ? 1 : 3), 1'b1, last_beat);
        env.wait_done(40000);
        expect_capture(job, offset, gen_before, -1, -1);
        high = !high;
      end
      env.poll_on = 1;
    endtask
  endclass

  // ===========================================================================
  // Record bursts of an abort
  // ===========================================================================
  // Records of one tag read leave as consecutive beats of one burst. A pair of
  // them may be split only where the burst of the first already holds 16
  // records, where the second opens a 4 KB page of the completion ring, or
  // where a commit of another IRQ_GROUP fell between their captures. Every
  // descriptor read of the queue after the abort is a tag read, and a read of
  // one descriptor gives no pair. Bursts are taken from the AW channel and
  // only the first write of each slot after the abort counts, because a
  // record written again after a failed write is not one of a tag read's.
  task automatic check_abort_bursts(mrn_tb_env env, int q, int unsigned start,
                                    int unsigned last_record);
    int        burst_of[int];
    int        beat_of[int];
    int        size_of[int];
    int        lengths[17];
    int        bursts    = 0;
    int        records   = 0;
    int        reads     = 0;
    int        pairs     = 0;
    int        allowed   = 0;
    int        split     = 0;
    int        size      = 1 << env.sb.ring_log2[q];
    bit        regrouped = 0;
    bit [15:0] group;
    string     histogram = "";

    // bursts of the queue after the abort, by ring slot
    foreach (env.sb.record_aws[i]) begin
      bus_event_t write = env.sb.record_aws[i];
      int         first;
      if (write.q != q || write.cycle <= start || write.cycle > last_record) continue;
      first = (write.addr - env.sb.cq_base[q]) / 16;
      size_of[bursts] = write.beats;
      for (int k = 0; k < write.beats; k++) begin
        int slot = (first + k) % size;
        if (burst_of.exists(slot)) continue;
        burst_of[slot] = bursts;
        beat_of[slot]  = k;
      end
      if (write.beats <= 16) lengths[write.beats]++;
      records += write.beats;
      bursts++;
    end

    // interrupt group changes after the abort
    group = env.sb.commits[q].size() > 0 ? env.sb.commits[q][0].ctx : '0;
    foreach (env.sb.commits[q][i]) begin
      if (env.sb.commits[q][i].cycle > start && env.sb.commits[q][i].cycle <= last_record &&
          env.sb.commits[q][i].ctx[10:9] != group[10:9])
        regrouped = 1;
      group = env.sb.commits[q][i].ctx;
    end

    // neighbours within each tag read
    foreach (env.sb.desc_reads[i]) begin
      bus_event_t read = env.sb.desc_reads[i];
      int         first;
      if (read.q != q || read.cycle <= start || read.cycle > last_record) continue;
      reads++;
      first = (read.addr - env.sb.sq_base[q]) / 32;
      for (int k = 0; k + 1 < read.beats / 2; k++) begin
        int        slot = first + k;
        int        next = first + k + 1;
        bit [31:0] next_addr = env.sb.cq_base[q] + 16 * next;
        pairs++;
        if (!burst_of.exists(slot) || !burst_of.exists(next)) begin
          tb_error($sformatf("q%0d tag read of slot %0d: no record burst holds slot %0d or %0d",
                             q, first, slot, next));
          continue;
        end
        if (burst_of[slot] == burst_of[next] && beat_of[next] == beat_of[slot] + 1) continue;
        if ((size_of[burst_of[slot]] == 16 && beat_of[slot] == 15) || next_addr[11:0] == 0 ||
            regrouped) begin
          allowed++;
          continue;
        end
        if (split < 8)
          tb_error($sformatf("q%0d tag read of %0d descriptors from slot %0d (cycle %0d): record %0d is beat %0d of a burst of %0d, record %0d beat %0d of a burst of %0d",
                             q, read.beats / 2, first, read.cycle, slot, beat_of[slot],
                             size_of[burst_of[slot]], next, beat_of[next],
                             size_of[burst_of[next]]));
        split++;
      end
    end

    for (int n = 1; n <= 16; n++) histogram = {histogram, $sformatf(" %0d:%0d", n, lengths[n])};
    $display("TB: abort record bursts: %0d records in %0d bursts, lengths%s", records, bursts,
             histogram);
    $display("TB: abort tag reads: %0d reads, %0d neighbour pairs, %0d split where allowed, %0d split against the rule",
             reads, pairs, allowed, split);
    if (records == 0) tb_error("no record bursts after the abort");
    if (pairs == 0) tb_error("no tag read of two or more descriptors, so the burst rule was not tested");
    if (split > 0)
      tb_error($sformatf("q%0d: %0d pairs of one tag read's records in different bursts", q, split));
  endtask

  // ===========================================================================
  // Abort settle time with every other queue loaded at higher priority
  // ===========================================================================
  class test_abort_contend extends mrn_recfg_test;
    localparam int OTHER_LOG2 = 4;

    bit stop_abort_feed;
    bit abort_feed_idle;

    function bit [15:0] other_ctx(int q);
      int prio = 3 - (q - 1) % 3;
      if (q % 2 == 1) return enc_ctx(prio);
      return dec_ctx(MAX_LIST_LOG2, 0, 1'b0, prio);
    endfunction

    function mrn_tb_job other_job(int q);
      mrn_tb_job job;
      if (q % 2 == 1) begin
        case ($urandom_range(2, 0))
          0:       job = enc_job(q, OP_ENC_DCI, $urandom_range(140, 12), 432);
          1:       job = enc_job(q, OP_ENC_BCH, 32, 864);
          default: job = enc_job(q, OP_ENC_UCI, $urandom_range(200, 20), $urandom_range(1500, 300));
        endcase
        return job;
      end
      job   = env.gen.random_op(($urandom_range(1, 0) == 0) ? OP_DEC_UCI : OP_DEC_DCI, 1024);
      job.q = q;
      env.make_llrs(job, 3.0);
      return job;
    endfunction

    task feed_other(int q);
      feeders++;
      while (!stop_feed) begin
        if ((env.sq_prod[q] - env.cq_cons[q] + 128) % 128 < env.ring_size(q)) env.submit(other_job(q));
        else env.clocks(10);
      end
      feeders--;
    endtask

    task feed_abort();
      abort_feed_idle = 0;
      while (!stop_abort_feed) begin
        if ((env.sq_prod[0] - env.cq_cons[0] + 128) % 128 < 64) begin
          mrn_tb_job job = dec_job(0, OP_DEC_UCI, 117, 1024, 4.0);
          job.abort_ok = 1;
          env.submit(job);
        end else env.clocks(10);
      end
      abort_feed_idle = 1;
    endtask

    function bit all_running();
      for (int q = 0; q < NUM_QUEUES; q++) if (env.sb.first_record_cycle[q] == 0) return 0;
      return 1;
    endfunction

    virtual task body();
      int unsigned start;
      int          settle;
      int          unfinished = 0;
      int          others_during = 0;
      bit          seen;
      bit [31:0]   value;

      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);
      env.poll_gap = 20;
      env.setup_queue(0, 6, dec_ctx(MAX_LIST_LOG2, 0));
      for (int q = 1; q < NUM_QUEUES; q++) env.setup_queue(q, OTHER_LOG2, other_ctx(q));
      fork
        feed_abort();
      join_none
      for (int q = 1; q < NUM_QUEUES; q++) begin
        automatic int fq = q;
        fork
          feed_other(fq);
        join_none
      end

      // steady state, then the abort just after a descriptor read of queue 0
      while (!all_running() && env.apb_vif.cycle < 80000) env.clocks(50);
      if (!all_running()) tb_error("not every queue completed a job before the abort");
      env.clocks(2000);
      env.wait_ar(0, env.sb.sq_base[0], env.sb.sq_base[0] + 64 * 32 - 1, 20000, seen);
      stop_abort_feed = 1;
      wait (abort_feed_idle);
      if (!seen) tb_error("no descriptor read of queue 0 to start the abort on");
      env.apb.qwrite(0, Q_CMD, CMD_ABORT);
      start = env.apb.last_cycle;
      watch_settle(0, start);
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == 0 && env.sb.all_jobs[i].done_count == 0 &&
            !env.sb.all_jobs[i].no_record) begin
          unfinished++;
          if (!env.sb.all_jobs[i].fetched) env.sb.all_jobs[i].must_abort = 1;
        end
      tb_info($sformatf("abort at cycle %0d: %0d jobs of q0 without a record, %0d queues loaded",
                        start, unfinished, NUM_QUEUES - 1));
      if (unfinished < 60) tb_error($sformatf("only %0d jobs in flight at the abort", unfinished));

      // settle with the other queues still loaded
      wait_settles('{0}, 40000);
      settle = settle_figure(0, 1'b1, "abort under load");
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q != 0 && env.sb.all_jobs[i].done_count > 0 &&
            env.sb.all_jobs[i].done_cycle > start &&
            env.sb.all_jobs[i].done_cycle <= start + settle)
          others_during++;
      tb_info($sformatf("%0d records of other queues completed while the abort settled",
                        others_during));
      if (others_during == 0) tb_error("other queues completed nothing while the abort settled");
      check_abort_bursts(env, 0, start, settles[0].record);

      // The other queues are aborted too, because draining their decodes would take
      // far longer than the test.
      stop_feed = 1;
      wait (feeders == 0);
      for (int q = 1; q < NUM_QUEUES; q++) begin
        int unsigned cycle;
        abort_queue(q, cycle);
      end
      for (int q = 1; q < NUM_QUEUES; q++) wait_queue(q, 40000);
      for (int q = 1; q < NUM_QUEUES; q++) resume_after_abort(q);
      env.apb.qread(0, Q_STATUS, value);
      if (!value[0] || value[2]) tb_error($sformatf("q0 STATUS 0x%04h after the abort", value[15:0]));
      env.apb.qread(0, Q_SQ_CONS, value);
      if (value[6:0] != env.sq_prod[0][6:0]) tb_error("SQ_CONS differs from SQ_PROD after abort");
      env.apb.qwrite(0, Q_CMD, CMD_RESUME);
      repeat (2) env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 4.0));
    endtask
  endclass

  // ===========================================================================
  // Abort of a full ring with the bursts of its tag records checked
  // ===========================================================================
  class test_abort_burst extends test_abort;
    virtual task body();
      int unsigned start;
      int unsigned last_record = 0;
      super.body();
      start = env.sb.abort_cycle[0];
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == 0 && env.sb.all_jobs[i].done_count > 0 &&
            env.sb.all_jobs[i].status_seen == ST_ABORTED && env.sb.all_jobs[i].done_cycle > last_record)
          last_record = env.sb.all_jobs[i].done_cycle;
      check_abort_bursts(env, 0, start, last_record);
    endtask
  endclass

  // ===========================================================================
  // Combining write-back error on a job recalled from an offline engine
  // ===========================================================================
  class test_comb_wb_recall extends mrn_recfg_test;
    localparam int BUFFER = 9;

    task wait_decoding(int e, int unsigned max_cycles);
      bit [31:0]   value;
      int unsigned start = env.apb_vif.cycle;
      do begin
        env.apb.read(REG_ENG_STATUS, value);
        if (!value[e]) env.clocks(8);
      end while (!value[e] && env.apb_vif.cycle < start + max_cycles);
      if (!value[e]) tb_error($sformatf("engine %0d never started decoding", e));
    endtask

    virtual task body();
      mrn_tb_job   rep[3];
      mrn_tb_job   long_job;
      bit          seen;
      bit          idle;
      int          reads;
      int unsigned offline_cycle;

      if (NUM_ENGINES < 2) begin
        tb_error("comb_wb_recall needs two engines");
        return;
      end
      env.axi.latency   = 60;
      env.axi.b_latency = 40;
      env.axi.set_backpressure(2, 20);
      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0));
      env.setup_queue(1, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));

      // the sequence's first repetition
      rep[0] = comb_job(1, BUFFER, 117, 1024, 1'b1, 1'b0, -3.0);
      env.submit(rep[0]);
      env.wait_done(40000);
      if (!env.sb.comb[BUFFER].valid) tb_error("first repetition left its buffer invalid");

      // engine 1 alone, a long decode, then the repetition in its second buffer
      env.engines_offline(1);
      wait_offline_idle(0, 5000, idle);
      long_job = dec_job(0, OP_DEC_UCI, 300, 1024, 3.0);
      env.submit(long_job);
      env.wait_ar(1, long_job.in_addr & ~32'hF, long_job.in_addr + 1023, 20000, seen);
      if (!seen) tb_error("long decode never read its LLRs");
      wait_decoding(1, 20000);
      env.axi.wr_err_count[1] = 1;
      env.axi.wr_err_resp[1]  = RESP_SLVERR;
      rep[1] = comb_job(1, BUFFER, 117, 1024, 1'b0, 1'b0, -3.0);
      rep[1].exp_axi_err = 1;
      env.submit(rep[1]);
      env.wait_ar(1, rep[1].in_addr & ~32'hF, rep[1].in_addr + 1023, 20000, seen);
      if (!seen) tb_error("second repetition never read its LLRs");

      // engine 1 offline after the dispatch, engine 0 back
      env.engines_offline(2);
      offline_cycle = env.apb.last_cycle;
      wait_offline_idle(1, 20000, idle);
      env.wait_done(60000);
      tb_info($sformatf("engine 1 offline at cycle %0d, long decode recorded at %0d by engine %0d",
                        offline_cycle, long_job.done_cycle, env.sb.engine_of(long_job)));
      if (long_job.done_count == 1 && long_job.done_cycle < offline_cycle)
        tb_error("long decode ended before the offline, so the case was not reached");
      if (env.sb.engine_of(long_job) != 1) tb_error("long decode did not stay on engine 1");
      if (env.axi.wr_err_count[1] != 0) tb_error("the write-back got no error response");
      expect_status(rep[1], ST_AXI_ERR, "repetition with a failed write-back");
      reads = llr_reads(rep[1]);
      tb_info($sformatf("failed repetition: LLRs read %0d times, payload by engine %0d", reads,
                        env.sb.engine_of(rep[1])));
      if (reads != 1) tb_error($sformatf("failed repetition read its LLRs %0d times", reads));
      if (env.sb.engine_of(rep[1]) >= 0) tb_error("failed repetition was decoded and wrote a payload");
      if (!env.output_untouched(rep[1])) tb_error("failed repetition wrote its payload buffer");

      // the next repetition combines with what the first one left
      env.engines_offline(0);
      rep[2] = comb_job(1, BUFFER, 117, 1024, 1'b0, 1'b1, -3.0);
      env.submit(rep[2]);
      env.wait_done(40000);
      if (rep[2].done_count != 1) tb_error("no record for the repetition after the failed one");
    endtask
  endclass

  // ===========================================================================
  // Abort of a COMB_FIRST descriptor whose buffer is outside the build
  // ===========================================================================
  // COMB_BUF is six bits wide, so only a build with fewer than 64 buffers can be
  // given an index at or above its count.
  class test_abort_comb_range extends mrn_recfg_test;
    localparam int BUFFER = 4;

    virtual task body();
      int unsigned abort_cycle;
      mrn_tb_job   target;
      mrn_tb_job   after;

      if (NUM_COMB_BUFS > 63 - BUFFER) begin
        tb_error("COMB_BUF cannot name a buffer at or above this build's count");
        return;
      end
      env.setup_queue(0, 5, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));

      // a valid sequence on the aliased buffer
      for (int rep = 0; rep < 2; rep++) env.submit(comb_job(0, BUFFER, 117, 1024, rep == 0, 1'b0));
      env.wait_done(40000);
      if (!env.sb.comb[BUFFER].valid) tb_error("sequence left its buffer invalid");

      // the out-of-range COMB_FIRST behind decodes of other buffers
      for (int i = 0; i < 10; i++)
        env.queue_job(comb_job(0, BUFFER + 1 + i, 117, 1024, 1'b1, 1'b1));
      target = comb_job(0, BUFFER + NUM_COMB_BUFS, 40, 512, 1'b1, 1'b0);
      env.queue_job(target);
      env.doorbell(0);
      env.clocks(300);
      if (target.fetched) tb_error("out-of-range COMB_FIRST fetched before the abort");
      abort_queue(0, abort_cycle);
      wait_queue(0, 30000);
      expect_status(target, ST_ABORTED, "COMB_FIRST with buffer out of range");
      resume_after_abort(0);

      // the aliased buffer still combines
      if (!env.sb.comb[BUFFER].valid) tb_error("buffer invalid in the model after the abort");
      after = comb_job(0, BUFFER, 117, 1024, 1'b0, 1'b0);
      env.submit(after);
      env.wait_done(40000);
      if (after.done_count != 1) tb_error("no record for the repetition on the aliased buffer");
      env.submit(comb_job(0, BUFFER, 117, 1024, 1'b0, 1'b1));
    endtask
  endclass

  // ===========================================================================
  // Engine offline and back online while its running decode goes on
  // ===========================================================================
  class test_offline_reonline extends mrn_recfg_test;
    int engine = NUM_ENGINES - 1;

    // A long decode on the engine and a short one complete in its input buffer
    task pair(output mrn_tb_job long_job, output mrn_tb_job second);
      bit        seen;
      bit [31:0] value;
      long_job = dec_job(0, OP_DEC_UCI, 300, 1024, 3.0);
      second   = dec_job(0, OP_DEC_UCI, 40, 256, 3.0);
      env.queue_job(long_job);
      env.queue_job(second);
      env.doorbell(0);
      env.wait_ar(1, second.in_addr & ~32'hF, second.in_addr + 255, 20000, seen);
      if (!seen) tb_error("second decode never read its LLRs");
      env.clocks(400);
      env.apb.read(REG_ENG_STATUS, value);
      if (long_job.done_count != 0 || !value[engine])
        tb_error($sformatf("engine %0d not decoding the long job before the offline (ENG_STATUS 0x%03h)",
                           engine, value[11:0]));
    endtask

    // While the engine still decodes, the waiting job has not been read again.
    task watch_decode_end(mrn_tb_job second);
      bit [31:0]   value;
      int unsigned start = env.apb_vif.cycle;
      int          polls = 0;
      do begin
        env.apb.read(REG_ENG_STATUS, value);
        if (value[engine]) begin
          polls++;
          if (llr_reads(second) > 1) begin
            tb_error($sformatf("%s: read again at cycle %0d while engine %0d still decodes",
                               second.name(), env.apb.last_cycle, engine));
            return;
          end
          env.clocks(4);
        end
      end while (value[engine] && env.apb_vif.cycle < start + 20000);
      tb_info($sformatf("running decode ended by cycle %0d, %0d polls with it running",
                        env.apb.last_cycle, polls));
      if (polls == 0) tb_error("the running decode ended before the engine went offline");
    endtask

    virtual task body();
      int        rest = env.all_engines() & ~(1 << engine);
      mrn_tb_job long_job;
      mrn_tb_job second;
      bit        idle;
      int        reads;

      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0));
      if (rest != 0) begin
        env.engines_offline(rest);
        wait_offline_idle(other_engine(engine), 5000, idle);
      end

      // back online before the running decode ends
      pair(long_job, second);
      env.engines_offline(rest | (1 << engine));
      env.clocks(60);
      env.engines_offline(rest);
      if (long_job.done_count != 0 || env.sb.engine_of(long_job) >= 0)
        tb_error("long decode ended before the engine was back online");
      env.wait_done(40000);
      reads = llr_reads(second);
      tb_info($sformatf("back online: second decode by engine %0d, LLRs read %0d times",
                        env.sb.engine_of(second), reads));
      if (env.sb.engine_of(second) != engine || reads != 1)
        tb_error($sformatf("%s: recalled although engine %0d was online again when the decode ended",
                           second.name(), engine));

      // still offline when the running decode ends
      pair(long_job, second);
      env.engines_offline(1 << engine);
      watch_decode_end(second);
      wait_offline_idle(engine, 20000, idle);
      if (rest == 0) begin
        env.clocks(500);
        if (second.done_count != 0) tb_error("second decode completed with no engine online");
        env.engines_offline(0);
      end
      env.wait_done(40000);
      reads = llr_reads(second);
      tb_info($sformatf("kept offline: second decode by engine %0d, LLRs read %0d times",
                        env.sb.engine_of(second), reads));
      if (rest != 0 && env.sb.engine_of(second) == engine)
        tb_error($sformatf("%s: decoded by engine %0d, which was offline", second.name(), engine));
      if (reads < 2) tb_error($sformatf("%s: not recalled from the offline engine", second.name()));
      env.engines_offline(0);
      repeat (2) env.submit(dec_job(0, OP_DEC_UCI, 40, 256, 3.0));
    endtask
  endclass

  // ===========================================================================
  // Error on one beat of a grouped tag read
  // ===========================================================================
  class test_abort_tag_err extends mrn_recfg_test;
    localparam int JOBS = 24;

    // The queue is paused first, so the abort's first tag read starts at a known
    // index and holds the errored descriptor second.
    virtual task body();
      env.setup_queue(0, 5, dec_ctx(MAX_LIST_LOG2, 0));
      for (int round = 0; round < 2; round++) begin
        int unsigned abort_cycle;
        int unsigned split = env.sb.split_err_reads;
        mrn_tb_job   jobs[$];
        mrn_tb_job   target;
        bit [31:0]   beat;
        for (int i = 0; i < JOBS; i++) begin
          mrn_tb_job job = dec_job(0, OP_DEC_UCI, 117, 1024, 4.0);
          jobs.push_back(job);
          env.queue_job(job);
        end
        env.doorbell(0);
        env.clocks(600);
        env.apb.qwrite(0, Q_CMD, CMD_PAUSE);
        env.clocks(300);
        foreach (jobs[i]) if (jobs[i].idx == (env.sb.fetch_next[0] + 1) % 128) target = jobs[i];
        if (target == null || target.fetched) begin
          tb_error("no unread descriptor to put the error on");
          return;
        end

        // the tag beat in the first round, the other beat in the second
        beat = env.sb.sq_base[0] + 32 * (target.idx % env.ring_size(0)) + 16 * round;
        env.axi.add_beat_err(beat, beat + 15, RESP_SLVERR);
        abort_queue(0, abort_cycle);
        wait_queue(0, 30000);
        env.axi.beat_err_ranges.delete();
        foreach (jobs[i])
          if (jobs[i].must_abort) expect_status(jobs[i], ST_ABORTED, "job read by the abort");
        foreach (env.sb.desc_reads[i])
          if (env.sb.desc_reads[i].cycle >= abort_cycle && env.sb.desc_reads[i].q == 0)
            tb_info($sformatf("round %0d: tag read of %0d descriptors at cycle %0d", round,
                              env.sb.desc_reads[i].beats / 2, env.sb.desc_reads[i].cycle));
        tb_info($sformatf("round %0d: errored beat at 0x%08h, descriptor index %0d", round, beat,
                          target.idx));
        if (env.sb.split_err_reads == split)
          tb_error("the errored beat was not part of a grouped tag read");
        resume_after_abort(0);
        env.clear_log();
      end
      repeat (2) env.submit(dec_job(0, OP_DEC_UCI, 40, 256, 3.0));
    endtask
  endclass

  // ===========================================================================
  // Cycle counts of encodes that fail before encoding
  // ===========================================================================
  class test_enc_fail_cycles extends mrn_recfg_test;
    localparam int ROUNDS = 10;

    // Each failing job is captured well after the encode ahead of it has started,
    // so a count from that earlier start exceeds its own time to the record.
    task behind_good(mrn_tb_job failing, ref mrn_tb_job jobs[$]);
      mrn_tb_job good = enc_job(0, OP_ENC_UCI, $urandom_range(300, 100), $urandom_range(8192, 4000));
      bit        seen;
      jobs.push_back(good);
      jobs.push_back(failing);
      env.submit(good);
      env.wait_ar(2, good.in_addr & ~32'hF, good.in_addr + 63, 20000, seen);
      if (!seen) tb_error($sformatf("%s: no payload read", good.name()));
      env.clocks(200);
      env.queue_job(failing);
      if (failing.exp_axi_err)
        env.axi.add_err_range(failing.in_addr, failing.in_addr, RESP_SLVERR, 1'b1, 1'b0);
      env.doorbell(0);
    endtask

    virtual task body();
      mrn_tb_job jobs[$];
      int        failed = 0;
      env.axi.latency = 40;
      env.setup_queue(0, 6, enc_ctx());
      for (int n = 0; n < ROUNDS; n++) begin
        mrn_tb_job lost = enc_job(0, OP_ENC_DCI, $urandom_range(140, 12), 864);

        // BAD_DESC from the limits of A or E, and a payload read error
        behind_good((n % 2 == 0) ? enc_job(0, OP_ENC_DCI, 150, 864) : enc_job(0, OP_ENC_UCI, 100, 60),
                    jobs);
        lost.exp_axi_err = 1;
        behind_good(lost, jobs);
      end
      env.wait_done(400000);

      foreach (jobs[i]) begin
        mrn_tb_job job = jobs[i];
        int unsigned span = job.done_cycle - job.capture_cycle;
        if (job.done_count != 1) continue;
        if (job.status_seen != ST_OK) failed++;
        if (job.cycles_seen > span || (job.status_seen != ST_OK && job.cycles_seen == 0))
          tb_error($sformatf("%s: status %0d reports %0d cycles, %0d from capture to record",
                             job.name(), job.status_seen, job.cycles_seen, span));
        else
          tb_info($sformatf("%s: status %0d reports %0d cycles of %0d, captured at %0d, recorded at %0d",
                            job.name(), job.status_seen, job.cycles_seen, span, job.capture_cycle,
                            job.done_cycle));
      end
      if (failed != 2 * ROUNDS) tb_error($sformatf("%0d failed encodes, %0d planned", failed, 2 * ROUNDS));
      env.clear_log();
    endtask
  endclass

  // ===========================================================================
  // VERSION register
  // ===========================================================================
  class test_reg_version extends mrn_test;
    task expect_version(string what);
      bit [31:0] value;
      env.apb.read(REG_VERSION, value);
      if (value != mrn_model_csr_version())
        tb_error($sformatf("VERSION reads 0x%08h %s, expected 0x%08h", value, what,
                           mrn_model_csr_version()));
    endtask

    virtual task body();
      bit err;
      expect_version("after reset");
      env.apb.write_err(REG_VERSION, 32'hFFFF_FFFF, err);
      if (err) tb_error("write to VERSION got PSLVERR");
      expect_version("after a write of all ones");
      env.apb.write_err(REG_VERSION, 32'h0, err);
      expect_version("after a write of zeros");
      reset_dut();
      expect_version("in the first cycle after a second reset");
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_recfg_test_select(string name);
    case (name)
      "eng_offline_dispatch": begin test_eng_offline_dispatch t = new(); return t; end
      "eng_offline_lock":     begin test_eng_offline_lock     t = new(); return t; end
      "eng_offline_all":      begin test_eng_offline_all      t = new(); return t; end
      "eng_offline_toggle":   begin test_eng_offline_toggle   t = new(); return t; end
      "abort_offline":        begin test_abort_offline        t = new(); return t; end
      "abort_comb_first":     begin test_abort_comb_first     t = new(); return t; end
      "abort_comb_wb":        begin test_abort_comb_wb        t = new(); return t; end
      "pause_commit":         begin test_pause_commit         t = new(); return t; end
      "abort_contend":        begin test_abort_contend        t = new(); return t; end
      "abort_burst":          begin test_abort_burst          t = new(); return t; end
      "comb_wb_recall":       begin test_comb_wb_recall       t = new(); return t; end
      "abort_comb_range":     begin test_abort_comb_range     t = new(); return t; end
      "offline_reonline":     begin test_offline_reonline     t = new(); return t; end
      "abort_tag_err":        begin test_abort_tag_err        t = new(); return t; end
      "enc_fail_cycles":      begin test_enc_fail_cycles      t = new(); return t; end
      "reg_version":          begin test_reg_version          t = new(); return t; end
      default: return null;
    endcase
  endfunction

endpackage
