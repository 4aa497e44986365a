// =============================================================================
// mrn_tests_recover_pkg.sv
// Abort recovery and combining tests
// =============================================================================

package mrn_tests_recover_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;
  import mrn_tests_recfg_pkg::*;

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  class mrn_recover_test extends mrn_recfg_test;
    localparam int        LIMIT       = 3000;
    localparam bit [31:0] PAUSED      = 32'h1;
    localparam bit [31:0] ABORTING    = 32'h4;
    localparam bit [31:0] CPL_STOPPED = 32'h8;

    function mrn_tb_job decode(int q);
      return dec_job(q, OP_DEC_UCI, 117, 1024, 4.0);
    endfunction

    function mrn_tb_job sequence_job(int q, int buffer, bit first, bit last);
      return comb_job(q, buffer, 117, 1024, first, last, 1.0);
    endfunction

    task fill_ring(int q);
      for (int i = 0; i < 64; i++) env.queue_job(decode(q));
      env.doorbell(q);
    endtask

    task wait_running(int q, int unsigned max_cycles);
      int unsigned start = env.apb_vif.cycle;
      while (env.sb.first_record_cycle[q] == 0 && env.apb_vif.cycle < start + max_cycles)
        env.clocks(50);
      if (env.sb.first_record_cycle[q] == 0)
        tb_error($sformatf("q%0d completed nothing in %0d cycles", q, max_cycles));
    endtask

    task wait_stopped(int q, int unsigned max_cycles);
      int unsigned seen;
      poll_status(q, CPL_STOPPED, CPL_STOPPED, max_cycles,
                  "CPL_STOPPED not set after a failed record write", seen);
    endtask

    task wait_paused(int q, int unsigned max_cycles);
      int unsigned seen;
      poll_status(q, PAUSED, PAUSED, max_cycles, "not paused", seen);
    endtask

    task move_cq_base(int q);
      bit [31:0] base  = env.sb.cq_base[q] ^ 32'h8000;
      int        bytes = 16 * env.ring_size(q);
      env.axi.allow_write(base, bytes);
      env.axi.fill(base, bytes, 8'h00);
      env.apb.qwrite(q, Q_CQ_BASE, base);
    endtask

    task recover(int q);
      move_cq_base(q);
      env.axi.err_ranges.delete();
      env.apb.qwrite(q, Q_CMD, CMD_RESUME);
    endtask

    function bit read_for_tag(mrn_tb_job job, int unsigned abort_cycle);
      return env.sb.read_count(job) > 0 && env.sb.first_read_cycle(job) > abort_cycle;
    endfunction

    task expect_sq_cons(int q, int idx, string what);
      bit [31:0] value;
      env.apb.qread(q, Q_SQ_CONS, value);
      if (value[6:0] != idx[6:0])
        tb_error($sformatf("q%0d %s: SQ_CONS %0d, expected %0d", q, what, value[6:0], idx));
    endtask

    // The settle runs to the later of the last record's response and the end of
    // ABORTING. That end is taken from the first STATUS read that shows it,
    // which can be up to 11 cycles late.
    task check_settle(int q, int unsigned start, string what);
      int unsigned settle = 0;
      int unsigned last_record = 0;
      int unsigned abort_end;
      wait_queue(q, 40000);
      if (pending_of(q) > 0) begin
        $display("TB: %s settle: above 40000 cycles, %0d records missing (limit %0d)", what,
                 pending_of(q), LIMIT);
        return;
      end
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (job.q == q && job.done_count > 0 && job.done_cycle > start &&
            job.done_cycle - start > last_record)
          last_record = job.done_cycle - start;
      end
      poll_status(q, ABORTING, 0, 20000, "ABORTING still set after the last record", abort_end);
      if (abort_end == 0) return;
      settle = last_record;
      if (abort_end - start > settle) settle = abort_end - start;
      $display("TB: %s settle: %0d cycles, last record %0d, ABORTING seen clear %0d (limit %0d)",
               what, settle, last_record, abort_end - start, LIMIT);
      if (settle > LIMIT)
        tb_error($sformatf("q%0d: %s settled in %0d cycles, limit %0d", q, what, settle, LIMIT));
    endtask

    // A sequence without COMB_FIRST on a cleared buffer starts from zeros, so its
    // first decode is the model's decode of its own LLRs with no combining.
    task restart_from_zeros(int q, int buffer, string what);
      mrn_tb_job    first  = sequence_job(q, buffer, 1'b0, 1'b0);
      mrn_tb_job    second = sequence_job(q, buffer, 1'b0, 1'b1);
      byte          none[0:1023];
      byte          sums[0:1023];
      byte unsigned payload[0:1023];
      int           metric;
      int           status;
      if (env.sb.comb[buffer].valid)
        tb_error($sformatf("%s: buffer %0d still valid in the scoreboard", what, buffer));
      env.submit(first);
      env.submit(second);
      wait_queue(q, 60000);
      if (first.done_count != 1) return;
      foreach (none[i]) none[i] = 0;
      status = mrn_model_decode(first.op, first.a_len, first.e_len, first.rnti, first.cap_ctx[2:1],
                                PE_PER_PATH, first.cap_ctx[5:3], first.llr, 0, none, sums, metric,
                                payload);
      if (first.status_seen != status || first.metric_seen != metric)
        tb_error($sformatf("%s: %s status %0d metric %0d, alone it decodes to %0d metric %0d",
                           first.name(), what, first.status_seen, first.metric_seen, status, metric));
      for (int i = 0; i < first.out_bytes(); i++)
        if (env.axi.peek(first.out_addr + i) != payload[i]) begin
          tb_error($sformatf("%s: %s payload byte %0d differs from its decode alone", first.name(),
                             what, i));
          break;
        end
      if (!record_comb_valid(first))
        tb_error($sformatf("%s: %s has COMB_VALID 0", first.name(), what));
    endtask
  endclass

  // ===========================================================================
  // SLVERR on tag records while a second queue aborts
  // ===========================================================================
  class test_abort_tag_slverr extends mrn_recover_test;
    localparam int FAIL_AHEAD = 8;
    localparam int FAIL_INDEX = 2;

    // Part one: the failed burst holds tag records of the first queue.
    task tag_records_fail(int qa, int qb);
      int unsigned start_a;
      int unsigned start_b;
      int          fail_idx;
      bit [31:0]   fail_addr;
      bit [31:0]   value;
      bit [15:0]   gen_after;
      mrn_tb_job   failed;
      int          rewritten = 0;

      env.setup_queue(qa, 6, dec_ctx(MAX_LIST_LOG2, 0));
      env.setup_queue(qb, 6, dec_ctx(MAX_LIST_LOG2, 0));
      fill_ring(qa);
      fill_ring(qb);
      wait_running(qa, 60000);
      wait_running(qb, 60000);
      env.clocks(1500);

      fail_idx  = (env.sb.fetch_next[qa] + FAIL_AHEAD) % 128;
      fail_addr = env.sb.cq_base[qa] + 16 * (fail_idx % env.ring_size(qa));
      failed    = env.sb.jobs[qa][fail_idx];
      env.axi.add_err_range(fail_addr, fail_addr + 15, RESP_SLVERR, 1'b0, 1'b1);
      abort_queue(qa, start_a);
      abort_queue(qb, start_b);
      tb_info($sformatf("q%0d aborted at cycle %0d with SLVERR on index %0d, q%0d at %0d", qa,
                        start_a, fail_idx, qb, start_b));
      check_settle(qb, start_b, "abort beside a failed tag record");

      // the first queue's stream stops at the failed burst
      wait_stopped(qa, 20000);
      env.clocks(500);
      env.apb.qread(qa, Q_CQ_PROD, value);
      if (value[6:0] != env.sb.cpl_next[qa][6:0])
        tb_error($sformatf("q%0d CQ_PROD %0d, first owed record %0d", qa, value[6:0],
                           env.sb.cpl_next[qa]));
      if (failed.done_count != 0)
        tb_error($sformatf("q%0d index %0d completed with its record write failed", qa, fail_idx));
      if (env.sb.write_tries(failed) == 0 || !read_for_tag(failed, start_a))
        tb_error($sformatf("q%0d index %0d: its record was not a tag record written before the stop",
                           qa, fail_idx));
      env.expect_log(LOG_CPL_WRITE, "tag record write SLVERR");

      // SQ_CONS back at the first tag job without a completed record
      for (int d = 0; d < 64; d++) begin
        int idx = (env.sb.cpl_next[qa] + d) % 128;
        if (!env.sb.jobs[qa].exists(idx)) break;
        if (!read_for_tag(env.sb.jobs[qa][idx], start_a)) continue;
        tb_info($sformatf("q%0d stopped: CQ_PROD %0d, first tag job owed %0d", qa,
                          env.sb.cpl_next[qa], idx));
        expect_sq_cons(qa, idx, "after the failed tag record");
        break;
      end

      // new generation and ring base, then resume
      env.commit(qa, dec_ctx(MAX_LIST_LOG2, 0));
      gen_after = env.sb.current_gen(qa);
      recover(qa);
      wait_queue(qa, 40000);

      // records written twice that came from tag reads were read again
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        bit [31:0] word1;
        if (job.q != qa || job.done_count != 1 || !read_for_tag(job, start_a) ||
            env.sb.write_tries(job) < 2)
          continue;
        rewritten++;
        word1 = env.sb.record_word(job, 1);
        if (env.sb.read_count(job) < 2)
          tb_error($sformatf("%s: tag record rewritten without a second read", job.name()));
        if (word1[15:0] != gen_after)
          tb_error($sformatf("%s: rewritten tag record has generation %0d, the second read's is %0d",
                             job.name(), word1[15:0], gen_after));
      end
      tb_info($sformatf("q%0d: %0d tag records rewritten, tag reads moved back %0d times, %0d bursts issued after the failed response",
                        qa, rewritten, env.sb.rewinds[qa], env.sb.late_bursts[qa]));
      if (rewritten == 0) tb_error($sformatf("q%0d: no tag record was written twice", qa));
      resume_after_abort(qa);
      resume_after_abort(qb);
    endtask

    // Part two: the first queue's stream is stopped before either abort.
    task abort_behind_stop(int qc, int qd);
      int unsigned start_c;
      int unsigned start_d;
      bit [31:0]   fail_addr;
      bit [31:0]   value;

      env.setup_queue(qc, 6, dec_ctx(MAX_LIST_LOG2, 0));
      env.setup_queue(qd, 6, dec_ctx(MAX_LIST_LOG2, 0));
      fail_addr = env.sb.cq_base[qc] + 16 * FAIL_INDEX;
      env.axi.add_err_range(fail_addr, fail_addr + 15, RESP_SLVERR, 1'b0, 1'b1);
      fill_ring(qc);
      fill_ring(qd);
      wait_stopped(qc, 60000);
      wait_running(qd, 60000);
      env.clocks(1500);

      abort_queue(qc, start_c);
      abort_queue(qd, start_d);
      tb_info($sformatf("q%0d aborted at cycle %0d with its stream stopped, q%0d at %0d", qc,
                        start_c, qd, start_d));
      check_settle(qd, start_d, "abort behind a stopped queue");
      env.apb.qread(qc, Q_STATUS, value);
      if (!value[2] || !value[3])
        tb_error($sformatf("q%0d STATUS 0x%04h while stopped and aborting", qc, value[15:0]));

      recover(qc);
      wait_queue(qc, 40000);
      resume_after_abort(qc);
      resume_after_abort(qd);
    endtask

    virtual task body();
      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);
      env.poll_gap = 20;
      env.clear_log();
      tag_records_fail(0, 1);
      env.clear_log();
      abort_behind_stop(2, 3);
      env.clear_log();
      for (int q = 0; q < 4; q++) repeat (2) env.submit(decode(q));
    endtask
  endclass

  // ===========================================================================
  // COMB_FIRST among the tag reads over a valid buffer
  // ===========================================================================
  class test_abort_comb_tag extends mrn_recover_test;
    localparam int BUFFER   = 9;
    localparam int BLOCKERS = 6;

    function mrn_tb_job repetition(bit first, bit last);
      return sequence_job(0, BUFFER, first, last);
    endfunction

    // Two repetitions without COMB_LAST leave the buffer valid.
    task abandoned();
      for (int rep = 0; rep < 2; rep++) env.submit(repetition(rep == 0, 1'b0));
      env.wait_done(60000);
      if (!env.sb.comb[BUFFER].valid) tb_error("abandoned sequence left its buffer invalid");
    endtask

    task check_tags(mrn_tb_job chain[$], int unsigned abort_cycle, string what);
      foreach (chain[i]) begin
        mrn_tb_job job = chain[i];
        expect_status(job, ST_ABORTED, what);
        if (!read_for_tag(job, abort_cycle))
          tb_error($sformatf("%s: %s was read before the abort", job.name(), what));
        if (job.done_count == 1 && record_comb_valid(job))
          tb_error($sformatf("%s: %s has COMB_VALID 1", job.name(), what));
      end
    endtask

    virtual task body();
      int unsigned abort_cycle;
      mrn_tb_job   chain[$];
      env.setup_queue(0, 5, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));

      // paused queue, every descriptor read by the abort
      abandoned();
      env.apb.qwrite(0, Q_CMD, CMD_PAUSE);
      wait_paused(0, 20000);
      for (int i = 0; i < 3; i++) begin
        chain.push_back(repetition(i == 0, 1'b0));
        env.queue_job(chain[i]);
      end
      env.doorbell(0);
      env.clocks(100);
      abort_queue(0, abort_cycle);
      wait_queue(0, 20000);
      check_tags(chain, abort_cycle, "sequence on a paused queue");
      resume_after_abort(0);
      restart_from_zeros(0, BUFFER, "restart after the paused queue's abort");

      // running queue, the sequence behind decodes of other buffers
      abandoned();
      chain.delete();
      for (int i = 0; i < BLOCKERS; i++)
        env.queue_job(comb_job(0, BUFFER + 1 + i, 117, 1024, 1'b1, 1'b1, 3.0));
      for (int i = 0; i < 3; i++) begin
        chain.push_back(repetition(i == 0, 1'b0));
        env.queue_job(chain[i]);
      end
      env.doorbell(0);
      env.clocks(300);
      abort_queue(0, abort_cycle);
      wait_queue(0, 20000);
      check_tags(chain, abort_cycle, "sequence behind decodes");
      resume_after_abort(0);
      restart_from_zeros(0, BUFFER, "restart after the running queue's abort");
    endtask
  endclass

  // ===========================================================================
  // Abort and recall of one combining job swept across one window
  // ===========================================================================
  // The recall of a job on an offline engine comes when its input buffer is
  // complete, which is not seen at the ports. The decode start of the same job
  // on an online engine, from ENG_STATUS read every second cycle, stands for
  // it, and the abort's APB write is swept from EARLY cycles before to LATE
  // after that point.
  class test_abort_recall extends mrn_recover_test;
    localparam int BUFFER = 3;
    localparam int A_LEN  = 40;
    localparam int E_LEN  = 256;
    localparam int EARLY  = 10;
    localparam int LATE   = 6;

    function mrn_tb_job repetition(bit first, bit last);
      return comb_job(0, BUFFER, A_LEN, E_LEN, first, last, 1.0);
    endfunction

    task llr_read(mrn_tb_job job, output int unsigned cycle);
      bit seen;
      env.wait_ar(1, job.in_addr & ~32'hF, job.in_addr + job.e_len - 1, 5000, seen);
      if (!seen) tb_error($sformatf("%s: no LLR read", job.name()));
      cycle = env.sb.ar_cycle[1];
    endtask

    // With the poller stopped the timed APB writes find the bus free.
    task quiet();
      env.poll_on = 0;
      env.clocks(12);
    endtask

    virtual task body();
      int unsigned llr_cycle;
      int unsigned target;
      int          decode_start = -1;
      bit [31:0]   value;
      mrn_tb_job   job;

      env.axi.set_backpressure(0, 0);
      env.setup_queue(0, 4, dec_ctx(1, 0, 1'b1));
      env.submit(repetition(1'b1, 1'b0));
      env.wait_done(20000);

      // decode start from the first LLR read, engines online
      quiet();
      job = repetition(1'b0, 1'b0);
      env.submit(job);
      llr_read(job, llr_cycle);
      do begin
        env.apb.read(REG_ENG_STATUS, value);
        if ((value & env.all_engines()) != 0) decode_start = env.apb.last_cycle - llr_cycle;
      end while (decode_start < 0 && env.apb_vif.cycle < llr_cycle + 3000);
      env.poll_on = 1;
      env.wait_done(20000);
      tb_info($sformatf("decode seen running %0d cycles after the first LLR read", decode_start));
      if (decode_start < EARLY + 8) begin
        tb_error($sformatf("decode start %0d cycles after the LLR read leaves no window",
                           decode_start));
        return;
      end

      for (int offset = -EARLY; offset <= LATE; offset++) begin
        int reads;
        quiet();
        job = repetition(1'b0, 1'b0);
        env.submit(job);
        llr_read(job, llr_cycle);
        env.engines_offline(env.all_engines());
        target = llr_cycle + decode_start + offset;
        if (env.apb_vif.cycle + 2 > target) begin
          tb_error($sformatf("offset %0d: cycle %0d already past", offset, target));
          continue;
        end
        while (env.apb_vif.cycle != target - 2) @(posedge env.apb_vif.clk);
        env.apb.qwrite(0, Q_CMD, CMD_ABORT);
        job.must_abort = 1;
        if (env.apb.last_cycle != target)
          tb_error($sformatf("abort written at cycle %0d, planned %0d", env.apb.last_cycle, target));

        // engines back online, so a job not marked would be dispatched again
        env.clocks(400);
        env.engines_offline(0);
        env.poll_on = 1;
        wait_queue(0, 20000);
        resume_after_abort(0);
        env.clocks(800);
        reads = llr_reads(job);
        tb_info($sformatf("abort at decode start %0d: status %0d, LLRs read %0d times, engine %0d",
                          offset, job.status_seen, reads, env.sb.engine_of(job)));
        expect_status(job, ST_ABORTED, $sformatf("abort at decode start %0d", offset));
        if (reads != 1)
          tb_error($sformatf("%s: LLRs read %0d times after the abort", job.name(), reads));
        if (env.sb.engine_of(job) >= 0)
          tb_error($sformatf("%s: payload written by engine %0d", job.name(), env.sb.engine_of(job)));
        if (job.done_count == 1 && !record_comb_valid(job))
          tb_error($sformatf("%s: COMB_VALID 0, the buffer must keep its contents", job.name()));
      end

      // the sums of the first repetition, unchanged by the aborted ones
      env.submit(repetition(1'b0, 1'b1));
    endtask
  endclass

  // ===========================================================================
  // Abort of a queue whose failed record burst held a combining job
  // ===========================================================================
  class test_abort_cpl_comb extends mrn_recover_test;
    localparam int BUFFER = 5;
    localparam int OTHERS = 4;

    virtual task body();
      int unsigned abort_cycle;
      mrn_tb_job   held;
      bit [31:0]   fail_addr;
      bit [127:0]  failed;
      bit [31:0]   word[4];

      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      env.clear_log();
      env.submit(sequence_job(0, BUFFER, 1'b1, 1'b0));
      env.wait_done(40000);

      // the second repetition's record write fails, with jobs behind it
      held = sequence_job(0, BUFFER, 1'b0, 1'b0);
      env.queue_job(held);
      fail_addr = env.sb.cq_base[0] + 16 * (held.idx % env.ring_size(0));
      env.axi.add_err_range(fail_addr, fail_addr + 15, RESP_SLVERR, 1'b0, 1'b1);
      env.queue_job(sequence_job(0, BUFFER, 1'b0, 1'b0));
      for (int i = 0; i < OTHERS; i++) env.queue_job(sequence_job(0, BUFFER + 1 + i, 1'b1, 1'b1));
      env.doorbell(0);
      wait_stopped(0, 40000);
      env.clocks(300);
      if (env.sb.write_tries(held) == 0) tb_error("the combining job's record was never written");

      abort_queue(0, abort_cycle);
      env.expect_log(LOG_CPL_WRITE, "record write SLVERR");
      env.clocks(500);
      recover(0);
      wait_queue(0, 40000);
      resume_after_abort(0);

      // the rewritten record keeps the first hand-off's fields
      if (held.done_count != 1)
        tb_error($sformatf("%s: %0d records after recovery", held.name(), held.done_count));
      if (held.done_count == 1 && env.sb.first_write(held, failed)) begin
        for (int w = 0; w < 4; w++) word[w] = env.sb.record_word(held, w);
        tb_info($sformatf("%s: first write 0x%032h, rewritten 0x%08h_%08h_%08h_%08h", held.name(),
                          failed, word[3], word[2], word[1], word[0]));
        if (held.status_seen == ST_ABORTED)
          tb_error($sformatf("%s: rewritten record is ABORTED", held.name()));
        if (word[0][19:16] != failed[19:16])
          tb_error($sformatf("%s: status and COMB_VALID 0x%0h, first hand-off 0x%0h", held.name(),
                             word[0][19:16], failed[19:16]));
        if (word[1] != failed[63:32])
          tb_error($sformatf("%s: metric and generation 0x%08h, first hand-off 0x%08h", held.name(),
                             word[1], failed[63:32]));
        if (word[2] != failed[95:64])
          tb_error($sformatf("%s: cycle count %0d, first hand-off %0d", held.name(), word[2],
                             failed[95:64]));
      end

      // slot and contents-valid follow the kept status
      env.submit(sequence_job(0, BUFFER, 1'b0, 1'b1));
    endtask
  endclass

  // ===========================================================================
  // One contents-valid clear for each aborted COMB_FIRST descriptor
  // ===========================================================================
  class test_abort_comb_reread extends mrn_recover_test;
    localparam int QA        = 2;
    localparam int QB        = 3;
    localparam int QC        = 0;
    localparam int BUFFER    = 5;
    localparam int DROPPED   = 6;
    localparam int X_BUFFER  = 7;
    localparam int W_BUFFER  = 8;

    task wait_fetched(mrn_tb_job job, int unsigned max_cycles);
      int unsigned start = env.apb_vif.cycle;
      while (!job.fetched && env.apb_vif.cycle < start + max_cycles) env.clocks(10);
      if (!job.fetched) tb_error($sformatf("%s: descriptor not read in %0d cycles", job.name(),
                                           max_cycles));
    endtask

    task wait_write(int id, int unsigned count, int unsigned max_cycles, string what);
      int unsigned start = env.apb_vif.cycle;
      while (env.sb.aw_count[id] == count && env.apb_vif.cycle < start + max_cycles) env.clocks(5);
      if (env.sb.aw_count[id] == count) tb_error($sformatf("no %s in %0d cycles", what, max_cycles));
    endtask

    // The COMB_FIRST tag record of one queue clears the buffer at its first
    // hand-off, whose write fails. Another queue then runs a sequence on the
    // buffer, and the record written again after the resume must leave it.
    task cleared_once();
      int unsigned abort_cycle;
      mrn_tb_job   first_tag;
      mrn_tb_job   second_tag;
      mrn_tb_job   later;
      bit [31:0]   fail_addr;
      bit [127:0]  data;

      env.setup_queue(QA, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      env.setup_queue(QB, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      for (int rep = 0; rep < 2; rep++) env.submit(sequence_job(QA, BUFFER, rep == 0, 1'b0));
      wait_queue(QA, 60000);

      // paused queue, its COMB_FIRST descriptor read by the abort
      env.apb.qwrite(QA, Q_CMD, CMD_PAUSE);
      wait_paused(QA, 20000);
      first_tag  = sequence_job(QA, BUFFER, 1'b1, 1'b0);
      second_tag = sequence_job(QA, BUFFER, 1'b0, 1'b0);
      env.queue_job(first_tag);
      env.queue_job(second_tag);
      fail_addr = env.sb.cq_base[QA] + 16 * (first_tag.idx % env.ring_size(QA));
      env.axi.add_err_range(fail_addr, fail_addr + 15, RESP_SLVERR, 1'b0, 1'b1);
      env.doorbell(QA);
      env.clocks(100);
      abort_queue(QA, abort_cycle);
      wait_stopped(QA, 20000);
      env.clocks(300);
      if (!env.sb.first_write(first_tag, data))
        tb_error($sformatf("%s: COMB_FIRST tag record never written", first_tag.name()));
      else if (int'(data[18:16]) != ST_ABORTED || data[19])
        tb_error($sformatf("%s: failed tag record status %0d COMB_VALID %0d", first_tag.name(),
                           data[18:16], data[19]));
      if (first_tag.done_count != 0)
        tb_error($sformatf("%s: completed with its record write failed", first_tag.name()));
      expect_sq_cons(QA, first_tag.idx, "after the failed COMB_FIRST tag record");
      env.expect_log(LOG_CPL_WRITE, "COMB_FIRST tag record SLVERR");

      // a whole sequence of the other queue on the buffer
      for (int rep = 0; rep < 2; rep++) env.submit(sequence_job(QB, BUFFER, rep == 0, 1'b0));
      wait_queue(QB, 60000);
      if (!env.sb.comb[BUFFER].valid)
        tb_error($sformatf("q%0d sequence left buffer %0d invalid", QB, BUFFER));

      // the first queue's records written again after its descriptors are read again
      recover(QA);
      wait_queue(QA, 40000);
      resume_after_abort(QA);
      expect_status(first_tag, ST_ABORTED, "COMB_FIRST tag record written again");
      expect_status(second_tag, ST_ABORTED, "repetition tag record written again");
      if (env.sb.read_count(first_tag) < 2)
        tb_error($sformatf("%s: descriptor read %0d times", first_tag.name(),
                           env.sb.read_count(first_tag)));
      tb_info($sformatf("q%0d: COMB_FIRST descriptor read %0d times, its record written %0d times, buffer %0d valid %0d in the scoreboard",
                        QA, env.sb.read_count(first_tag), env.sb.write_tries(first_tag), BUFFER,
                        env.sb.comb[BUFFER].valid));

      // the next repetition combines with the other queue's sums
      later = sequence_job(QB, BUFFER, 1'b0, 1'b0);
      env.submit(later);
      env.submit(sequence_job(QB, BUFFER, 1'b0, 1'b1));
      wait_queue(QB, 60000);
      if (later.done_count == 1 && !record_comb_valid(later))
        tb_error($sformatf("%s: COMB_VALID 0 after combining with a valid buffer", later.name()));
    endtask

    // A job-table record of the queue fails while its tag entries wait behind a
    // job whose write-back response is held, so the COMB_FIRST entry is dropped
    // before its hand-off. Its first hand-off after the resume must clear.
    task dropped_entry();
      int unsigned abort_cycle;
      int unsigned records;
      int unsigned writebacks;
      mrn_tb_job   x;
      mrn_tb_job   w;
      mrn_tb_job   y;
      mrn_tb_job   z;
      bit [31:0]   fail_addr;
      bit [127:0]  data;

      env.setup_queue(QC, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      for (int rep = 0; rep < 2; rep++) env.submit(sequence_job(QC, DROPPED, rep == 0, 1'b0));
      wait_queue(QC, 60000);
      if (!env.sb.comb[DROPPED].valid) tb_error("abandoned sequence left its buffer invalid");

      // X completes with its record response held, W waits for its write-back
      x = sequence_job(QC, X_BUFFER, 1'b1, 1'b1);
      w = sequence_job(QC, W_BUFFER, 1'b1, 1'b0);
      env.queue_job(x);
      env.queue_job(w);
      fail_addr = env.sb.cq_base[QC] + 16 * (x.idx % env.ring_size(QC));
      env.axi.add_err_range(fail_addr, fail_addr + 15, RESP_SLVERR, 1'b0, 1'b1);
      env.axi.hold_b[0] = 1;
      env.axi.hold_b[1] = 1;
      records    = env.sb.aw_count[0];
      writebacks = env.sb.aw_count[1];
      env.doorbell(QC);
      wait_fetched(x, 20000);
      wait_fetched(w, 20000);
      env.apb.qwrite(QC, Q_CMD, CMD_PAUSE);
      y = sequence_job(QC, DROPPED, 1'b1, 1'b0);
      z = sequence_job(QC, DROPPED, 1'b0, 1'b0);
      env.queue_job(y);
      env.queue_job(z);
      env.doorbell(QC);
      wait_write(1, writebacks, 40000, "write-back of W");
      wait_write(0, records, 40000, "record write of X");

      // Y and Z read for their tags, then X's failed response stops the stream
      abort_queue(QC, abort_cycle);
      wait_fetched(y, 20000);
      wait_fetched(z, 20000);
      env.clocks(200);
      env.axi.hold_b[0] = 0;
      wait_stopped(QC, 20000);
      if (env.sb.write_tries(y) != 0)
        tb_error($sformatf("%s: handed off before the stop, so no entry was dropped", y.name()));
      expect_sq_cons(QC, y.idx, "after the failed job-table record");
      env.axi.hold_b[1] = 0;
      env.expect_log(LOG_CPL_WRITE, "job-table record SLVERR");
      env.clocks(500);

      recover(QC);
      wait_queue(QC, 40000);
      resume_after_abort(QC);
      if (x.status_seen == ST_ABORTED)
        tb_error($sformatf("%s: handed off before the abort, yet ABORTED", x.name()));
      expect_status(w, ST_ABORTED, "job waiting for its write-back");
      expect_status(y, ST_ABORTED, "dropped COMB_FIRST entry");
      expect_status(z, ST_ABORTED, "dropped repetition entry");
      tb_info($sformatf("q%0d: dropped COMB_FIRST entry read %0d times, its record written %0d times, tag reads moved back %0d times",
                        QC, env.sb.read_count(y), env.sb.write_tries(y), env.sb.rewinds[QC]));
      if (env.sb.read_count(y) < 2)
        tb_error($sformatf("%s: dropped entry read %0d times", y.name(), env.sb.read_count(y)));
      if (env.sb.first_write(y, data) && data[19])
        tb_error($sformatf("%s: COMB_FIRST tag record with COMB_VALID 1", y.name()));
      restart_from_zeros(QC, DROPPED, "restart after a dropped COMB_FIRST entry");
    endtask

    virtual task body();
      env.clear_log();
      cleared_once();
      env.clear_log();
      dropped_entry();
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_recover_test_select(string name);
    case (name)
      "abort_tag_slverr":  begin test_abort_tag_slverr  t = new(); return t; end
      "abort_comb_tag":    begin test_abort_comb_tag    t = new(); return t; end
      "abort_recall":      begin test_abort_recall      t = new(); return t; end
      "abort_cpl_comb":    begin test_abort_cpl_comb    t = new(); return t; end
      "abort_comb_reread": begin test_abort_comb_reread t = new(); return t; end
      default:             return null;
    endcase
  endfunction

endpackage
