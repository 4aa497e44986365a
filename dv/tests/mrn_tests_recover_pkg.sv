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
  // Scoreboard front end
  // ===========================================================================
  // Counts descriptor reads and record write attempts of every job, keeps the
  // generation of every record written, and lets the scoreboard follow a tag
  // read position that a failed tag record moved back.
  class mrn_recover_watch extends mrn_tb_listener;
    mrn_tb_sb    sb;
    int          reads[int];
    int unsigned first_read[int];
    int          attempts[int];
    bit [15:0]   gen_seen[int];
    int          rewinds[16];
    int          late_bursts[16];
    bit          stopped[16];

    function new(mrn_tb_sb sb);
      this.sb = sb;
    endfunction

    virtual function void on_apb_write(bit [11:0] addr, bit [31:0] data, bit err,
                                       int unsigned cycle);
      sb.on_apb_write(addr, data, err, cycle);
    endfunction

    virtual function void on_apb_read(bit [11:0] addr, bit [31:0] data, int unsigned cycle);
      sb.on_apb_read(addr, data, cycle);
    endfunction

    virtual function void on_r_last(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                                    int unsigned cycle);
      sb.on_r_last(id, addr, beats, resp, cycle);
    endfunction

    // A read of an aborting queue behind the scoreboard's fetch position, at a
    // descriptor whose record is still owed, is the second pass of the tag reads.
    virtual function void on_ar(int id, bit [31:0] addr, int beats, int unsigned cycle);
      int q = (id == 0) ? sb.queue_of_sq(addr) : -1;
      if (q >= 0) begin
        int size = 1 << sb.ring_log2[q];
        int slot = (addr - sb.sq_base[q]) / 32;
        int span = (sb.fetch_next[q] - sb.cpl_next[q] + 128) % 128;
        if (sb.aborting[q] && slot != sb.fetch_next[q] % size) begin
          for (int d = 0; d < span; d++) begin
            int idx = (sb.cpl_next[q] + d) % 128;
            if (idx % size == slot) begin
              sb.fetch_next[q] = idx;
              rewinds[q]++;
              break;
            end
          end
        end
        for (int k = 0; k < (beats + 1) / 2; k++) begin
          int idx = (sb.fetch_next[q] + k) % 128;
          int tag;
          if (!sb.jobs[q].exists(idx)) continue;
          tag = sb.jobs[q][idx].tag;
          reads[tag] = reads.exists(tag) ? reads[tag] + 1 : 1;
          if (!first_read.exists(tag)) first_read[tag] = cycle;
        end
      end
      sb.on_ar(id, addr, beats, cycle);
    endfunction

    // Bursts that a queue issues after the response of its failed burst come
    // from records behind it, which are written again after the resume, so
    // they are kept as stale bursts until the rewrite starts at the failed one.
    virtual function void on_aw(int id, bit [31:0] addr, int beats, int unsigned cycle);
      int q = (id == 0) ? sb.queue_of_cq(addr) : -1;
      int size;
      int slot;
      int first;
      if (q < 0) begin
        sb.on_aw(id, addr, beats, cycle);
        return;
      end
      size  = 1 << sb.ring_log2[q];
      slot  = (addr - sb.cq_base[q]) / 16;
      first = sb.aw_next[q];
      if (stopped[q] && slot != first % size) begin
        record_burst_t burst;
        for (int d = 0; d < 128; d++) begin
          first = (sb.cpl_next[q] + d) % 128;
          if (first % size == slot) break;
        end
        burst.q     = q;
        burst.first = first;
        burst.beats = beats;
        burst.stale = 1;
        sb.bursts[q].push_back(burst);
        late_bursts[q]++;
      end else begin
        stopped[q] = 0;
        sb.on_aw(id, addr, beats, cycle);
      end
      for (int k = 0; k < beats; k++) begin
        int idx = (first + k) % 128;
        int tag;
        if (!sb.jobs[q].exists(idx)) continue;
        tag = sb.jobs[q][idx].tag;
        attempts[tag] = attempts.exists(tag) ? attempts[tag] + 1 : 1;
      end
    endfunction

    virtual function void on_b(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                               int unsigned cycle);
      int q     = (id == 0) ? sb.queue_of_cq(addr) : -1;
      int first = (q >= 0) ? sb.cpl_next[q] : 0;
      int done;
      if (q >= 0 && resp != RESP_OKAY && sb.bursts[q].size() > 0 && !sb.bursts[q][0].stale)
        stopped[q] = 1;
      sb.on_b(id, addr, beats, resp, cycle);
      if (q < 0) return;
      done = (sb.cpl_next[q] - first + 128) % 128;
      for (int k = 0; k < done; k++) begin
        bit [31:0] word = sb.memory.peek32(addr + 16 * k + 4);
        int        idx  = (first + k) % 128;
        if (sb.jobs[q].exists(idx)) gen_seen[sb.jobs[q][idx].tag] = word[15:0];
      end
    endfunction
  endclass

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  class mrn_recover_test extends mrn_recfg_test;
    localparam int LIMIT = 3000;

    mrn_recover_watch watch;
    bit [127:0]       first_record[bit [31:0]];

    task attach();
      watch = new(env.sb);
      env.apb.listener = watch;
      env.axi.listener = watch;
      fork
        tap_records();
      join_none
    endtask

    // The memory keeps nothing of a write that fails, so the first data of every
    // record address is taken from the W channel, paired with AW in order.
    task tap_records();
      int         aw_id[$];
      bit [31:0]  aw_addr[$];
      bit [127:0] beats[$];
      bit [127:0] bursts[$][$];
      forever begin
        @(posedge env.axi_vif.clk);
        if (env.axi_vif.rst_n !== 1'b1) begin
          aw_id.delete();
          aw_addr.delete();
          beats.delete();
          bursts.delete();
          continue;
        end
        if (env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready === 1'b1) begin
          aw_id.push_back(env.axi_vif.awid);
          aw_addr.push_back(env.axi_vif.awaddr);
        end
        if (env.axi_vif.wvalid === 1'b1 && env.axi_vif.wready === 1'b1) begin
          beats.push_back(env.axi_vif.wdata);
          if (env.axi_vif.wlast === 1'b1) begin
            bursts.push_back(beats);
            beats.delete();
          end
        end
        while (aw_addr.size() > 0 && bursts.size() > 0) begin
          int         id   = aw_id.pop_front();
          bit [31:0]  addr = aw_addr.pop_front();
          bit [127:0] data[$];
          data = bursts.pop_front();
          if (id != 0) continue;
          foreach (data[k])
            if (!first_record.exists(addr + 16 * k)) first_record[addr + 16 * k] = data[k];
        end
      end
    endtask

    function mrn_tb_job decode(int q);
      return dec_job(q, OP_DEC_UCI, 117, 1024, 4.0);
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
      bit [31:0]   value;
      int unsigned start = env.apb_vif.cycle;
      do begin
        env.clocks(20);
        env.apb.qread(q, Q_STATUS, value);
      end while (!value[3] && env.apb_vif.cycle < start + max_cycles);
      if (!value[3]) tb_error($sformatf("q%0d: CPL_STOPPED not set after a failed record write", q));
    endtask

    task wait_paused(int q, int unsigned max_cycles);
      bit [31:0]   value;
      int unsigned start = env.apb_vif.cycle;
      do begin
        env.clocks(20);
        env.apb.qread(q, Q_STATUS, value);
      end while (!value[0] && env.apb_vif.cycle < start + max_cycles);
      if (!value[0]) tb_error($sformatf("q%0d not paused", q));
    endtask

    task move_cq_base(int q);
      bit [31:0] base  = env.sb.cq_base[q] ^ 32'h8000;
      int        bytes = 16 * env.ring_size(q);
      env.axi.allow_write(base, bytes);
      env.axi.fill(base, bytes, 8'h00);
      env.apb.qwrite(q, Q_CQ_BASE, base);
      env.sb.cq_base[q] = base;
    endtask

    // A job whose record write was issued had its record handed off, so the
    // abort leaves its status as it was.
    function void keep_handed_off(int q);
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (job.q != q || job.done_count != 0 || !watch.attempts.exists(job.tag)) continue;
        job.abort_ok   = 0;
        job.must_abort = 0;
      end
    endfunction

    // Settle time from the abort's APB write to the response of the queue's last record
    task check_settle(int q, int unsigned start, string what);
      int unsigned settle = 0;
      wait_queue(q, 40000);
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (job.q == q && job.done_count > 0 && job.done_cycle > start &&
            job.done_cycle - start > settle)
          settle = job.done_cycle - start;
      end
      if (pending_of(q) > 0) begin
        $display("TB: %s settle: above 40000 cycles, %0d records missing (limit %0d)", what,
                 pending_of(q), LIMIT);
        return;
      end
      $display("TB: %s settle: %0d cycles (limit %0d)", what, settle, LIMIT);
      if (settle > LIMIT)
        tb_error($sformatf("q%0d: %s settled in %0d cycles, limit %0d", q, what, settle, LIMIT));
    endtask

    // Every ABORTED record carries the generation its job captured at its last read.
    function void check_aborted_gens(int q);
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (job.q != q || job.done_count != 1 || job.status_seen != ST_ABORTED || !job.fetched ||
            !watch.gen_seen.exists(job.tag))
          continue;
        if (watch.gen_seen[job.tag] != job.cap_gen)
          tb_error($sformatf("%s: ABORTED record with generation %0d, its last read captured %0d",
                             job.name(), watch.gen_seen[job.tag], job.cap_gen));
      end
    endfunction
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
      if (env.sb.jobs[qa][fail_idx].done_count != 0)
        tb_error($sformatf("q%0d index %0d completed with its record write failed", qa, fail_idx));
      if (!watch.attempts.exists(env.sb.jobs[qa][fail_idx].tag) ||
          !watch.first_read.exists(env.sb.jobs[qa][fail_idx].tag) ||
          watch.first_read[env.sb.jobs[qa][fail_idx].tag] <= start_a)
        tb_error($sformatf("q%0d index %0d: its record was not a tag record written before the stop",
                           qa, fail_idx));
      env.expect_log(LOG_CPL_WRITE, "tag record write SLVERR");

      // SQ_CONS back at the first tag job without a completed record
      for (int d = 0; d < 64; d++) begin
        int idx = (env.sb.cpl_next[qa] + d) % 128;
        int tag;
        if (!env.sb.jobs[qa].exists(idx)) break;
        tag = env.sb.jobs[qa][idx].tag;
        if (!watch.first_read.exists(tag) || watch.first_read[tag] <= start_a) continue;
        env.apb.qread(qa, Q_SQ_CONS, value);
        tb_info($sformatf("q%0d stopped: CQ_PROD %0d, SQ_CONS %0d, first tag job owed %0d", qa,
                          env.sb.cpl_next[qa], value[6:0], idx));
        if (value[6:0] != idx[6:0])
          tb_error($sformatf("q%0d SQ_CONS %0d after the failed tag record, expected %0d", qa,
                             value[6:0], idx));
        break;
      end

      // new generation and ring base, then resume
      env.commit(qa, dec_ctx(MAX_LIST_LOG2, 0));
      gen_after = env.sb.current_gen(qa);
      move_cq_base(qa);
      env.axi.err_ranges.delete();
      env.apb.qwrite(qa, Q_CMD, CMD_RESUME);
      wait_queue(qa, 40000);

      // records written twice that came from tag reads were read again
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (job.q != qa || job.done_count != 1 || !watch.first_read.exists(job.tag) ||
            watch.first_read[job.tag] <= start_a || !watch.attempts.exists(job.tag) ||
            watch.attempts[job.tag] < 2)
          continue;
        rewritten++;
        if (watch.reads[job.tag] < 2)
          tb_error($sformatf("%s: tag record rewritten without a second read", job.name()));
        if (watch.gen_seen[job.tag] != gen_after)
          tb_error($sformatf("%s: rewritten tag record has generation %0d, the second read's is %0d",
                             job.name(), watch.gen_seen[job.tag], gen_after));
      end
      tb_info($sformatf("q%0d: %0d tag records rewritten, tag reads moved back %0d times, %0d bursts issued after the failed response",
                        qa, rewritten, watch.rewinds[qa], watch.late_bursts[qa]));
      if (rewritten == 0) tb_error($sformatf("q%0d: no tag record was written twice", qa));
      check_aborted_gens(qa);
      check_aborted_gens(qb);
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
      keep_handed_off(qc);
      tb_info($sformatf("q%0d aborted at cycle %0d with its stream stopped, q%0d at %0d", qc,
                        start_c, qd, start_d));
      check_settle(qd, start_d, "abort behind a stopped queue");
      env.apb.qread(qc, Q_STATUS, value);
      if (!value[2] || !value[3])
        tb_error($sformatf("q%0d STATUS 0x%04h while stopped and aborting", qc, value[15:0]));

      move_cq_base(qc);
      env.axi.err_ranges.delete();
      env.apb.qwrite(qc, Q_CMD, CMD_RESUME);
      wait_queue(qc, 40000);
      check_aborted_gens(qc);
      check_aborted_gens(qd);
      resume_after_abort(qc);
      resume_after_abort(qd);
    endtask

    virtual task body();
      attach();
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
    localparam int A_LEN    = 117;
    localparam int E_LEN    = 1024;

    function mrn_tb_job repetition(bit first, bit last);
      return comb_job(0, BUFFER, A_LEN, E_LEN, first, last, 1.0);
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
        if (!watch.first_read.exists(job.tag) || watch.first_read[job.tag] <= abort_cycle)
          tb_error($sformatf("%s: %s was read before the abort", job.name(), what));
        if (job.done_count == 1 && record_comb_valid(job))
          tb_error($sformatf("%s: %s has COMB_VALID 1", job.name(), what));
      end
    endtask

    // A new sequence without COMB_FIRST starts from zeros, so its first decode is
    // the model's decode of its own LLRs with no combining.
    task restart(string what);
      mrn_tb_job    first  = repetition(1'b0, 1'b0);
      mrn_tb_job    second = repetition(1'b0, 1'b1);
      byte          none[0:1023];
      byte          sums[0:1023];
      byte unsigned payload[0:1023];
      int           metric;
      int           status;
      if (env.sb.comb[BUFFER].valid) tb_error($sformatf("%s: buffer still valid in the model", what));
      env.submit(first);
      env.submit(second);
      env.wait_done(60000);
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
      if (!record_comb_valid(first)) tb_error($sformatf("%s: %s has COMB_VALID 0", first.name(), what));
    endtask

    virtual task body();
      int unsigned abort_cycle;
      mrn_tb_job   chain[$];
      attach();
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
      restart("restart after the paused queue's abort");

      // running queue, the sequence behind decodes of other buffers
      abandoned();
      chain.delete();
      for (int i = 0; i < BLOCKERS; i++)
        env.queue_job(comb_job(0, BUFFER + 1 + i, A_LEN, E_LEN, 1'b1, 1'b1, 3.0));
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
      restart("restart after the running queue's abort");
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

      attach();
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

    function mrn_tb_job repetition(int buffer, bit first, bit last);
      return comb_job(0, buffer, 117, 1024, first, last, 1.0);
    endfunction

    virtual task body();
      int unsigned abort_cycle;
      mrn_tb_job   held;
      bit [31:0]   fail_addr;
      bit [31:0]   new_addr;
      bit [127:0]  failed;
      bit [31:0]   word[4];

      attach();
      env.setup_queue(0, 4, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      env.clear_log();
      env.submit(repetition(BUFFER, 1'b1, 1'b0));
      env.wait_done(40000);

      // the second repetition's record write fails, with jobs behind it
      held = repetition(BUFFER, 1'b0, 1'b0);
      env.queue_job(held);
      fail_addr = env.sb.cq_base[0] + 16 * (held.idx % env.ring_size(0));
      env.axi.add_err_range(fail_addr, fail_addr + 15, RESP_SLVERR, 1'b0, 1'b1);
      env.queue_job(repetition(BUFFER, 1'b0, 1'b0));
      for (int i = 0; i < OTHERS; i++) env.queue_job(repetition(BUFFER + 1 + i, 1'b1, 1'b1));
      env.doorbell(0);
      wait_stopped(0, 40000);
      env.clocks(300);
      if (!first_record.exists(fail_addr)) tb_error("the combining job's record was never written");

      abort_queue(0, abort_cycle);
      keep_handed_off(0);
      env.expect_log(LOG_CPL_WRITE, "record write SLVERR");
      env.clocks(500);
      move_cq_base(0);
      env.axi.err_ranges.delete();
      env.apb.qwrite(0, Q_CMD, CMD_RESUME);
      wait_queue(0, 40000);
      resume_after_abort(0);

      // the rewritten record keeps the first hand-off's fields
      if (held.done_count != 1)
        tb_error($sformatf("%s: %0d records after recovery", held.name(), held.done_count));
      if (held.done_count == 1 && first_record.exists(fail_addr)) begin
        failed   = first_record[fail_addr];
        new_addr = env.sb.cq_base[0] + 16 * (held.idx % env.ring_size(0));
        for (int w = 0; w < 4; w++) word[w] = env.axi.peek32(new_addr + 4 * w);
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
      env.submit(repetition(BUFFER, 1'b0, 1'b1));
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_recover_test_select(string name);
    case (name)
      "abort_tag_slverr": begin test_abort_tag_slverr t = new(); return t; end
      "abort_comb_tag":   begin test_abort_comb_tag   t = new(); return t; end
      "abort_recall":     begin test_abort_recall     t = new(); return t; end
      "abort_cpl_comb":   begin test_abort_cpl_comb   t = new(); return t; end
      default:            return null;
    endcase
  endfunction

endpackage
