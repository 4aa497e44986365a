// =============================================================================
// mrn_tests_settle_pkg.sv
// Abort settle tests of whole rings
// =============================================================================

package mrn_tests_settle_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;
  import mrn_tests_recfg_pkg::*;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  class mrn_settle_test extends test_abort_contend;
    localparam int FULL_RING  = 64;
    localparam int TAG_SHARES = 4;

    bit ring_stop[16];
    bit ring_busy[16];
    int settle_seen[16];

    // 100-cycle memory with backpressure, as an abort settle is measured
    function void settle_bus();
      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);
      env.poll_gap = 20;
    endfunction

    // Each ring queue gets its own generation, so that a record carrying another
    // queue's generation or the reset value is caught.
    task setup_ring(int q, int prio, bit comb = 1'b0);
      env.setup_queue(q, 6, dec_ctx(MAX_LIST_LOG2, 0, comb, prio));
      repeat (q + 1) env.commit(q, dec_ctx(MAX_LIST_LOG2, 0, comb, prio));
    endtask

    function mrn_tb_job ring_job(int q);
      mrn_tb_job job = dec_job(q, OP_DEC_UCI, 117, 1024, 4.0);
      job.abort_ok = 1;
      return job;
    endfunction

    // Keeps up to depth jobs of long decodes at the build's largest L submitted.
    task feed_ring(int q, int depth = FULL_RING);
      ring_busy[q] = 1;
      while (!ring_stop[q]) begin
        if ((env.sq_prod[q] - env.cq_cons[q] + 128) % 128 < depth) env.submit(ring_job(q));
        else env.clocks(10);
      end
      ring_busy[q] = 0;
    endtask

    task start_ring(int q, int depth = FULL_RING);
      fork
        feed_ring(q, depth);
      join_none
    endtask

    task stop_ring(int q);
      ring_stop[q] = 1;
      wait (!ring_busy[q]);
    endtask

    // -------------------------------------------------------------------------
    // Aborts by consecutive APB writes
    // -------------------------------------------------------------------------
    // The poller is held off and the bus left idle first, because an access of
    // its own between two abort writes would space them apart. The settle
    // watch starts after the last write for the same reason.
    task abort_together(int queues[$]);
      bit          poll_was = env.poll_on;
      int unsigned write_at[$];
      env.poll_on = 0;
      env.apb.bus_lock.get();
      env.apb.bus_lock.put();
      foreach (queues[i]) begin
        int unsigned cycle;
        abort_queue(queues[i], cycle);
        write_at.push_back(cycle);
      end
      env.poll_on = poll_was;
      foreach (queues[i]) watch_settle(queues[i], write_at[i]);
      for (int i = 1; i < queues.size(); i++)
        if (write_at[i] != write_at[i-1] + 2)
          tb_error($sformatf("abort of q%0d at cycle %0d, not back to back with q%0d at %0d",
                             queues[i], write_at[i], queues[i-1], write_at[i-1]));
      foreach (queues[i])
        tb_info($sformatf("abort of q%0d at cycle %0d with %0d jobs without a record", queues[i],
                          write_at[i], pending_of(queues[i])));
    endtask

    // -------------------------------------------------------------------------
    // Settle of each queue
    // -------------------------------------------------------------------------
    // Reports the settle of each queue, checks the bursts of its tag records and
    // returns the worst settle, or -1 if any queue did not end.
    task report_settle(int queues[$], bit limited, string what, output int worst);
      worst = 0;
      foreach (queues[i]) begin
        int q = queues[i];
        settle_seen[q] = settle_figure(q, limited, what);
        if (settle_seen[q] < 0) begin
          worst = -1;
          continue;
        end
        check_abort_bursts(env, q, settles[q].write, settles[q].record);
        if (worst >= 0 && settle_seen[q] > worst) worst = settle_seen[q];
      end
    endtask

    // Descriptor reads are answered in order on their ID, so the n-th read ends
    // with the last beat of its last descriptor in the list of last beats.
    function void report_reads(int unsigned from, int unsigned to);
      int          cursor = 0;
      int          reads  = 0;
      int          most   = 0;
      int unsigned ends[$];
      foreach (env.sb.desc_reads[i]) begin
        bus_event_t  read  = env.sb.desc_reads[i];
        int          count = read.beats / 2;
        int unsigned last;
        if (cursor + count > env.sb.desc_last_beats.size()) break;
        last = env.sb.desc_last_beats[cursor + count - 1].cycle;
        cursor += count;
        if (read.cycle <= from || read.cycle > to) continue;
        reads++;
        while (ends.size() > 0 && ends[0] < read.cycle) void'(ends.pop_front());
        ends.push_back(last);
        ends.sort();
        if (ends.size() > most) most = ends.size();
      end
      tb_info($sformatf("%0d descriptor reads from cycle %0d to %0d, at most %0d in flight", reads,
                        from, to, most));
    endfunction

    function int unsigned first_tag_read(int q);
      foreach (env.sb.desc_reads[i])
        if (env.sb.desc_reads[i].q == q && env.sb.desc_reads[i].cycle > settles[q].write)
          return env.sb.desc_reads[i].cycle;
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Generation of every record written after the abort
    // -------------------------------------------------------------------------
    // No commit follows the setup, so every job of the queue captured its last
    // generation. The ring is not written again before this check, so each slot
    // still holds the record of the job that last used it.
    function void check_generations(int q);
      bit [15:0] expected = env.sb.current_gen(q);
      int        wrong    = 0;
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        bit [31:0] addr;
        bit [31:0] word;
        if (job.q != q || job.done_count == 0 || job.done_cycle <= settles[q].write) continue;
        addr = env.sb.cq_base[q] + 16 * (job.idx % (1 << env.sb.ring_log2[q]));
        word = env.axi.peek32(addr + 4);
        if (word[15:0] != expected) begin
          if (wrong < 4)
            tb_error($sformatf("%s: status %0d generation %0d, expected %0d", job.name(),
                               job.status_seen, word[15:0], expected));
          wrong++;
        end
      end
      if (wrong > 4) tb_error($sformatf("q%0d: %0d records with a wrong generation", q, wrong));
    endfunction

    // A settled queue has read its whole ring, has nothing in flight and is paused.
    task check_stopped(int q);
      bit [31:0] value;
      env.apb.qread(q, Q_STATUS, value);
      if (!value[0] || value[2] || value[15:8] != 0)
        tb_error($sformatf("q%0d STATUS 0x%04h after its abort settled", q, value[15:0]));
      env.apb.qread(q, Q_SQ_CONS, value);
      if (value[6:0] != env.sq_prod[q][6:0])
        tb_error($sformatf("q%0d SQ_CONS %0d differs from SQ_PROD %0d after its abort", q,
                           value[6:0], env.sq_prod[q]));
    endtask

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------
    // Queues still loaded are aborted too, because draining their decodes would
    // take far longer than the test, and every queue is resumed once settled.
    task wind_down();
      int rest[$];
      stop_feed = 1;
      wait (feeders == 0);
      for (int q = 0; q < NUM_QUEUES; q++) if (ring_busy[q]) stop_ring(q);
      for (int q = 0; q < NUM_QUEUES; q++)
        if (env.queue_on[q] && !env.sb.aborting[q] && pending_of(q) > 0) rest.push_back(q);
      foreach (rest[i]) begin
        int unsigned cycle;
        abort_queue(rest[i], cycle);
      end
      for (int q = 0; q < NUM_QUEUES; q++) if (env.queue_on[q]) wait_queue(q, 40000);
      for (int q = 0; q < NUM_QUEUES; q++) if (env.sb.aborting[q]) resume_after_abort(q);
    endtask
  endclass

  // ===========================================================================
  // Abort while another decode queue holds job-table entries
  // ===========================================================================
  // Queue 1 at priority 3 keeps a full ring of long decodes. The other queues
  // run rings of 16 encodes or decodes at priority 1 or 2 until every queue
  // has run. Queue 0 and the other decode queues are then paused, so that
  // their jobs leave the waiting list and the engines and queue 1 fills the
  // decode room alone. Queue 0 at priority 0, with a full ring, is resumed
  // into the room left over and aborted while queue 1 holds its most entries,
  // so nearly all of queue 0's jobs are left to the tag reads. The other
  // decode queues are resumed after the abort, so the abort settles under
  // the traffic of every queue.
  class test_abort_hold extends mrn_settle_test;
    // A queue keeps at most two fetched decodes waiting, and each engine holds
    // one decoding and one in its input buffer. Queue 1 therefore holds 6 on
    // the large build and 4 on the small build with its one engine.
    localparam int HELD = 2 + 2 * NUM_ENGINES;

    // Two waiting decodes per online engine fill the decode room, so queue 0
    // can fetch 2 beside queue 1 on the large build and none on the small.
    localparam int ROOM = (2 * NUM_ENGINES - 2 < 2) ? 2 * NUM_ENGINES - 2 : 2;

    int rivals[$];

    // Only the latest job of each index can be in flight, because a ring holds
    // at most 64 of the 128 indexes, so the count is taken over those alone.
    function int held_of(int q);
      mrn_tb_job latest[int] = env.sb.jobs[q];
      int        count       = 0;
      foreach (latest[idx]) if (latest[idx].fetched && latest[idx].done_count == 0) count++;
      return count;
    endfunction

    // Waits for queue 1 to hold its aim while queue 0 holds exactly count,
    // checked every cycle, so that the abort follows the cycle it is seen in.
    task wait_held(int count, int unsigned max_cycles, output bit reached);
      int unsigned start = env.apb_vif.cycle;
      reached = 0;
      while (!reached && env.apb_vif.cycle < start + max_cycles) begin
        reached = held_of(1) >= HELD && held_of(0) == count;
        if (!reached) @(posedge env.apb_vif.clk);
      end
    endtask

    virtual task body();
      int          worst;
      int          held;
      int          waiting;
      bit          reached;
      int unsigned start;
      bit [15:0]   ctx;

      settle_bus();
      setup_ring(0, 0);
      setup_ring(1, 3);
      for (int q = 2; q < NUM_QUEUES; q++) begin
        ctx = other_ctx(q);
        if (ctx[8:7] == 2'd3) ctx[8:7] = 2'd2;
        env.setup_queue(q, OTHER_LOG2, ctx);
        if (ctx[0]) rivals.push_back(q);
      end
      start_ring(0);
      start_ring(1);
      for (int q = 2; q < NUM_QUEUES; q++) begin
        automatic int fq = q;
        fork
          feed_other(fq);
        join_none
      end

      // Steady state. Age promotion is turned off after every queue has run,
      // because a promoted decode queue would take queue 1's share of the
      // decode room.
      while (!all_running() && env.apb_vif.cycle < 80000) env.clocks(50);
      if (!all_running()) tb_error("not every queue completed a job before the abort");
      env.apb.write(REG_AGE_LIMIT, 32'h0);
      env.clocks(2000);

      // decode room to queue 1 alone
      env.apb.qwrite(0, Q_CMD, CMD_PAUSE);
      foreach (rivals[i]) env.apb.qwrite(rivals[i], Q_CMD, CMD_PAUSE);
      start = env.apb_vif.cycle;
      wait_held(0, 40000, reached);
      if (reached)
        tb_info($sformatf("q1 holds %0d fetched decodes alone %0d cycles after the pauses",
                          held_of(1), env.apb_vif.cycle - start));
      else
        tb_error($sformatf("q1 held %0d and q0 %0d fetched decodes 40000 cycles after the pauses",
                           held_of(1), held_of(0)));

      // queue 0 with a full ring into the room left over, then the abort
      start = env.apb_vif.cycle;
      while (pending_of(0) < FULL_RING && env.apb_vif.cycle < start + 4000) env.clocks(10);
      stop_ring(0);
      env.apb.qwrite(0, Q_CMD, CMD_RESUME);
      wait_held(ROOM, 20000, reached);
      held    = held_of(1);
      waiting = held_of(0);
      abort_together('{0});
      foreach (rivals[i]) env.apb.qwrite(rivals[i], Q_CMD, CMD_RESUME);
      tb_info($sformatf("q1 holds %0d and q0 %0d fetched decodes without a record at the abort",
                        held, waiting));
      if (pending_of(0) < 60) tb_error($sformatf("only %0d jobs of q0 in flight at the abort",
                                                 pending_of(0)));
      if (held < HELD)
        tb_error($sformatf("q1 held %0d fetched decodes at the abort, %0d wanted", held, HELD));
      if (waiting != ROOM)
        tb_error($sformatf("q0 held %0d fetched decodes at the abort, %0d wanted", waiting, ROOM));

      wait_settles('{0}, 40000);
      report_settle('{0}, 1'b1, "abort with entries held", worst);
      check_generations(0);
      wind_down();
    endtask
  endclass

  // ===========================================================================
  // Four full rings aborted by consecutive writes
  // ===========================================================================
  class test_abort_four extends mrn_settle_test;
    virtual task body();
      int queues[$] = '{0, 1, 2, 3};
      int worst;
      bit seen;

      settle_bus();
      foreach (queues[i]) setup_ring(queues[i], 0);
      foreach (queues[i]) start_ring(queues[i]);
      while (env.apb_vif.cycle < 80000) begin
        bit running = 1;
        foreach (queues[i]) if (env.sb.first_record_cycle[queues[i]] == 0) running = 0;
        if (running) break;
        env.clocks(50);
      end
      env.clocks(2000);
      env.wait_ar(0, env.sb.sq_base[0], env.sb.sq_base[3] + 64 * 32 - 1, 20000, seen);
      if (!seen) tb_error("no descriptor read to start the aborts on");
      foreach (queues[i]) stop_ring(queues[i]);
      abort_together(queues);
      foreach (queues[i])
        if (pending_of(queues[i]) < 60)
          tb_error($sformatf("only %0d jobs of q%0d in flight at the abort", pending_of(queues[i]),
                             queues[i]));

      wait_settles(queues, 40000);
      report_settle(queues, 1'b1, "abort of four rings", worst);
      report_reads(settles[queues[0]].write, env.apb_vif.cycle);
      if (worst >= 0) $display("TB: abort of four rings: worst settle %0d cycles (limit %0d)",
                               worst, SETTLE_LIMIT);
      foreach (queues[i]) begin
        check_generations(queues[i]);
        check_stopped(queues[i]);
      end
      wind_down();
    endtask
  endclass

  // ===========================================================================
  // Every queue aborted at once
  // ===========================================================================
  // The aborts are written from the highest queue down, so that a share of the
  // tag buffer given to the lowest waiting queue, rather than to the earliest
  // abort, shows. Beyond the first four aborts each queue waits for a share,
  // and the first tag reads of those queues must follow the order of the
  // writes. The specification's limit covers up to four aborts, so no settle
  // is compared with it here.
  class test_abort_all extends mrn_settle_test;
    function void check_share_order(int queues[$]);
      int unsigned first[$];
      foreach (queues[i]) begin
        int q = queues[i];
        first.push_back(first_tag_read(q));
        $display("TB: abort of every queue: q%0d written %0d of %0d, first tag read at %0d, settle %0d",
                 q, i + 1, queues.size(), int'(first[i] - settles[q].write), settle_seen[q]);
        if (first[i] == 0) tb_error($sformatf("q%0d: no tag read after its abort", q));
      end
      if (queues.size() <= TAG_SHARES) begin
        $display("TB: share order not checked: %0d aborts, no more than the %0d shares",
                 queues.size(), TAG_SHARES);
        return;
      end
      for (int i = TAG_SHARES + 1; i < queues.size(); i++)
        if (first[i] <= first[i-1])
          tb_error($sformatf("q%0d, abort %0d, read its first tag at cycle %0d, not after q%0d, abort %0d, at %0d",
                             queues[i], i + 1, first[i], queues[i-1], i, first[i-1]));
      check_share_holders(queues, first);
    endfunction

    function int unsigned last_tag_read(int q);
      int unsigned last = 0;
      foreach (env.sb.desc_reads[i])
        if (env.sb.desc_reads[i].q == q && env.sb.desc_reads[i].cycle > settles[q].write)
          last = env.sb.desc_reads[i].cycle;
      return last;
    endfunction

    // A queue holds its share at least from its first tag read to its last. When
    // a queue reads its first tag while three others provably hold shares, all
    // four shares are taken, so a queue written before it that has not read yet
    // was left waiting for a later abort. The first-read order above can also
    // fail when two shares are given before either queue reads, because the
    // order of tag reads among holders is free, and this check cannot.
    function void check_share_holders(int queues[$], int unsigned first[$]);
      int unsigned last[$];
      int          proven = 0;
      foreach (queues[i]) last.push_back(last_tag_read(queues[i]));
      foreach (queues[b]) begin
        int holders = 1;
        foreach (queues[p])
          if (p != b && first[p] != 0 && first[p] <= first[b] && last[p] >= first[b]) holders++;
        if (holders < TAG_SHARES) continue;
        for (int a = 0; a < b; a++)
          if (first[a] > first[b]) begin
            tb_error($sformatf("q%0d, abort %0d, read its first tag at cycle %0d with every share held, while q%0d, abort %0d, had not read",
                               queues[b], b + 1, first[b], queues[a], a + 1));
            proven++;
          end
      end
      $display("TB: abort of every queue: %0d shares provably given past an earlier abort",
               proven);
    endfunction

    virtual task body();
      int queues[$];
      int worst;

      settle_bus();
      for (int q = NUM_QUEUES - 1; q >= 0; q--) queues.push_back(q);
      foreach (queues[i]) setup_ring(queues[i], 0);
      foreach (queues[i]) start_ring(queues[i]);
      while (env.apb_vif.cycle < 80000) begin
        bit full = 1;
        foreach (queues[i]) if (pending_of(queues[i]) < FULL_RING) full = 0;
        if (full && env.sb.first_record_cycle[0] != 0) break;
        env.clocks(50);
      end
      env.clocks(2000);
      foreach (queues[i]) stop_ring(queues[i]);
      abort_together(queues);
      foreach (queues[i])
        if (pending_of(queues[i]) < 60)
          tb_error($sformatf("only %0d jobs of q%0d in flight at the abort", pending_of(queues[i]),
                             queues[i]));

      wait_settles(queues, 100000);
      report_settle(queues, 1'b0, "abort of every queue", worst);
      check_share_order(queues);
      report_reads(settles[queues[0]].write, env.apb_vif.cycle);
      if (worst >= 0)
        $display("TB: abort of %0d rings at once: worst settle %0d cycles", NUM_QUEUES, worst);
      foreach (queues[i]) begin
        check_generations(queues[i]);
        check_stopped(queues[i]);
      end
      wind_down();
    endtask
  endclass

  // ===========================================================================
  // Doorbell while the queue is ABORTING
  // ===========================================================================
  // Queue 1 keeps 48 jobs so that a doorbell of 4 or 8 more passes the ring
  // rule and only the abort can refuse it. Queue 2 is aborted with a full ring
  // in the next APB write and must settle within the limit meanwhile.
  class test_abort_doorbell extends mrn_settle_test;
    localparam int DEPTH = 48;

    // One refused doorbell on queue 1 and everything it must leave behind
    task refused_doorbell(int step, string what);
      bit [31:0] value;
      bit [6:0]  written = 7'((env.sq_prod[1] + step) % 128);
      bit        err;
      bit        found = 0;
      int        code;
      int        q;
      int        info;
      bit [31:0] addr;
      int        held;

      env.apb.write_err(QREG_BASE + QREG_STRIDE * 1 + Q_SQ_PROD, 32'(written), err);
      if (err) tb_error($sformatf("%s: doorbell got PSLVERR", what));
      env.apb.qread(1, Q_SQ_PROD, value);
      if (value[6:0] != env.sq_prod[1][6:0])
        tb_error($sformatf("%s: SQ_PROD %0d after the doorbell of %0d, expected %0d", what,
                           value[6:0], written, env.sq_prod[1]));
      env.apb.qread(1, Q_STATUS, value);
      if (!value[4]) tb_error($sformatf("%s: DB_REFUSED clear, STATUS 0x%04h", what, value[15:0]));
      for (int i = 0; i < 8 && !found; i++) begin
        env.pop_log(code, q, info, addr, held);
        if (held == 0) break;
        found = code == LOG_DOORBELL && q == 1 && info == int'(written);
      end
      if (!found) tb_error($sformatf("%s: no DOORBELL log entry of q1 with %0d", what, written));
      env.apb.qwrite(1, Q_CMD, CMD_CLR_DBREF);
    endtask

    virtual task body();
      bit [31:0]   value;
      int          worst;
      bit          seen;
      int unsigned start;

      settle_bus();
      setup_ring(1, 0);
      setup_ring(2, 0);
      start_ring(1, DEPTH);
      start_ring(2);
      while ((env.sb.first_record_cycle[1] == 0 || env.sb.first_record_cycle[2] == 0) &&
             env.apb_vif.cycle < 80000)
        env.clocks(50);
      env.clocks(2000);
      env.wait_ar(0, env.sb.sq_base[1], env.sb.sq_base[1] + 64 * 32 - 1, 20000, seen);
      if (!seen) tb_error("no descriptor read of queue 1 to start the abort on");
      stop_ring(1);
      stop_ring(2);
      env.clear_log();
      abort_together('{1, 2});

      // at once after the abort command
      env.apb.qread(1, Q_STATUS, value);
      if (!value[2]) tb_error($sformatf("q1 STATUS 0x%04h just after its abort", value[15:0]));
      refused_doorbell(4, "doorbell after the abort command");

      // once the tag reads have reached SQ_PROD
      start = env.apb_vif.cycle;
      do begin
        env.apb.qread(1, Q_SQ_CONS, value);
        if (value[6:0] != env.sq_prod[1][6:0]) env.clocks(4);
      end while (value[6:0] != env.sq_prod[1][6:0] && env.apb_vif.cycle < start + 20000);
      env.apb.qread(1, Q_STATUS, value);
      if (value[2]) refused_doorbell(8, "doorbell once the tag reads reached SQ_PROD");
      else tb_info($sformatf("q1 no longer ABORTING when its tag reads reached SQ_PROD (cycle %0d)",
                             env.apb.last_cycle));

      wait_settles('{1, 2}, 40000);
      report_settle('{1}, 1'b0, "abort beside refused doorbells", worst);
      report_settle('{2}, 1'b1, "abort beside refused doorbells", worst);
      check_generations(1);
      check_generations(2);
      check_stopped(1);
      check_stopped(2);
      wind_down();
    endtask
  endclass

  // ===========================================================================
  // Tag record runs of 1 to 16
  // ===========================================================================
  // The write channel is filled first with eight single-record bursts of
  // queue 1 whose write responses are held. Queue 0 then gets two encodes,
  // whose records wait, is paused with n more accepted descriptors and is
  // aborted, so its n tag records are ready before any of them can be
  // written, and the responses are released. The two waiting records take the
  // writer's first bursts, so that a later burst can gather the run. The
  // specification lets the block split the run, so the lengths are reported
  // and not checked, and every record is checked by the scoreboard. The held
  // responses lengthen the settle, so it is reported without a limit.
  class test_abort_lengths extends mrn_settle_test;
    localparam int LEAD = 2;

    virtual task body();
      env.setup_queue(1, 4, enc_ctx());
      for (int count = 1; count <= 16; count++) begin
        int unsigned cycle;
        int          first;

        // a fresh ring, so that no run passes its end
        place_ring(0);
        env.axi.hold_b[0] = 1;
        fill_write_channel(1);
        first = env.sb.record_aws.size();
        repeat (LEAD) begin
          env.submit(enc_job(0, OP_ENC_DCI, 40, 108));
          env.clocks(400);
        end
        env.apb.qwrite(0, Q_CMD, CMD_PAUSE);
        for (int i = 0; i < count; i++) env.queue_job(enc_job(0, OP_ENC_DCI, 40, 108));
        env.doorbell(0);

        abort_queue(0, cycle);
        watch_settle(0, cycle);
        env.clocks(400 + 40 * count);
        env.axi.hold_b[0] = 0;
        wait_settles('{0}, 20000);
        wait_queue(1, 20000);
        tb_info($sformatf("%0d tag records after %0d waiting records left in bursts of%s", count,
                          LEAD, burst_lengths(0, first)));
        void'(settle_figure(0, 1'b0, $sformatf("abort of %0d tag records, responses held", count)));
        env.wait_done(20000);
      end
    endtask
  endclass

  // ===========================================================================
  // Abort of jobs that wait in the engines behind another queue's decodes
  // ===========================================================================
  // Queue 1 at priority 3 gives each engine one decode at N = 1,024 and the
  // build's largest L, and queue 0 at priority 0 with a full ring fills each
  // engine's second input buffer behind it. Queue 0 is aborted once those jobs
  // have their LLRs and time for rate recovery, so the engines hold them
  // behind the decodes of queue 1 when the abort comes. The jobs behind are
  // short, because rate recovery serves one job at a time and a short job is
  // ready earlier in the decode in front of it.
  class test_abort_skip extends mrn_settle_test;
    localparam int RECOVERY = 300;

    // STATUS and then ENG_STATUS once every record of queue 0 is written, which
    // shows whether ABORTING outlasts the records while an engine still decodes
    task report_held_jobs(int unsigned write);
      bit [31:0]   status;
      bit [31:0]   engines;
      int unsigned status_at;
      int unsigned start = env.apb_vif.cycle;

      while (env.sb.has_pending(0) && env.apb_vif.cycle < start + 20000) env.clocks(4);
      env.apb.qread(0, Q_STATUS, status);
      status_at = env.apb.last_cycle;
      env.apb.read(REG_ENG_STATUS, engines);
      $display("TB: abort behind other decodes: STATUS at %0d shows ABORTING %0d, ENG_STATUS at %0d shows engines 0x%0h decoding",
               int'(status_at - write), status[2], int'(env.apb.last_cycle - write),
               int'(engines) & env.all_engines());
    endtask

    virtual task body();
      mrn_tb_job   front[$];
      mrn_tb_job   behind[$];
      bit [31:0]   value;
      bit          seen;
      int          worst;
      int          engines = 0;
      int unsigned start;
      int unsigned write;

      settle_bus();
      setup_ring(0, 0);
      setup_ring(1, 3);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        mrn_tb_job job = dec_job(1, OP_DEC_UCI, 117, 1024, 4.0);
        env.queue_job(job);
        front.push_back(job);
      end
      for (int n = 0; n < FULL_RING; n++) begin
        mrn_tb_job job = ring_job(0);
        if (n < NUM_ENGINES) begin
          job = dec_job(0, OP_DEC_UCI, 40, 256, 4.0);
          job.abort_ok = 1;
          behind.push_back(job);
        end
        env.queue_job(job);
      end
      env.doorbell(1);
      env.doorbell(0);

      // the LLRs of the last job behind, then rate recovery
      start = env.apb_vif.cycle;
      env.wait_ar(1, behind[$].in_addr & ~32'hF, behind[$].in_addr + behind[$].e_len - 1, 20000,
                  seen);
      if (!seen) tb_error("no LLR read of the jobs behind the decodes");
      while (env.axi.rd_q[1].size() > 0 && env.apb_vif.cycle < start + 20000)
        @(posedge env.apb_vif.clk);
      env.clocks(RECOVERY);

      // every engine decodes a job of queue 1, and no job has a record yet
      env.apb.read(REG_ENG_STATUS, value);
      for (int e = 0; e < NUM_ENGINES; e++) engines += value[e];
      if (engines != NUM_ENGINES)
        tb_error($sformatf("ENG_STATUS 0x%03h at the abort, every engine should decode",
                           value[11:0]));
      foreach (front[i])
        if (front[i].done_count != 0) tb_error($sformatf("%s: record before the abort",
                                                         front[i].name()));
      abort_together('{0});
      write = settles[0].write;
      tb_info($sformatf("abort at cycle %0d, %0d cycles after the doorbells", write, write - start));
      report_held_jobs(write);

      wait_settles('{0}, 40000);
      report_settle('{0}, 1'b1, "abort behind other decodes", worst);

      // the decodes in front ran on distinct engines, and the jobs behind them
      // were read once and wrote nothing
      wait_queue(1, 20000);
      begin
        int used = 0;
        foreach (front[i]) begin
          int e = env.sb.engine_of(front[i]);
          $display("TB: abort behind other decodes: %s on engine %0d, record at %0d",
                   front[i].name(), e, int'(front[i].done_cycle - write));
          if (e >= 0) used |= 1 << e;
        end
        if (used != env.all_engines())
          tb_error($sformatf("the decodes in front used engines 0x%0h, not every engine", used));
      end
      foreach (behind[i]) begin
        int reads = llr_reads(behind[i]);
        if (behind[i].status_seen != ST_ABORTED)
          tb_error($sformatf("%s: status %0d behind a decode", behind[i].name(),
                             behind[i].status_seen));
        if (reads != 1)
          tb_error($sformatf("%s: LLRs read %0d times", behind[i].name(), reads));
        if (!env.output_untouched(behind[i]))
          tb_error($sformatf("%s: payload written after its abort", behind[i].name()));
        $display("TB: abort behind other decodes: %s record at %0d", behind[i].name(),
                 int'(behind[i].done_cycle - write));
      end
      check_generations(0);
      check_stopped(0);
      wind_down();
    endtask
  endclass

  // ===========================================================================
  // Abort of a ring that waits behind long decodes of another queue
  // ===========================================================================
  // Queue 0 at priority 3 gives each engine one decode at E = 1,024 and the
  // build's largest L, at A = 700 (about 4,800 cycles) or A = 117. The highest
  // queue at priority 0 gets a full ring 400 to 900 cycles later and is
  // aborted 150 to 500 cycles after its doorbell, so its first jobs wait in
  // construction, rate recovery or an input buffer behind decodes that
  // outlast the settle limit. With refused set the aborted queue combines.
  // Its first jobs, one more than there are engines, are COMB_FIRST jobs that
  // construction refuses under rule 7, and the rest are COMB_FIRST decodes,
  // job k on buffer k mod NB.
  class test_abort_skip_long extends mrn_settle_test;
    localparam int REFUSED_A = 11;
    localparam int REFUSED_E = 8193;

    int        front_a = 700;
    bit        refused;
    int        target  = NUM_QUEUES - 1;
    int        marked[$];
    mrn_tb_job front[$];
    mrn_tb_job ring[$];

    // An access started at the edge of cycle c completes in cycle c + 2.
    task wait_until(int unsigned cycle);
      while (env.apb_vif.cycle + 2 < cycle) @(posedge env.apb_vif.clk);
    endtask

    function mrn_tb_job ring_entry(int k);
      mrn_tb_job job;
      if (!refused) return ring_job(target);
      if (k <= NUM_ENGINES) begin
        if (k % 2 == 0) job = comb_job(target, k % NUM_COMB_BUFS, REFUSED_A, 1024, 1'b1, 1'b0);
        else
          job = comb_job(target, k % NUM_COMB_BUFS, 117, $urandom_range(8292, REFUSED_E), 1'b1,
                         1'b0);
      end else job = comb_job(target, k % NUM_COMB_BUFS, 117, 1024, 1'b1, 1'b0, 4.0);
      job.abort_ok = 1;
      return job;
    endfunction

    // Buffers named by the refused jobs, the first two decodes and the last
    // job are left valid by short sequences without COMB_LAST, so that a clear
    // the abort owes is seen by the repetitions after the resume.
    task mark_buffers();
      marked.delete();
      for (int k = 0; k <= NUM_ENGINES + 2; k++) marked.push_back(k % NUM_COMB_BUFS);
      marked.push_back((FULL_RING - 1) % NUM_COMB_BUFS);
      foreach (marked[i]) env.queue_job(comb_job(target, marked[i], 40, 120, 1'b1, 1'b0));
      env.doorbell(target);
      env.wait_done(40000);
      foreach (marked[i])
        if (!env.sb.comb[marked[i]].valid)
          tb_error($sformatf("buffer %0d not valid after its sequence start", marked[i]));
    endtask

    // Record times of the aborted ring, and those past the limit
    function void report_records(int unsigned write, string what);
      int first   = -1;
      int last    = -1;
      int late    = 0;
      int late_lo = -1;
      int late_hi = -1;
      int status[8];
      foreach (ring[k]) begin
        int at;
        if (ring[k].done_count == 0 || ring[k].done_cycle <= write) continue;
        at = int'(ring[k].done_cycle - write);
        status[ring[k].status_seen]++;
        if (first < 0 || at < first) first = at;
        if (at > last) last = at;
        if (at > SETTLE_LIMIT) begin
          late++;
          if (late_lo < 0) late_lo = k;
          late_hi = k;
        end
      end
      $display("TB: %s: q%0d records from write + %0d to + %0d, ABORTED %0d, BAD_DESC %0d, OK or CRC_FAIL %0d",
               what, target, first, last, status[ST_ABORTED], status[ST_BAD_DESC],
               status[ST_OK] + status[ST_CRC_FAIL]);
      if (late > 0)
        $display("TB: %s: %0d records past %0d cycles, ring jobs %0d to %0d (indexes %0d to %0d)",
                 what, late, SETTLE_LIMIT, late_lo, late_hi, ring[late_lo].idx, ring[late_hi].idx);
      foreach (front[i])
        $display("TB: %s: %s on engine %0d, status %0d, record at write + %0d", what,
                 front[i].name(), env.sb.engine_of(front[i]), front[i].status_seen,
                 int'(front[i].done_cycle) - int'(write));
      if (refused)
        for (int k = 0; k <= NUM_ENGINES; k++)
          $display("TB: %s: refused %s, status %0d, record at write + %0d", what, ring[k].name(),
                   ring[k].status_seen, int'(ring[k].done_cycle) - int'(write));
    endfunction

    // No job of the ring decoded before the abort, so none writes its payload.
    function void check_payloads();
      foreach (ring[k]) begin
        if (ring[k].done_count != 1 || ring[k].status_seen != ST_ABORTED) continue;
        if (!env.output_untouched(ring[k]))
          tb_error($sformatf("%s: payload written after its abort", ring[k].name()));
      end
    endfunction

    // The scoreboard holds each marked buffer cleared by the abort, so every
    // repetition must start from zeros with its own (OP, A, E).
    task repeat_marked();
      mrn_tb_job again[$];
      int        valid = 0;
      foreach (marked[i]) valid += env.sb.comb[marked[i]].valid;
      tb_info($sformatf("%0d of %0d marked buffers valid after the abort in the scoreboard", valid,
                        marked.size()));
      foreach (marked[i]) begin
        again.push_back(comb_job(target, marked[i], 40, 120, 1'b0, 1'b0));
        env.queue_job(again[$]);
      end
      env.doorbell(target);
      wait_queue(target, 40000);
      foreach (again[i])
        tb_info($sformatf("repetition %s: status %0d COMB_VALID %0d", again[i].name(),
                          again[i].status_seen, record_comb_valid(again[i])));
    endtask

    virtual task body();
      int          worst;
      int          lead  = $urandom_range(900, 400);
      int          delay = $urandom_range(500, 150);
      int unsigned front_bell;
      int unsigned bell;
      int unsigned write;
      string       what  = $sformatf("abort behind decodes at A = %0d", front_a);

      if (refused) what = {what, " with refused COMB_FIRST jobs"};
      settle_bus();
      setup_ring(0, 3);
      setup_ring(target, 0, refused);
      if (refused) mark_buffers();

      // one long decode per engine, then the ring of the queue to abort
      for (int e = 0; e < NUM_ENGINES; e++) begin
        front.push_back(dec_job(0, OP_DEC_UCI, front_a, 1024, 4.0));
        env.queue_job(front[$]);
      end
      for (int k = 0; k < FULL_RING; k++) begin
        ring.push_back(ring_entry(k));
        env.queue_job(ring[k]);
      end
      env.doorbell(0);
      front_bell = env.apb.last_cycle;
      wait_until(front_bell + lead);
      env.doorbell(target);
      bell = env.apb.last_cycle;
      wait_until(bell + delay);
      abort_together('{target});
      write = settles[target].write;
      tb_info($sformatf("%s: q%0d doorbell %0d cycles after q0's, abort %0d cycles after it (drawn %0d and %0d)",
                        what, target, bell - front_bell, write - bell, lead, delay));
      foreach (front[i])
        if (front[i].done_count != 0)
          tb_error($sformatf("%s: record before the abort", front[i].name()));

      wait_settles('{target}, 40000);
      report_settle('{target}, 1'b1, what, worst);
      wait_queue(0, 20000);
      report_records(write, what);
      check_payloads();
      check_generations(target);
      check_stopped(target);
      resume_after_abort(target);
      if (refused) repeat_marked();
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_settle_test_select(string name);
    case (name)
      "abort_hold":     begin test_abort_hold     t = new(); return t; end
      "abort_four":     begin test_abort_four     t = new(); return t; end
      "abort_all":      begin test_abort_all      t = new(); return t; end
      "abort_doorbell": begin test_abort_doorbell t = new(); return t; end
      "abort_lengths":  begin test_abort_lengths  t = new(); return t; end
      "abort_skip":     begin test_abort_skip     t = new(); return t; end
      "abort_skip_long": begin test_abort_skip_long t = new(); return t; end
      "abort_skip_refused": begin
        test_abort_skip_long t = new();
        t.refused = 1;
        return t;
      end
      "abort_skip_refused_short": begin
        test_abort_skip_long t = new();
        t.refused = 1;
        t.front_a = 117;
        return t;
      end
      default:          return null;
    endcase
  endfunction

endpackage
