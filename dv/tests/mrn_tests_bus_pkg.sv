// =============================================================================
// mrn_tests_bus_pkg.sv
// Read limit, wide ECC injection and page-split tag reads
// =============================================================================

package mrn_tests_bus_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;
  import mrn_tests_recfg_pkg::*;
  import mrn_tests_settle_pkg::*;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  class mrn_bus_test extends mrn_settle_test;
    int rounds;

    // Every round after the first starts from a reset. The APB bus is held
    // through it, because an access whose setup phase fell into the reset
    // would reach the block with no setup phase of its own.
    task fresh_round();
      rounds++;
      if (rounds == 1) return;
      env.poll_on = 0;
      env.apb.bus_lock.get();
      reset_dut();
      env.apb.bus_lock.put();
      env.poll_on = 1;
    endtask

    function int unsigned last_record(int q, int unsigned after);
      int unsigned last = 0;
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (job.q == q && job.done_count > 0 && job.done_cycle > after && job.done_cycle > last)
          last = job.done_cycle;
      end
      return last;
    endfunction
  endclass

  // ===========================================================================
  // Reads in flight while three aborts meet long LLR reads
  // ===========================================================================
  // Queues 1 to 3 hold full rings of short decodes accepted while every engine
  // is offline. The engines come back, queue 0 gets four decodes at E = 8,192,
  // whose LLR reads fill the read slots, and queues 1 to 3 are aborted by
  // consecutive writes while those reads run, so that merged tag reads meet
  // them. The memory model fails the run on any AR handshake with 16 reads
  // outstanding.
  class test_reads_in_flight extends mrn_bus_test;
    localparam int RING_JOBS = 64;
    localparam int LONG_JOBS = 4;

    int offsets[$] = '{150, 175, 200, 225, 250, 275, 300, 325, 350};
    int peak_seen;

    task round(int offset);
      int          queues[$] = '{1, 2, 3};
      int unsigned doorbell_cycle;
      int          worst;
      int unsigned over_before = env.axi.rd_over;

      fresh_round();
      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(0, 0);
      env.axi.r_gap_pct = 40;
      env.poll_gap      = 20;
      env.axi.rd_outstanding_max = 0;

      // rings accepted with every engine offline
      env.engines_offline(env.all_engines());
      for (int q = 0; q < 4; q++) env.setup_queue(q, 6, dec_ctx(MAX_LIST_LOG2, 0));
      foreach (queues[i]) begin
        for (int n = 0; n < RING_JOBS; n++)
          env.queue_job(dec_job(queues[i], OP_DEC_UCI, 20, 60, 99.0));
        env.doorbell(queues[i]);
      end

      // engines back, long LLR reads on queue 0, then the aborts
      env.engines_offline(0);
      for (int n = 0; n < LONG_JOBS; n++) env.queue_job(dec_job(0, OP_DEC_UCI, 40, 8192, 99.0));
      env.doorbell(0);
      doorbell_cycle = env.apb.last_cycle;
      while (env.apb_vif.cycle < doorbell_cycle + offset) @(posedge env.apb_vif.clk);
      abort_together(queues);

      wait_settles(queues, 40000);
      report_settle(queues, 1'b0, $sformatf("aborts %0d cycles after the doorbell", offset),
                    worst);
      foreach (queues[i]) check_stopped(queues[i]);
      wait_queue(0, 100000);

      if (env.axi.rd_outstanding_max > peak_seen) peak_seen = env.axi.rd_outstanding_max;
      tb_info($sformatf("offset %0d: reads outstanding max %0d, mix at the peak%s, %0d AR handshakes over the limit",
                        offset, env.axi.rd_outstanding_max, env.axi.peak_mix(1'b1),
                        env.axi.rd_over - over_before));
    endtask

    virtual task body();
      foreach (offsets[i]) round(offsets[i]);
      if (peak_seen < env.axi.rd_limit)
        tb_error($sformatf("reads outstanding reached %0d, never the limit of %0d", peak_seen,
                           env.axi.rd_limit));
    endtask
  endclass

  // ===========================================================================
  // ECC_INJECT with more than two bits
  // ===========================================================================
  // The code of the context words is not given beyond SECDED, so a word with
  // three flipped bits may decode as uncorrectable, showing its stored data
  // bits, or be miscorrected at one more bit. A miscorrection never lands on
  // a flipped bit, because it would need two equal columns of the code.
  class test_ecc_inject_wide extends mrn_bus_test;
    localparam int QUEUE = 1;

    task inject(bit [31:0] mask);
      bit [31:0] value;
      env.apb.write(REG_ECC_INJECT, mask);
      env.apb.read(REG_ECC_INJECT, value);
      if (value != (mask & 32'h003F_FFFF))
        tb_error($sformatf("ECC_INJECT reads 0x%08h, written 0x%08h", value, mask));
    endtask

    task commit_read(int q, bit [15:0] ctx, output bit [15:0] active);
      bit [31:0] value;
      bit [31:0] gen_before;
      env.apb.qread(q, Q_GEN, gen_before);
      env.commit(q, ctx);
      env.apb.read(REG_ECC_INJECT, value);
      if (value != 0)
        tb_error($sformatf("ECC_INJECT reads 0x%06h after the commit of 0x%04h", value, ctx));
      env.apb.qread(q, Q_GEN, value);
      if (value[15:0] != gen_before[15:0] + 16'd1 || value[15:0] != env.sb.current_gen(q))
        tb_error($sformatf("q%0d GEN %0d after a commit from %0d", q, value[15:0],
                           gen_before[15:0]));
      env.apb.qread(q, Q_ACTIVE_CTX, value);
      active = value[15:0];
      if (value[31:16] != 0)
        tb_error($sformatf("q%0d ACTIVE_CTX 0x%08h has bits above 15", q, value));
    endtask

    task three_bits(int q, bit [15:0] ctx, bit [21:0] mask);
      bit [15:0] stored = ctx ^ mask[15:0];
      bit [15:0] active;
      bit [15:0] extra;
      bit [31:0] value;

      inject(mask);
      commit_read(q, ctx, active);
      extra = active ^ stored;
      if (extra == 0)
        tb_info($sformatf("commit of 0x%04h with 0x%06h flipped: ACTIVE_CTX 0x%04h, the stored data bits",
                          ctx, mask, active));
      else if ($countones(extra) == 1 && (extra & mask[15:0]) == 0)
        tb_info($sformatf("commit of 0x%04h with 0x%06h flipped: ACTIVE_CTX 0x%04h, miscorrected at bit %0d",
                          ctx, mask, active, $clog2(extra)));
      else
        tb_error($sformatf("commit of 0x%04h with 0x%06h flipped: ACTIVE_CTX 0x%04h, expected 0x%04h or one more data bit outside 0x%04h",
                           ctx, mask, active, stored, mask[15:0]));

      // no capture, so nothing is counted
      env.apb.read(REG_ECC_COUNT, value);
      if (value != 0)
        tb_error($sformatf("ECC_COUNT 0x%08h after a commit without a capture", value));
    endtask

    virtual task body();
      bit [15:0] active;
      bit [31:0] value;

      env.setup_queue(QUEUE, 3, enc_ctx());
      env.apb.write(REG_ECC_COUNT, 0);

      // masks of 3, 22 and 3 bits, read back
      inject(32'h0000_0007);
      inject(32'h003F_FFFF);
      inject(32'h0001_0101);

      // three flipped bits, in data only and across the check bits
      three_bits(QUEUE, 16'h0100, 22'h00_0007);
      three_bits(QUEUE, 16'h0100, 22'h01_0101);

      // a clean commit replaces the word, and the queue runs
      commit_read(QUEUE, enc_ctx(), active);
      if (active != enc_ctx())
        tb_error($sformatf("q%0d ACTIVE_CTX 0x%04h after a clean commit of 0x%04h", QUEUE, active,
                           enc_ctx()));
      repeat (4) env.submit(enc_job(QUEUE, OP_ENC_DCI, $urandom_range(140, 12), 432));
      env.wait_done(100000);
      env.apb.read(REG_ECC_COUNT, value);
      if (value != 0)
        tb_error($sformatf("ECC_COUNT 0x%08h after jobs on a clean word", value));
    endtask
  endclass

  // ===========================================================================
  // Tag reads across a 4 KB page of the submission ring
  // ===========================================================================
  // A full ring of decodes is accepted with every engine offline and aborted,
  // so that every descriptor is read for its tag. The ring starts 1, 3 or 31
  // slots below a page, so a merged tag read meets the page and must be split
  // there. One run commits the queue every two cycles while the tag reads run,
  // so that each record's generation shows its own descriptor's capture.
  class test_tag_read_page extends mrn_bus_test;
    localparam int QUEUE = 1;
    localparam int JOBS  = 64;

    bit          storm_stop;
    bit          storm_busy;
    int unsigned storm_commits;

    task place_ring(int below);
      bit [31:0] sq = SQ_REGION + RING_STRIDE * QUEUE + 32'h1000 - 32 * below;
      env.setup_queue(QUEUE, 6, dec_ctx(MAX_LIST_LOG2, 0));
      env.apb.qwrite(QUEUE, Q_SQ_BASE, sq);
      env.sb.sq_base[QUEUE] = sq;
    endtask

    // Back-to-back APB writes, one commit every two cycles
    task commit_storm();
      storm_busy = 1;
      while (!storm_stop) begin
        env.apb.qwrite(QUEUE, Q_CMD, CMD_COMMIT);
        storm_commits++;
      end
      storm_busy = 0;
    endtask

    function int fetched_of(int q, int unsigned after);
      int count = 0;
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (job.q == q && job.fetched && !job.no_record && job.capture_cycle > after) count++;
      end
      return count;
    endfunction

    // The tag reads of the queue that end at the page or start on it
    function void report_page_reads(int unsigned after, bit [31:0] page);
      string text = "";
      foreach (env.sb.desc_reads[i]) begin
        bus_event_t read = env.sb.desc_reads[i];
        if (read.q != QUEUE || read.cycle <= after) continue;
        if (read.addr + 16 * read.beats == page || read.addr == page)
          text = {text, $sformatf(" 0x%08h/%0d", read.addr, read.beats)};
      end
      tb_info($sformatf("tag reads at the page 0x%08h (address/beats):%s", page, text));
    endfunction

    task round(int below, bit storm);
      int unsigned abort_cycle;
      int unsigned start;
      bit [31:0]   page = SQ_REGION + RING_STRIDE * QUEUE + 32'h1000;
      string       what = $sformatf("ring %0d slots below the page%s", below,
                                    storm ? ", commits every two cycles" : "");

      fresh_round();
      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);
      env.axi.r_gap_pct = -1;

      env.engines_offline(env.all_engines());
      place_ring(below);
      for (int n = 0; n < JOBS; n++) env.queue_job(dec_job(QUEUE, OP_DEC_UCI, 40, 256, 99.0));
      env.doorbell(QUEUE);
      env.clocks(200);
      if (env.sb.fetch_next[QUEUE] != 0)
        tb_error($sformatf("%s: %0d descriptors read with every engine offline", what,
                           env.sb.fetch_next[QUEUE]));

      // abort, with the commits while the tag reads run
      if (storm) env.poll_on = 0;
      env.apb.bus_lock.get();
      env.apb.bus_lock.put();
      abort_queue(QUEUE, abort_cycle);
      storm_stop    = 0;
      storm_commits = 0;
      if (storm)
        fork
          commit_storm();
        join_none
      start = env.apb_vif.cycle;
      while (fetched_of(QUEUE, abort_cycle) < JOBS && env.apb_vif.cycle < start + 8000)
        @(posedge env.apb_vif.clk);
      storm_stop = 1;
      wait (!storm_busy);
      env.poll_on = 1;
      if (storm)
        tb_info($sformatf("%s: %0d commits from cycle %0d to %0d", what, storm_commits,
                          abort_cycle, env.apb_vif.cycle));
      if (fetched_of(QUEUE, abort_cycle) < JOBS)
        tb_error($sformatf("%s: %0d of %0d descriptors read for their tags", what,
                           fetched_of(QUEUE, abort_cycle), JOBS));

      wait_queue(QUEUE, 40000);
      wait_abort_end(QUEUE);
      check_stopped(QUEUE);
      check_abort_bursts(env, QUEUE, abort_cycle, last_record(QUEUE, abort_cycle));
      report_page_reads(abort_cycle, page);
    endtask

    virtual task body();
      round(1, 1'b0);
      round(3, 1'b0);
      round(31, 1'b0);
      round(1, 1'b1);
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_bus_test_select(string name);
    case (name)
      "reads_in_flight": begin test_reads_in_flight t = new(); return t; end
      "ecc_inject_wide": begin test_ecc_inject_wide t = new(); return t; end
      "tag_read_page":   begin test_tag_read_page   t = new(); return t; end
      default:           return null;
    endcase
  endfunction

endpackage
