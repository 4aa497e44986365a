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

    task resume_after_abort(int q);
      bit [31:0] value;
      for (int poll = 0; poll < 8; poll++) begin
        env.apb.qread(q, Q_STATUS, value);
        if (value[0] && !value[2]) break;
        env.clocks(4);
      end
      if (!value[0] || value[2])
        tb_error($sformatf("q%0d STATUS 0x%04h after its abort settled", q, value[15:0]));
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

    virtual task body();
      int        first = 0;
      int        second = other_engine(0);
      mrn_tb_job long_job;
      mrn_tb_job chain[4];
      mrn_tb_job fill[$];
      bit        seen;
      bit        idle;
      int        reads;

      env.axi.latency   = 100;
      env.axi.b_latency = 40;
      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0));
      env.setup_queue(1, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      env.setup_queue(2, 4, dec_ctx(1, 0));

      // only the first engine online
      if (NUM_ENGINES > 1) begin
        env.engines_offline(1 << second);
        wait_offline_idle(second, 5000, idle);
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
      if (NUM_ENGINES > 1) env.engines_offline(0);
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
      if (NUM_ENGINES == 1) begin
        int unsigned payloads;
        env.clocks(600);
        payloads = env.sb.aw_count[3];
        watch_offline(1, 3400);
        if (env.sb.aw_count[3] != payloads) tb_error("payload written with no engine online");
        env.engines_offline(0);
      end
      env.wait_done(200000);
      reads = llr_reads(chain[0]);
      tb_info($sformatf("first repetition: LLRs read %0d times, decoded by engine %0d", reads,
                        env.sb.engine_of(chain[0])));
      if (reads < 2) tb_error("first repetition was not recalled, so the case was not reached");
      if (NUM_ENGINES > 1 && env.sb.engine_of(chain[0]) != second)
        tb_error($sformatf("recalled repetition decoded by engine %0d", env.sb.engine_of(chain[0])));
      env.engines_offline(0);
      repeat (3) env.submit(comb_job(1, BUFFER, 117, 8192, 1'b1, 1'b1, -6.0));
    endtask
  endclass

  // ===========================================================================
  // Every engine offline: decodes wait, encodes go on
  // ===========================================================================
  class test_eng_offline_all extends mrn_recfg_test;
    virtual task body();
      mrn_tb_job decodes[$];
      mrn_tb_job encodes[$];
      bit        idle;
      int unsigned payloads[2];

      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0));
      env.setup_queue(1, 4, enc_ctx());
      env.setup_queue(2, 4, dec_ctx(1, 0, 1'b1));
      for (int i = 0; i < 6; i++) env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 3.0));
      env.clocks(1500);

      // every engine offline while decodes run
      env.engines_offline(env.all_engines());
      for (int e = 0; e < NUM_ENGINES; e++) wait_offline_idle(e, 10000, idle);

      // The last decode may write its payload after its input buffer is released.
      env.clocks(600);
      for (int e = 0; e < NUM_ENGINES; e++) payloads[e] = env.sb.aw_count[3 + e];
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
      for (int e = 0; e < NUM_ENGINES; e++)
        if (env.sb.aw_count[3 + e] != payloads[e])
          tb_error($sformatf("engine %0d wrote a payload while offline and idle", e));

      // one engine back online takes all the decodes
      env.engines_offline(env.all_engines() & ~1);
      env.wait_done(100000);
      foreach (decodes[i])
        if (env.sb.engine_of(decodes[i]) != 0)
          tb_error($sformatf("%s: decoded by engine %0d, only engine 0 is online",
                             decodes[i].name(), env.sb.engine_of(decodes[i])));
      env.engines_offline(0);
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
    localparam int PAUSE  = 3000;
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


    function void make_plan();
      for (int n = 0; n < 14; n++) begin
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
      default: return null;
    endcase
  endfunction

endpackage
