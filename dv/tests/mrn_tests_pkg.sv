// =============================================================================
// mrn_tests_pkg.sv
// Top-level tests of maroon-scl
// =============================================================================

package mrn_tests_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;

  localparam int MAX_LIST_LOG2 = (MAX_L >= 8) ? 3 : 2;
  localparam int SETTLE_LIMIT  = 3000;

  // One watched abort. ABORTING was still set in cycle set_seen and was clear in
  // cycle clear_seen, and record is the write response of the last record.
  typedef struct {
    int unsigned write;
    int unsigned record;
    int unsigned set_seen;
    int unsigned clear_seen;
    bit          open;
    bit          owed;
    int          cpl_seen;
  } settle_t;

  // ===========================================================================
  // Descriptor reads seen on the bus
  // ===========================================================================
  class mrn_desc_monitor;
    virtual mrn_tb_axi_if vif;
    mrn_tb_sb             sb;
    int                   read_queues[$];

    // last descriptor beat, with its queue
    event                 desc_done;
    int                   desc_q;
    int unsigned          desc_cycle;
    int unsigned          last_beat[16];
    int unsigned          done_count[16];

    function new(mrn_tb_env env);
      vif = env.axi_vif;
      sb  = env.sb;
    endfunction

    // Reads on ID 0 return in order, so the queue of each is taken from its address.
    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          read_queues.delete();
          continue;
        end
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1 && vif.arid == 0)
          read_queues.push_back(sb.queue_of_sq(vif.araddr));
        if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1 && vif.rid == 0 &&
            read_queues.size() > 0) begin
          desc_q     = read_queues.pop_front();
          desc_cycle = vif.cycle;
          if (desc_q >= 0) begin
            last_beat[desc_q] = desc_cycle;
            done_count[desc_q]++;
            ->desc_done;
          end
        end
      end
    endtask
  endclass

  // ===========================================================================
  // Base test
  // ===========================================================================
  class mrn_test;
    mrn_tb_env env;
    string     name;

    function bit [15:0] enc_ctx(int prio = 0, int group = 0);
      return make_ctx(1'b0, 0, 0, 1'b0, prio, group);
    endfunction

    function bit [15:0] dec_ctx(int list_log2 = 0, int shift = 0, bit comb = 0, int prio = 0,
                                int group = 0);
      return make_ctx(1'b1, list_log2, shift, comb, prio, group);
    endfunction

    task reset_dut(int cycles = 10);
      env.poll_on = 0;
      @(posedge env.apb_vif.clk);
      env.apb_vif.rst_n <= 1'b0;
      env.forget_queues();
      env.clocks(cycles);
      env.apb_vif.rst_n <= 1'b1;
      @(posedge env.apb_vif.clk);
    endtask

    task init();
      env.start();
      env.axi.latency   = 20;
      env.axi.b_latency = 10;
      env.axi.set_backpressure(2, 20);
      reset_dut();
      env.apb.write(REG_COMB_BASE, COMB_REGION);
      env.axi.allow_write(COMB_REGION, 2048 * NUM_COMB_BUFS);
      env.poll_on = 1;
    endtask

    virtual task body();
    endtask

    task run();
      init();
      body();
      env.wait_done(400000);
      env.sb.final_check();
    endtask

    function void finish();
      $display("TB: %0d records (OK %0d, CRC_FAIL %0d, ABORTED %0d, BAD_DESC %0d, AXI_ERR %0d)",
               env.sb.records, env.sb.records_by_status[0], env.sb.records_by_status[1],
               env.sb.records_by_status[2], env.sb.records_by_status[3],
               env.sb.records_by_status[4]);
      $display("TB: AXI reads %0d, writes %0d, outstanding max %0d reads %0d writes",
               env.axi.rd_txns, env.axi.wr_txns, env.axi.rd_outstanding_max,
               env.axi.wr_outstanding_max);
      if (tb_errors == 0) $display("TEST %s PASS", name);
      else begin
        $display("TEST %s FAIL (%0d errors)", name, tb_errors);
        $error("test %s failed", name);
      end
    endfunction

    // one decode job with LLRs from the model encoder
    function mrn_tb_job dec_job(int q, int op, int a_len, int e_len, real es_n0_db = 99.0,
                                int magnitude = 20, int zeros = 0);
      mrn_tb_job job = env.gen.make(op, a_len, e_len);
      job.q = q;
      env.make_llrs(job, es_n0_db, magnitude, 2.0, zeros);
      return job;
    endfunction

    function mrn_tb_job enc_job(int q, int op, int a_len, int e_len);
      mrn_tb_job job = env.gen.make(op, a_len, e_len);
      job.q = q;
      return job;
    endfunction

    task ring_all();
      for (int q = 0; q < NUM_QUEUES; q++) if (env.queue_on[q]) env.doorbell(q);
    endtask

    // Polls STATUS of queue q until the bits in mask read as value, and gives
    // the cycle of the read that saw them, or 0 after max_cycles.
    task poll_status(int q, bit [31:0] mask, bit [31:0] value, int unsigned max_cycles,
                     string what, output int unsigned seen_cycle);
      bit [31:0]   status;
      int unsigned start = env.apb_vif.cycle;
      seen_cycle = 0;
      forever begin
        env.apb.qread(q, Q_STATUS, status);
        if ((status & mask) == value) begin
          seen_cycle = env.apb.last_cycle;
          return;
        end
        if (env.apb_vif.cycle >= start + max_cycles) break;
        env.clocks(8);
      end
      tb_error($sformatf("q%0d: %s, STATUS 0x%04h after %0d cycles", q, what, status[15:0],
                         max_cycles));
    endtask

    // -------------------------------------------------------------------------
    // Commits placed around a capture
    // -------------------------------------------------------------------------
    // With desc_lead set, the memory model publishes the planned last R beat t
    // of each descriptor read when it picks the read. A plan is offered once,
    // and the queue is -1 for any.
    int unsigned plans_seen;

    function bit desc_planned(int q, output int queue, output int unsigned last_beat);
      queue     = -1;
      last_beat = 0;
      if (env.axi.desc_plans == plans_seen) return 0;
      plans_seen = env.axi.desc_plans;
      queue      = env.sb.queue_of_sq(env.axi.desc_plan_addr);
      last_beat  = env.axi.desc_plan_last;
      return queue >= 0 && (q < 0 || queue == q);
    endfunction

    // The bus is taken at once and handed to the commit at the edge of cycle
    // t + offset - 2, because an access started at the edge of cycle c completes
    // in cycle c + 2. A plan whose edge has passed once the bus is free gets no
    // commit.
    task commit_aimed(int q, int unsigned last_beat, int offset, output bit placed);
      int start = int'(last_beat) + offset - 2;
      placed = 0;
      env.apb.bus_lock.get();
      if (int'(env.apb_vif.cycle) > start) begin
        env.apb.bus_lock.put();
        return;
      end
      while (int'(env.apb_vif.cycle) < start) @(posedge env.apb_vif.clk);
      env.apb.bus_lock.put();
      env.apb.qwrite(q, Q_CMD, CMD_COMMIT);
      placed = 1;
    endtask

    // The job's descriptor read is held in the memory model, its last R beat is
    // released in a planned cycle t, and a commit of ctx completes in cycle
    // t + offset. With pause set the queue is paused once the read is issued and
    // resumed after the commit. The memory model must run without read gaps.
    task commit_at_offset(mrn_tb_job job, int offset, bit [15:0] ctx, bit pause,
                          output int unsigned last_beat);
      int unsigned release_cycle;
      int unsigned waited = 0;
      env.axi.hold_desc          = 1;
      env.axi.desc_release_cycle = 32'hFFFF_FFFF;
      env.submit(job);
      while ((env.axi.rd_q[0].size() == 0 ||
              env.axi.rd_q[0][0].ready_cycle > env.apb_vif.cycle) && waited < 5000) begin
        env.clocks(1);
        waited++;
      end
      if (pause) env.apb.qwrite(job.q, Q_CMD, CMD_PAUSE);
      env.apb.qwrite(job.q, Q_SHADOW_CTX, ctx);
      @(posedge env.apb_vif.clk);
      release_cycle = env.apb_vif.cycle + 10;
      last_beat     = release_cycle + 1;
      env.axi.desc_release_cycle = release_cycle;

      // an access started at the edge of cycle c completes in cycle c + 2
      while (env.apb_vif.cycle != last_beat + offset - 2) @(posedge env.apb_vif.clk);
      env.apb.qwrite(job.q, Q_CMD, CMD_COMMIT);
      if (int'(env.apb.last_cycle) - int'(last_beat) != offset)
        tb_error($sformatf("commit completed at t + %0d, planned t + %0d",
                           int'(env.apb.last_cycle) - int'(last_beat), offset));
      if (pause) env.apb.qwrite(job.q, Q_CMD, CMD_RESUME);
      while (!job.fetched && env.apb_vif.cycle < last_beat + 100) env.clocks(1);
      env.axi.hold_desc = 0;
      if (job.capture_cycle != last_beat)
        tb_error($sformatf("%s: descriptor last beat at %0d, planned %0d", job.name(),
                           job.capture_cycle, last_beat));
    endtask

    // Record fields against the rule of the specification, apart from the scoreboard.
    // A status below 0 is left to the scoreboard.
    task expect_capture(mrn_tb_job job, int offset, bit [15:0] gen_before, int status_new,
                        int status_old);
      bit        taken = (offset <= COMMIT_BOUNDARY);
      bit [15:0] gen   = gen_before + 16'(taken);
      int        status = taken ? status_new : status_old;
      bit [31:0] word0;
      bit [31:0] word1;
      bit [31:0] addr = env.sb.cq_base[job.q] + 16 * (job.idx % env.ring_size(job.q));
      if (job.done_count != 1) begin
        tb_error($sformatf("%s: %0d records for the commit at t + %0d", job.name(),
                           job.done_count, offset));
        return;
      end
      word0 = env.axi.peek32(addr);
      word1 = env.axi.peek32(addr + 4);
      tb_info($sformatf("commit %0d cycles from the last beat: generation %0d, status %0d (expected %0d, %0d)",
                        offset, word1[15:0], word0[18:16], gen, status));
      if (status < 0) status = word0[18:16];
      if (word1[15:0] != gen || word0[18:16] != status)
        tb_error($sformatf("%s: commit at t + %0d gave generation %0d status %0d, expected %0d and %0d",
                           job.name(), offset, word1[15:0], word0[18:16], gen, status));
    endtask

    // -------------------------------------------------------------------------
    // Abort settle
    // -------------------------------------------------------------------------
    // The settle of an abort ends at the later of the write response of the
    // queue's last record and the end of ABORTING. STATUS is read every
    // SETTLE_GAP cycles while records are owed, which catches an early clear,
    // and back to back once they are complete, so that the clear is bracketed
    // by two reads two cycles apart when nothing else holds the bus.
    localparam int SETTLE_GAP = 32;

    settle_t settles[16];
    bit      settle_polling;

    task watch_settle(int q, int unsigned write_cycle);
      settles[q].write      = write_cycle;
      settles[q].record     = 0;
      settles[q].set_seen   = write_cycle;
      settles[q].clear_seen = 0;
      settles[q].open       = 1;
      settles[q].owed       = env.sb.has_pending(q);
      settles[q].cpl_seen   = env.sb.cpl_next[q];
      if (!settle_polling) begin
        settle_polling = 1;
        fork
          poll_settles();
        join_none
      end
    endtask

    task read_settle_status(int q);
      bit [31:0] value;
      env.apb.qread(q, Q_STATUS, value);
      if (value[0] && value[2])
        tb_error($sformatf("q%0d STATUS 0x%04h at cycle %0d: PAUSED with ABORTING", q,
                           value[15:0], env.apb.last_cycle));
      if (!settles[q].open) return;
      if (value[2]) begin
        settles[q].set_seen = env.apb.last_cycle;
        return;
      end
      settles[q].clear_seen = env.apb.last_cycle;
      settles[q].open       = 0;
      if (!value[0] || value[15:8] != 0)
        tb_error($sformatf("q%0d STATUS 0x%04h at cycle %0d as ABORTING clears", q, value[15:0],
                           env.apb.last_cycle));
    endtask

    // The scoreboard's pending check runs only when a record of the queue completes.
    task poll_settles();
      int next  = 0;
      int quiet = 0;
      forever begin
        int tight = -1;
        int loose = -1;
        for (int k = 0; k < 16; k++) begin
          int q = (next + k) % 16;
          if (!settles[q].open) continue;
          if (env.sb.cpl_next[q] != settles[q].cpl_seen) begin
            settles[q].cpl_seen = env.sb.cpl_next[q];
            settles[q].owed     = env.sb.has_pending(q);
          end
          if (!settles[q].owed && tight < 0) tight = q;
          if (loose < 0) loose = q;
        end
        if (loose < 0) break;
        if (tight < 0 && quiet < SETTLE_GAP) begin
          @(posedge env.apb_vif.clk);
          quiet++;
          continue;
        end
        next = (tight >= 0) ? tight : loose;
        read_settle_status(next);
        next  = next + 1;
        quiet = 0;
      end
      settle_polling = 0;
    endtask

    // A queue still open at the end stops being watched, so that no read of it
    // holds the bus afterwards.
    task wait_settles(int queues[$], int unsigned max_cycles);
      int unsigned start = env.apb_vif.cycle;
      bit          busy;
      do begin
        busy = 0;
        foreach (queues[i])
          if (settles[queues[i]].open || env.sb.has_pending(queues[i])) busy = 1;
        if (busy) env.clocks(10);
      end while (busy && env.apb_vif.cycle < start + max_cycles);
      foreach (queues[i]) settles[queues[i]].open = 0;
    endtask

    // Reports a watched abort's settle and checks it against the limit where
    // one applies. Returns -1 for an abort that did not end.
    function int settle_figure(int q, bit limited, string what);
      int unsigned write  = settles[q].write;
      int unsigned clear  = settles[q].clear_seen;
      int unsigned record = 0;
      int unsigned after;
      int          settle;
      mrn_tb_job   last_job;

      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (job.q != q || job.done_count == 0 || job.done_cycle <= write) continue;
        if (job.done_cycle > record) begin
          record   = job.done_cycle;
          last_job = job;
        end
      end
      settles[q].record = record;
      if (env.sb.has_pending(q)) begin
        tb_error($sformatf("%s: q%0d has jobs without a record after its abort", what, q));
        return -1;
      end
      if (last_job == null) begin
        tb_error($sformatf("%s: q%0d wrote no record after its abort", what, q));
        return -1;
      end
      if (last_job.status_seen != ST_ABORTED)
        tb_error($sformatf("%s: last record after the abort is not ABORTED", last_job.name()));
      if (clear == 0) begin
        tb_error($sformatf("%s: q%0d still ABORTING at cycle %0d, last record at write + %0d",
                           what, q, settles[q].set_seen, record - write));
        return -1;
      end
      if (clear <= record)
        tb_error($sformatf("%s: q%0d ABORTING clear at write + %0d, last record at write + %0d",
                           what, q, clear - write, record - write));

      // the clear lies after both the last read that saw it set and the last record
      after  = (settles[q].set_seen > record) ? settles[q].set_seen : record;
      settle = int'(((clear > record) ? clear : record) - write);
      $display("TB: %s q%0d: settle %0d cycles (%s), last record at %0d, ABORTING clear from %0d to %0d",
               what, q, settle, limited ? $sformatf("limit %0d", SETTLE_LIMIT) : "no limit",
               record - write, after + 1 - write, clear - write);
      if (limited && settle > SETTLE_LIMIT)
        tb_error($sformatf("%s: q%0d settled in %0d cycles, limit %0d", what, q, settle,
                           SETTLE_LIMIT));
      return settle;
    endfunction

    // -------------------------------------------------------------------------
    // Record bursts
    // -------------------------------------------------------------------------
    localparam int WRITES_OUT = 8;

    // Single-record bursts of queue q, one at a time, until the write channel
    // holds WRITES_OUT of them. The caller holds their write responses.
    task fill_write_channel(int q);
      bit seen;
      for (int i = 0; i < WRITES_OUT; i++) begin
        env.submit(enc_job(q, OP_ENC_DCI, 40, 108));
        env.wait_aw(0, env.sb.cq_base[q], env.sb.cq_base[q] + 16 * env.ring_size(q) - 1, 5000,
                    seen);
        if (!seen) tb_error($sformatf("record write %0d of q%0d not seen", i, q));
      end
    endtask

    // A fresh encode ring of 64 records. A cut above 0 places the completion
    // ring so that its slot cut opens a 4 KB page.
    task place_ring(int q, int cut = 0);
      bit [31:0] cq = CQ_REGION + RING_STRIDE * q + 32'h1000 - 16 * cut;
      env.setup_queue(q, 6, enc_ctx());
      if (cut <= 0) return;
      env.apb.qwrite(q, Q_CQ_BASE, cq);
      env.sb.cq_base[q] = cq;
      env.axi.allow_write(cq, 16 * 64);
      env.axi.fill(cq, 16 * 64, 8'h00);
    endtask

    // Lengths of the record bursts of queue q from entry first of the AW list
    function string burst_lengths(int q, int first);
      string lengths = "";
      for (int i = first; i < env.sb.record_aws.size(); i++)
        if (env.sb.record_aws[i].q == q)
          lengths = {lengths, $sformatf(" %0d", env.sb.record_aws[i].beats)};
      return lengths;
    endfunction
  endclass

  // ===========================================================================
  // Encoder bit-exactness
  // ===========================================================================
  class test_enc_dci extends mrn_test;
    virtual task body();
      int a_list[] = '{12, 13, 20, 31, 39, 40, 57, 64, 84, 99, 128, 140};
      env.setup_queue(0, 5, enc_ctx());
      for (int level = 1; level <= 16; level *= 2) begin
        foreach (a_list[i]) begin
          if (!limits_ok(OP_ENC_DCI, a_list[i], 108 * level)) continue;
          env.submit(enc_job(0, OP_ENC_DCI, a_list[i], 108 * level));
        end
      end
      repeat (30) begin
        mrn_tb_job job = env.gen.random_op(OP_ENC_DCI, 8192);
        job.q = 0;
        env.submit(job);
      end
    endtask
  endclass

  class test_enc_bch extends mrn_test;
    virtual task body();
      env.setup_queue(0, 3, enc_ctx());
      repeat (12) env.submit(enc_job(0, OP_ENC_BCH, 32, 864));
    endtask
  endclass

  class test_enc_uci extends mrn_test;
    virtual task body();
      int rm_seen[3];
      env.setup_queue(0, 5, enc_ctx());

      // PC bits without and with the minimum-weight one
      for (int a_len = 12; a_len <= 19; a_len++) begin
        int k_len = a_len + 6;
        env.submit(enc_job(0, OP_ENC_UCI, a_len, $urandom_range(k_len + 120, k_len + 3)));
        env.submit(enc_job(0, OP_ENC_UCI, a_len, $urandom_range(1000, k_len + 190)));
      end

      // repetition, puncturing and shortening at larger A
      while (rm_seen[0] < 6 || rm_seen[1] < 6 || rm_seen[2] < 6) begin
        int a_len = $urandom_range(1012, 20);
        int e_len = env.gen.pick_e(OP_ENC_UCI, a_len, 0, 8192);
        int mode;
        if (!limits_ok(OP_ENC_UCI, a_len, e_len)) continue;
        mode = rm_mode_of(OP_ENC_UCI, a_len, e_len);
        if (rm_seen[mode] >= 6) continue;
        rm_seen[mode]++;
        env.submit(enc_job(0, OP_ENC_UCI, a_len, e_len));
      end
      env.submit(enc_job(0, OP_ENC_UCI, 1012, 1087));
      env.submit(enc_job(0, OP_ENC_UCI, 359, 8192));
    endtask
  endclass

  // ===========================================================================
  // Decoding at L = 1
  // ===========================================================================
  class test_dec_l1 extends mrn_test;
    virtual task body();
      env.setup_queue(0, 5, dec_ctx(0, 0));
      env.setup_queue(1, 4, dec_ctx(0, 2));

      // noiseless and AWGN blocks
      repeat (6) env.submit(dec_job(0, OP_DEC_UCI, $urandom_range(19, 12), $urandom_range(400, 30)));
      repeat (6) env.submit(dec_job(0, OP_DEC_UCI, $urandom_range(200, 20), $urandom_range(1500, 250),
                                    3.0));
      repeat (6) env.submit(dec_job(0, OP_DEC_DCI, $urandom_range(140, 12), $urandom_range(864, 170),
                                    2.0));

      // punctured and shortened blocks with planted zero LLRs
      env.submit(dec_job(0, OP_DEC_DCI, 40, 216, 99.0, 12, 10));
      env.submit(dec_job(0, OP_DEC_DCI, 40, 108, 99.0, 12, 6));
      env.submit(dec_job(0, OP_DEC_UCI, 60, 150, 99.0, 8, 12));
      env.submit(dec_job(0, OP_DEC_UCI, 100, 150, 99.0, 8, 12));
      env.submit(dec_job(0, OP_DEC_DCI, 64, 432, 1.0));

      // shifted inputs, small magnitudes shift to zero
      repeat (4) env.submit(dec_job(1, OP_DEC_UCI, $urandom_range(80, 20), $urandom_range(600, 120),
                                    2.0));
      env.submit(dec_job(1, OP_DEC_UCI, 30, 200, 99.0, 3, 5));

      // long repetition with saturating sums
      env.submit(dec_job(0, OP_DEC_UCI, 12, 8192, 99.0, 127));
      env.submit(dec_job(0, OP_DEC_UCI, 12, 8192, 0.0));
      env.submit(dec_job(0, OP_DEC_DCI, 12, 8192, 99.0, 127));
    endtask
  endclass

  class test_dec_alt_n extends mrn_test;
    virtual task body();
      env.setup_queue(0, 5, dec_ctx(0, 0));
      for (int i = 0; i < 12; i++) begin
        if (i % 2 == 0) env.queue_job(dec_job(0, OP_DEC_UCI, 12, 24, 99.0, 20));
        else env.queue_job(dec_job(0, OP_DEC_UCI, 117, 1024, 4.0));
      end
      env.doorbell(0);
    endtask
  endclass

  // Commits between submissions change L while the jobs run back to back.
  class test_dec_alt_l extends mrn_test;
    virtual task body();
      env.setup_queue(0, 5, dec_ctx(0, 0));
      for (int i = 0; i < 12; i++) begin
        env.commit(0, dec_ctx((i % 4 < 2) ? 0 : MAX_LIST_LOG2, 0));
        if (i % 2 == 0) env.submit(dec_job(0, OP_DEC_UCI, 12, 24, 99.0, 20));
        else env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 4.0));
      end
    endtask
  endclass

  class test_dec_dci_rnti extends mrn_test;
    virtual task body();
      env.setup_queue(0, 4, dec_ctx(0, 0));
      repeat (4) env.submit(dec_job(0, OP_DEC_DCI, $urandom_range(140, 12), 432, 99.0));
      repeat (4) begin
        mrn_tb_job job = dec_job(0, OP_DEC_DCI, $urandom_range(140, 12), 432, 99.0);
        job.rnti = job.enc_rnti ^ 16'h0100;
        env.submit(job);
      end
    endtask
  endclass

  class test_crc_fail extends mrn_test;
    virtual task body();
      env.setup_queue(0, 4, dec_ctx(0, 0));
      repeat (8) env.submit(dec_job(0, OP_DEC_UCI, 100, 200, -3.0));
      repeat (4) env.submit(dec_job(0, OP_DEC_DCI, 60, 108, -3.0));
    endtask
  endclass

  // ===========================================================================
  // List decoding (later feature)
  // ===========================================================================
  class test_dec_list extends mrn_test;
    virtual task body();
      for (int l = 1; l <= MAX_LIST_LOG2; l++) env.setup_queue(l - 1, 4, dec_ctx(l, 0));
      for (int l = 1; l <= MAX_LIST_LOG2; l++) begin
        repeat (4) env.submit(dec_job(l - 1, OP_DEC_UCI, $urandom_range(140, 12),
                                      $urandom_range(600, 160), 1.0));
        repeat (3) env.submit(dec_job(l - 1, OP_DEC_DCI, $urandom_range(100, 12), 432, 0.0));
        env.submit(dec_job(l - 1, OP_DEC_UCI, 15, 40, 0.0));
      end
    endtask
  endclass

  // ===========================================================================
  // AXI errors on data and descriptors
  // ===========================================================================
  class test_axi_err_data extends mrn_test;
    virtual task body();
      mrn_tb_job job;
      env.setup_queue(0, 4, dec_ctx(0, 0));
      env.setup_queue(1, 4, enc_ctx());
      env.clear_log();

      // LLR read error
      job = dec_job(0, OP_DEC_UCI, 50, 600, 99.0);
      env.queue_job(job);
      job.exp_axi_err = 1;
      env.axi.add_err_range(job.in_addr, job.in_addr + 3, RESP_SLVERR, 1'b1, 1'b0);
      env.doorbell(0);
      env.wait_done(100000);
      env.expect_log(LOG_AXI_READ, "LLR read SLVERR");

      // payload write error
      job = dec_job(0, OP_DEC_DCI, 40, 216, 99.0);
      env.queue_job(job);
      job.exp_axi_err = 1;
      env.axi.add_err_range(job.out_addr, job.out_addr, RESP_DECERR, 1'b0, 1'b1);
      env.doorbell(0);
      env.wait_done(100000);
      env.expect_log(LOG_AXI_WRITE, "payload write DECERR");

      // encoder payload read and codeword write errors
      job = enc_job(1, OP_ENC_DCI, 40, 216);
      env.queue_job(job);
      job.exp_axi_err = 1;
      env.axi.add_err_range(job.in_addr, job.in_addr, RESP_DECERR, 1'b1, 1'b0);
      job = enc_job(1, OP_ENC_BCH, 32, 864);
      env.queue_job(job);
      job.exp_axi_err = 1;
      env.axi.add_err_range(job.out_addr + 16, job.out_addr + 16, RESP_SLVERR, 1'b0, 1'b1);
      env.doorbell(1);
      env.wait_done(100000);

      // traffic after the errors
      repeat (4) env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 4.0));
      repeat (4) env.submit(enc_job(1, OP_ENC_DCI, 64, 432));
    endtask
  endclass

  class test_desc_axi_err extends mrn_test;
    virtual task body();
      env.setup_queue(0, 4, enc_ctx());
      env.clear_log();
      env.axi.rd_err_count[0] = 1;
      env.axi.rd_err_resp[0]  = RESP_SLVERR;
      env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
      env.wait_done(50000);
      env.expect_log(LOG_AXI_READ, "descriptor SLVERR");
      env.axi.rd_err_count[0] = 1;
      env.axi.rd_err_resp[0]  = RESP_DECERR;
      env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
      env.wait_done(50000);
      env.expect_log(LOG_AXI_READ, "descriptor DECERR");
      repeat (6) env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
    endtask
  endclass

  // ===========================================================================
  // Rings and the doorbell rule
  // ===========================================================================
  class test_ring_wrap extends mrn_test;
    virtual task body();
      bit [31:0] value;
      bit        err;
      env.setup_queue(0, 1, enc_ctx());
      env.setup_queue(1, 3, enc_ctx());
      for (int i = 0; i < 300; i++) begin
        int q = i % 2;
        env.submit(enc_job(q, (i % 3 == 0) ? OP_ENC_BCH : OP_ENC_DCI, (i % 3 == 0) ? 32 : 24,
                           (i % 3 == 0) ? 864 : 108));
      end
      env.wait_done(400000);

      // refused doorbell one past the completion space
      env.clear_log();
      env.poll_on = 0;
      env.clocks(200);
      env.apb.write_err(QREG_BASE + Q_SQ_PROD, (env.sq_prod[0] + 3) % 128, err);
      if (err) tb_error("refused doorbell asserted PSLVERR");
      env.apb.qread(0, Q_SQ_PROD, value);
      if (value[6:0] != env.sq_prod[0][6:0])
        tb_error($sformatf("refused doorbell changed SQ_PROD to %0d", value[6:0]));
      env.apb.qread(0, Q_STATUS, value);
      if (!value[4]) tb_error("DB_REFUSED not set");
      env.expect_log(LOG_DOORBELL, "refused doorbell");
      env.apb.qwrite(0, Q_CMD, CMD_CLR_DBREF);
      env.apb.qread(0, Q_STATUS, value);
      if (value[4]) tb_error("DB_REFUSED not cleared");

      // refused CQ_CONS write
      env.apb.write_err(QREG_BASE + Q_CQ_CONS, (env.cq_cons[0] + 1) % 128, err);
      if (!err) tb_error("CQ_CONS past CQ_PROD not refused with PSLVERR");
      env.apb.qread(0, Q_CQ_CONS, value);
      if (value[6:0] != env.cq_cons[0][6:0]) tb_error("refused CQ_CONS write changed it");

      // refused RING_SIZE write with an unconsumed record
      env.submit(enc_job(0, OP_ENC_DCI, 24, 108));
      env.wait_done(50000);
      env.apb.write_err(QREG_BASE + Q_RING_SIZE, 2, err);
      if (!err) tb_error("RING_SIZE write with an unconsumed record not refused");
      env.poll_on = 1;
      repeat (6) env.submit(enc_job(0, OP_ENC_DCI, 24, 108));
    endtask
  endclass

  // ===========================================================================
  // Failed completion-record write and recovery
  // ===========================================================================
  class test_cpl_err extends mrn_test;
    virtual task body();
      bit [31:0] value;
      bit [31:0] new_base = CQ_REGION + RING_STRIDE * 0 + 32'h8000;
      env.setup_queue(0, 4, enc_ctx());
      env.clear_log();
      env.poll_on = 0;
      env.axi.wr_err_count[0] = 1;
      env.axi.wr_err_resp[0]  = RESP_SLVERR;
      repeat (4) env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
      env.clocks(5000);
      env.apb.qread(0, Q_STATUS, value);
      if (!value[3]) tb_error("CPL_STOPPED not set after a failed record write");
      if (!value[1]) tb_error("FETCH_STOPPED not set after a failed record write");
      env.apb.qread(0, Q_CQ_PROD, value);
      if (value[6:0] != 0) tb_error($sformatf("CQ_PROD %0d passed the failed record", value[6:0]));
      env.expect_log(LOG_CPL_WRITE, "record write SLVERR");

      // new ring base, then resume rewrites the failed record
      env.apb.qwrite(0, Q_CQ_BASE, new_base);
      env.sb.cq_base[0] = new_base;
      env.axi.allow_write(new_base, 16 * 16);
      env.axi.fill(new_base, 16 * 16, 8'h00);
      env.apb.qwrite(0, Q_CMD, CMD_RESUME);
      env.poll_on = 1;
      env.wait_done(50000);
      repeat (4) env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
    endtask
  endclass

  // ===========================================================================
  // Fetch priority and age promotion
  // ===========================================================================
  class test_priority_age extends mrn_test;
    int order[$];

    task load_and_watch(int age_limit, output int low_before_high_done);
      int high_left = 16;
      int watched   = 0;
      env.apb.write(REG_AGE_LIMIT, age_limit);
      env.apb.qwrite(0, Q_CMD, CMD_PAUSE);
      env.apb.qwrite(1, Q_CMD, CMD_PAUSE);
      env.clocks(50);
      repeat (16) env.queue_job(enc_job(0, OP_ENC_DCI, 24, 108));
      repeat (16) env.queue_job(enc_job(1, OP_ENC_DCI, 24, 108));
      env.doorbell(0);
      env.doorbell(1);
      env.apb.qwrite(1, Q_CMD, CMD_RESUME);
      env.apb.qwrite(0, Q_CMD, CMD_RESUME);
      low_before_high_done = 0;
      while (high_left > 0 && watched < 200000) begin
        @(posedge env.axi_vif.clk);
        watched++;
        if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1 &&
            env.axi_vif.arid == 0) begin
          int q = env.sb.queue_of_sq(env.axi_vif.araddr);
          if (q == 0) low_before_high_done++;
          if (q == 1) high_left--;
        end
      end
      env.wait_done(200000);
    endtask

    virtual task body();
      int low_count;
      env.setup_queue(0, 5, enc_ctx(0));
      env.setup_queue(1, 5, enc_ctx(3));

      // strict priority with promotion off
      load_and_watch(0, low_count);
      tb_info($sformatf("age promotion off: %0d low-priority fetches before the high queue drained",
                        low_count));
      if (low_count >= 16) tb_error("low-priority queue drained before the high-priority queue");

      // promotion after 300 cycles lets the low queue in
      load_and_watch(300, low_count);
      tb_info($sformatf("age limit 300: %0d low-priority fetches before the high queue drained",
                        low_count));
      if (low_count == 0) tb_error("age promotion never served the low-priority queue");
    endtask
  endclass

  // ===========================================================================
  // Generation capture around the descriptor's last R beat
  // ===========================================================================
  // Every commit switches the queue's class, so a captured commit also shows as
  // BAD_DESC. Offsets run from four cycles before the boundary to two after it.
  class test_gen_capture extends mrn_test;
    virtual task body();
      int offsets[] = '{-1, 0, 1, 2, -4, -2};
      bit decode = 0;
      env.setup_queue(0, 4, enc_ctx(0));
      env.axi.set_backpressure(0, 0);
      env.poll_on = 0;
      foreach (offsets[i]) begin
        mrn_tb_job   job;
        int unsigned last_beat;
        int          offset = COMMIT_BOUNDARY + offsets[i];
        bit [15:0]   gen_before = env.sb.current_gen(0);
        bit [15:0]   ctx = decode ? enc_ctx(i % 4) : dec_ctx(0, 0, 0, i % 4);
        job = decode ? dec_job(0, OP_DEC_UCI, 30, 108) : enc_job(0, OP_ENC_DCI, 30, 108);
        commit_at_offset(job, offset, ctx, 1'b0, last_beat);
        env.wait_done(20000);
        expect_capture(job, offset, gen_before, ST_BAD_DESC, ST_OK);
        decode = !decode;
      end
    endtask
  endclass

  // ===========================================================================
  // BAD_DESC rules
  // ===========================================================================
  class test_bad_desc extends mrn_test;
    virtual task body();
      mrn_tb_job job;
      bit [31:0] value;
      env.setup_queue(0, 5, enc_ctx());
      env.setup_queue(1, 5, dec_ctx(0, 0));
      env.clear_log();

      // rule 1, unknown operations
      for (int op = 0; op < 16; op++) begin
        if (op_valid(op)) continue;
        job = enc_job(0, OP_ENC_DCI, 40, 216);
        job.op = op;
        env.submit(job);
      end

      // rule 2, class mismatch both ways
      env.submit(enc_job(1, OP_ENC_DCI, 40, 216));
      env.submit(dec_job(0, OP_DEC_UCI, 40, 216));

      // rule 4, unaligned output
      job = enc_job(0, OP_ENC_BCH, 32, 864);
      job.misalign_out = 1;
      env.submit(job);
      job = dec_job(1, OP_DEC_UCI, 40, 216);
      job.misalign_out = 1;
      env.submit(job);

      // rule 7, limits of section 8.2
      env.submit(enc_job(0, OP_ENC_DCI, 11, 216));
      env.submit(enc_job(0, OP_ENC_DCI, 141, 216));
      env.submit(enc_job(0, OP_ENC_DCI, 40, 63));
      env.submit(enc_job(0, OP_ENC_DCI, 40, 8193));
      env.submit(enc_job(0, OP_ENC_BCH, 31, 864));
      env.submit(enc_job(0, OP_ENC_BCH, 32, 863));
      env.submit(enc_job(0, OP_ENC_UCI, 11, 200));
      env.submit(enc_job(0, OP_ENC_UCI, 1013, 1087));
      env.submit(enc_job(0, OP_ENC_UCI, 360, 1088));
      env.submit(enc_job(0, OP_ENC_UCI, 15, 23));
      env.submit(enc_job(0, OP_ENC_UCI, 30, 40));
      env.submit(dec_job(1, OP_DEC_UCI, 12, 20));
      env.submit(dec_job(1, OP_DEC_DCI, 40, 60));

      // good jobs between the bad ones
      env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
      env.submit(dec_job(1, OP_DEC_UCI, 40, 216));
      env.wait_done(100000);
      env.expect_log(LOG_BAD_DESC, "BAD_DESC");

      // 5 and 6 exist only where the build's limits are below the field range
      if (MAX_L < 8) begin
        env.setup_queue(2, 3, dec_ctx(3, 0));
        env.submit(dec_job(2, OP_DEC_UCI, 40, 216));
      end
      if (NUM_COMB_BUFS < 64) begin
        env.setup_queue(3, 3, dec_ctx(0, 0, 1'b1));
        job = dec_job(3, OP_DEC_UCI, 40, 216);
        job.comb_buf   = NUM_COMB_BUFS + 3;
        job.comb_first = 1;
        env.submit(job);
      end
      env.wait_done(100000);

      // rule 3, double-bit error in the context word
      env.setup_queue(2, 3, enc_ctx());
      env.clear_log();
      env.apb.write(REG_ECC_COUNT, 0);
      env.apb.write(REG_ECC_INJECT, 32'h0000_0003);
      env.commit(2, enc_ctx(1));
      job = enc_job(2, OP_ENC_DCI, 40, 216);
      job.exp_bad_rule = 3;
      env.submit(job);
      env.wait_done(50000);
      env.expect_log(LOG_ECC_DOUBLE, "ECC double error");
      env.apb.read(REG_ECC_COUNT, value);
      if (value[31:16] == 0) tb_error("uncorrectable error not counted");
      env.apb.qread(2, Q_STATUS, value);
      if (!value[0]) tb_error("queue not paused after an uncorrectable context error");

      // single-bit error is corrected
      env.commit(2, enc_ctx(1));
      env.apb.write(REG_ECC_INJECT, 32'h0000_0100);
      env.commit(2, enc_ctx(2));
      env.apb.qwrite(2, Q_CMD, CMD_RESUME);
      env.submit(enc_job(2, OP_ENC_DCI, 40, 216));
      env.wait_done(50000);
      env.apb.read(REG_ECC_COUNT, value);
      if (value[15:0] == 0) tb_error("corrected error not counted");
      env.apb.qread(2, Q_ACTIVE_CTX, value);
      if (value[15:0] != enc_ctx(2)) tb_error("ACTIVE_CTX not corrected");
    endtask
  endclass

  // ===========================================================================
  // Unaligned payload and LLR reads
  // ===========================================================================
  class test_unaligned extends mrn_test;
    virtual task body();
      env.setup_queue(0, 5, enc_ctx());
      env.setup_queue(1, 5, dec_ctx(0, 0));
      for (int offset = 0; offset < 16; offset++) begin
        mrn_tb_job job;
        job = enc_job(0, OP_ENC_UCI, $urandom_range(300, 12), 0);
        job.e_len     = env.gen.pick_e(OP_ENC_UCI, job.a_len, 0, 2000);
        job.in_offset = offset;
        env.submit(job);
        job = enc_job(0, OP_ENC_DCI, $urandom_range(140, 12), 432);
        job.in_offset = (offset * 7) % 16;
        env.submit(job);
        job = dec_job(1, OP_DEC_UCI, $urandom_range(100, 12), 0);
        job.e_len = env.gen.pick_e(OP_DEC_UCI, job.a_len, 0, 700);
        env.make_llrs(job, 99.0, 20);
        job.in_offset = offset;
        env.submit(job);
      end
    endtask
  endclass

  // ===========================================================================
  // Outstanding limits under heavy backpressure
  // ===========================================================================
  class test_outstanding extends mrn_test;
    virtual task body();
      env.axi.latency   = 300;
      env.axi.b_latency = 200;
      env.axi.set_backpressure(12, 60);
      for (int q = 0; q < NUM_QUEUES; q++)
        env.setup_queue(q, 3, (q % 2) ? dec_ctx(0, 0) : enc_ctx(q % 4));
      for (int n = 0; n < 4; n++)
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if (q % 2) env.queue_job(dec_job(q, OP_DEC_UCI, $urandom_range(200, 20),
                                           (n % 2) ? 8192 : 1024, 99.0));
          else env.queue_job(enc_job(q, OP_ENC_UCI, $urandom_range(350, 20), 2000));
        end
      ring_all();
    endtask
  endclass

  // ===========================================================================
  // Reset in mid-traffic and access in the first cycle after it
  // ===========================================================================
  class test_reset_mid extends mrn_test;
    task traffic();
      env.setup_queue(0, 4, enc_ctx());
      env.setup_queue(1, 4, dec_ctx(0, 0));
      for (int i = 0; i < 8; i++) begin
        env.queue_job(enc_job(0, OP_ENC_UCI, $urandom_range(300, 20), 1500));
        env.queue_job(dec_job(1, OP_DEC_UCI, $urandom_range(300, 20), 1024, 99.0));
      end
      ring_all();
    endtask

    // Reset lands while reads and a write burst are outstanding.
    task wait_busy();
      int unsigned waited = 0;
      env.clocks(500);
      while (!(env.axi.rd_outstanding > 1 && env.axi.wr_outstanding > 0) && waited < 50000) begin
        @(posedge env.apb_vif.clk);
        waited++;
      end
      if (waited >= 50000) tb_error("no reads and writes outstanding together to reset into");
      tb_info($sformatf("reset with %0d reads and %0d writes outstanding", env.axi.rd_outstanding,
                        env.axi.wr_outstanding));
    endtask

    // Setup phase in the first cycle with reset released.
    task reset_then_access(bit write, bit [11:0] addr, bit [31:0] data, output bit [31:0] rdata);
      bit err;
      env.poll_on = 0;
      @(posedge env.apb_vif.clk);
      env.apb_vif.rst_n <= 1'b0;
      env.forget_queues();
      env.clocks(8);
      env.apb_vif.rst_n <= 1'b1;
      env.apb.access(write, addr, data, rdata, err);
    endtask

    virtual task body();
      bit [31:0] value;

      // reset with reads and writes in flight, then a read in the first cycle
      traffic();
      wait_busy();
      reset_then_access(1'b0, REG_ID, 0, value);
      if (value != mrn_model_csr_id(NUM_QUEUES))
        tb_error($sformatf("ID read in the first cycle after reset gave 0x%08h, model 0x%08h",
                           value, mrn_model_csr_id(NUM_QUEUES)));
      env.apb.qread(0, Q_SQ_CONS, value);
      if (value != 0) tb_error("SQ_CONS not reset");
      env.apb.qread(1, Q_GEN, value);
      if (value != 0) tb_error("GEN not reset");

      // Queue 0 is disabled after reset, so a doorbell in the first cycle is refused.
      traffic();
      wait_busy();
      reset_then_access(1'b1, QREG_BASE + Q_SQ_PROD, 1, value);
      env.apb.qread(0, Q_STATUS, value);
      if (!value[4]) tb_error("doorbell in the first cycle after reset was not acted on");
      env.expect_log(LOG_DOORBELL, "doorbell after reset");

      // traffic after the second reset
      env.poll_on = 1;
      traffic();
    endtask
  endclass

  // ===========================================================================
  // Random traffic, also used from a random start state
  // ===========================================================================
  class test_random_mix extends mrn_test;
    virtual task body();
      int ops[] = '{OP_ENC_DCI, OP_ENC_BCH, OP_ENC_UCI, OP_DEC_UCI, OP_DEC_DCI};
      int nq = (NUM_QUEUES > 6) ? 6 : NUM_QUEUES;
      env.axi.set_backpressure(6, 40);
      for (int q = 0; q < nq; q++)
        env.setup_queue(q, $urandom_range(5, 1), (q % 2) ? dec_ctx(0, $urandom_range(2, 0), 0,
                        $urandom_range(3, 0)) : enc_ctx($urandom_range(3, 0)));
      for (int n = 0; n < 120; n++) begin
        int        q  = $urandom_range(nq - 1, 0);
        int        op = (q % 2) ? ops[$urandom_range(4, 3)] : ops[$urandom_range(2, 0)];
        mrn_tb_job job = env.gen.random_op(op, 2048);
        job.q = q;
        if (op_decode(op)) env.make_llrs(job, $urandom_range(8, 0), 20);
        env.submit(job);
        if (n % 30 == 29) env.commit(q, (q % 2) ? dec_ctx(0, $urandom_range(2, 0)) : enc_ctx());
      end
    endtask
  endclass

  class test_rand_init extends test_random_mix;
  endclass

  // ===========================================================================
  // Throughput and occupancy
  // ===========================================================================
  class test_throughput extends mrn_test;
    bit stop_feed;

    task feeder(int q, int op);
      while (!stop_feed) begin
        mrn_tb_job job;
        if (op == OP_DEC_UCI) job = dec_job(q, op, 117, 1024, 4.0);
        else if (op == OP_ENC_BCH) job = enc_job(q, op, 32, 864);
        else job = enc_job(q, op, $urandom_range(140, 12), 864);
        env.submit(job);
      end
    endtask

    virtual task body();
      int unsigned start;
      int unsigned dec_start;
      int unsigned enc_start;
      int unsigned decodes;
      int unsigned encodes;
      int dec_target = (NUM_ENGINES > 1) ? 48 : 12;
      int enc_target = (NUM_ENGINES > 1) ? 128 : 32;
      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);
      env.poll_gap = 20;
      // Eight-entry rings keep the queues full without a long drain at the end.
      env.setup_queue(0, 3, dec_ctx(MAX_LIST_LOG2, 0, 0, 1));
      if (NUM_QUEUES > 3) env.setup_queue(3, 3, dec_ctx(MAX_LIST_LOG2, 0, 0, 1));
      env.setup_queue(1, 3, enc_ctx(2));
      env.setup_queue(2, 3, enc_ctx(2));
      fork
        feeder(0, OP_DEC_UCI);
        feeder(1, OP_ENC_DCI);
        feeder(2, OP_ENC_BCH);
      join_none
      if (NUM_QUEUES > 3) fork
        feeder(3, OP_DEC_UCI);
      join_none
      env.clocks(20000);
      dec_start = env.sb.decodes_ok;
      enc_start = env.sb.encodes_ok;
      start     = env.apb_vif.cycle;
      env.clocks(80000);
      decodes = env.sb.decodes_ok - dec_start;
      encodes = env.sb.encodes_ok - enc_start;
      stop_feed = 1;
      $display("TB: throughput in 80000 cycles from cycle %0d: %0d decodes (target %0d), %0d encodes (target %0d)",
               start, decodes, dec_target, encodes, enc_target);
      if (decodes < dec_target) tb_error("decode throughput below target");
      if (encodes < enc_target) tb_error("encode throughput below target");
    endtask
  endclass

  // Four-entry rings on every queue keep the encoder supplied and the drain at
  // the end short.
  class test_enc_rate extends test_throughput;
    localparam int WARM_UP = 10000;
    localparam int WINDOW  = 80000;

    virtual task body();
      int unsigned start;
      int unsigned enc_start;
      int unsigned encodes;
      int          rate_min = -1;
      void'($value$plusargs("ENC_RATE_MIN=%d", rate_min));
      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);
      env.poll_gap = 20;

      // DCI on even queues, BCH on odd ones
      for (int q = 0; q < NUM_QUEUES; q++) env.setup_queue(q, 2, enc_ctx(2));
      for (int q = 0; q < NUM_QUEUES; q++) begin
        automatic int queue = q;
        fork
          feeder(queue, (queue % 2) ? OP_ENC_BCH : OP_ENC_DCI);
        join_none
      end

      // window after the warm-up
      env.clocks(WARM_UP);
      enc_start = env.sb.encodes_ok;
      start     = env.apb_vif.cycle;
      env.clocks(WINDOW);
      encodes   = env.sb.encodes_ok - enc_start;
      stop_feed = 1;
      $display("TB: encode rate in %0d cycles from cycle %0d: %0d encodes", WINDOW, start,
               encodes);
      if (rate_min >= 0 && encodes < rate_min)
        tb_error($sformatf("encode rate %0d below ENC_RATE_MIN %0d", encodes, rate_min));
    endtask
  endclass

  class test_occupancy extends mrn_test;
    virtual task body();
      int unsigned worst = 0;
      mrn_tb_job   jobs[$];
      env.axi.latency = 100;
      env.setup_queue(0, 3, dec_ctx(MAX_LIST_LOG2, 0));
      repeat (4) begin
        mrn_tb_job job = dec_job(0, OP_DEC_UCI, 117, 1024, 3.0);
        jobs.push_back(job);
        env.submit(job);
      end
      env.wait_done(100000);
      foreach (jobs[i]) begin
        tb_info($sformatf("%s: %0d cycles", jobs[i].name(), jobs[i].cycles_seen));
        if (jobs[i].cycles_seen > worst) worst = jobs[i].cycles_seen;
      end
      $display("TB: decode occupancy N=1024 K=128 L=%0d: worst %0d cycles (limit 2400)", MAX_L,
               worst);
      // The 2,400-cycle limit is set for L = 8 only.
      if (MAX_L == 8 && worst > 2400) tb_error("decode occupancy above 2400 cycles");
    endtask
  endclass

  // ===========================================================================
  // Combining, abort and engine offline (later features)
  // ===========================================================================
  class test_comb_chain extends mrn_test;
    virtual task body();
      mrn_tb_job job;
      env.setup_queue(0, 4, dec_ctx(0, 0, 1'b1));
      for (int rep = 0; rep < 3; rep++) begin
        job = dec_job(0, OP_DEC_UCI, 117, 1024, -1.0);
        job.comb_buf   = 5;
        job.comb_first = (rep == 0);
        job.comb_last  = (rep == 2);
        env.submit(job);
      end

      // rule 8, another size on a valid buffer
      job = dec_job(0, OP_DEC_UCI, 117, 1024, 2.0);
      job.comb_buf   = 7;
      job.comb_first = 1;
      env.submit(job);
      job = dec_job(0, OP_DEC_UCI, 40, 512, 2.0);
      job.comb_buf = 7;
      env.submit(job);

      // abandoned sequence reused with other sizes
      job = dec_job(0, OP_DEC_UCI, 40, 512, 2.0);
      job.comb_buf   = 7;
      job.comb_first = 1;
      env.submit(job);
    endtask
  endclass

  class test_abort extends mrn_test;
    bit stop_feed;
    bit feed_idle;

    // Keeps the 64-entry ring full of decodes at the build's largest L.
    task feeder();
      feed_idle = 0;
      while (!stop_feed) begin
        if ((env.sq_prod[0] - env.cq_cons[0] + 128) % 128 < 64) begin
          mrn_tb_job job = dec_job(0, OP_DEC_UCI, 117, 1024, 4.0);
          job.abort_ok = 1;
          env.submit(job);
        end else env.clocks(10);
      end
      feed_idle = 1;
    endtask

    function int pending_of(int q);
      int count = 0;
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == q && env.sb.all_jobs[i].done_count == 0) count++;
      return count;
    endfunction

    virtual task body();
      bit [31:0]   value;
      bit          seen;
      int unsigned start;
      int          settle;
      int          unfinished = 0;
      int          after = 0;
      int          desc_reads = 0;
      int          llr_reads = 0;

      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);
      env.poll_gap = 20;
      env.setup_queue(0, 6, dec_ctx(MAX_LIST_LOG2, 0));
      env.setup_queue(1, 4, enc_ctx());
      fork
        feeder();
      join_none
      repeat (6) env.submit(enc_job(1, OP_ENC_DCI, 40, 216));

      // In steady state a dispatch is followed by the job's first LLR read and by the
      // next descriptor read, so an LLR read while a descriptor read is open finds
      // jobs in fetch, construction, rate recovery, input buffers and decodes.
      while (env.sb.first_record_cycle[0] == 0 && env.apb_vif.cycle < 40000) env.clocks(50);
      env.clocks(3000);
      for (int attempt = 0; attempt < 200; attempt++) begin
        env.wait_ar(1, 32'h0, 32'hFFFF_FFFF, 20000, seen);
        if (!seen || env.axi.rd_q[0].size() > 0) break;
      end
      stop_feed = 1;
      wait (feed_idle);
      desc_reads = env.axi.rd_q[0].size();
      llr_reads  = env.axi.rd_q[1].size();
      if (!seen || desc_reads == 0) tb_error("no descriptor read open to start the abort on");
      env.apb.qwrite(0, Q_CMD, CMD_ABORT);
      start = env.apb.last_cycle;
      watch_settle(0, start);
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == 0 && env.sb.all_jobs[i].done_count == 0) begin
          unfinished++;
          if (!env.sb.all_jobs[i].fetched) env.sb.all_jobs[i].must_abort = 1;
        end
      tb_info($sformatf("abort at cycle %0d: %0d jobs of q0 without a record, %0d descriptor and %0d LLR reads open",
                        start, unfinished, desc_reads, llr_reads));
      if (unfinished < 60) tb_error($sformatf("only %0d jobs in flight at the abort", unfinished));

      wait_settles('{0}, 40000);
      settle = settle_figure(0, 1'b1, "abort");
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == 0 && env.sb.all_jobs[i].done_count > 0 &&
            env.sb.all_jobs[i].done_cycle > start) after++;
      if (after > 1 && settle > 0)
        tb_info($sformatf("%0d records after the abort, one every %0d cycles on average", after,
                          settle / after));

      // STATUS once ABORTING has cleared
      env.apb.qread(0, Q_STATUS, value);
      if (!value[0] || value[2] || value[15:8] != 0)
        tb_error($sformatf("q0 STATUS 0x%04h after the abort", value[15:0]));
      env.apb.qread(0, Q_SQ_CONS, value);
      if (value[6:0] != env.sq_prod[0][6:0]) tb_error("SQ_CONS differs from SQ_PROD after abort");
      env.apb.qread(0, Q_CQ_PROD, value);
      if (value[6:0] != env.sq_prod[0][6:0]) tb_error("CQ_PROD differs from SQ_PROD after abort");

      // the queue runs again after resume
      env.apb.qwrite(0, Q_CMD, CMD_RESUME);
      repeat (2) env.submit(dec_job(0, OP_DEC_UCI, 117, 1024, 4.0));
      env.submit(enc_job(1, OP_ENC_DCI, 40, 216));
    endtask
  endclass

  // ===========================================================================
  // AXI accesses of engines that are offline and idle
  // ===========================================================================
  typedef struct {
    int          slot;
    string       what;
    int unsigned first;
    int unsigned last;
  } engine_access_t;

  // Payload writes of engine e carry ID 3 + e, and a W burst belongs to the AW
  // it pairs with in order. Rate recovery serves every engine on ID 1, so its
  // reads and write-backs are laid to the engines only while all of them are
  // watched (slot ALL).
  class mrn_offline_monitor;
    localparam int ALL = 8;

    virtual mrn_tb_axi_if vif;
    int unsigned          start_cycle[ALL + 1];
    int unsigned          end_cycle[ALL + 1];
    int unsigned          seen[ALL + 1];
    engine_access_t       recent[$];

    // W bursts paired with their AW in order
    int                   aw_ids[$];
    int unsigned          early_first[$];
    int unsigned          early_last[$];
    int unsigned          burst_first;
    bit                   burst_open;

    function new(mrn_tb_env env);
      vif = env.axi_vif;
    endfunction

    function int slot_of(int id);
      if (id == 1) return ALL;
      if (id >= 3 && id < 3 + NUM_ENGINES) return id - 3;
      return -1;
    endfunction

    function void check(engine_access_t access);
      int s = access.slot;
      if (start_cycle[s] == 0 || access.last < start_cycle[s] || access.first > end_cycle[s]) return;
      seen[s]++;
      if (seen[s] > 1) return;
      if (s == ALL)
        tb_error($sformatf("ID 1 %s in cycle %0d, every engine offline and idle from cycle %0d",
                           access.what, (access.first > start_cycle[s]) ? access.first : start_cycle[s],
                           start_cycle[s]));
      else
        tb_error($sformatf("engine %0d %s in cycle %0d, offline and idle from cycle %0d", s,
                           access.what, (access.first > start_cycle[s]) ? access.first : start_cycle[s],
                           start_cycle[s]));
    endfunction

    function void note(int id, string what, int unsigned first, int unsigned last);
      engine_access_t access;
      access.slot  = slot_of(id);
      access.what  = what;
      access.first = first;
      access.last  = last;
      if (access.slot < 0) return;
      recent.push_back(access);
      check(access);
    endfunction

    // The monitor may have seen the cycle of the status read already, so the
    // accesses of the last few cycles are checked again.
    function void watch(int slot, int unsigned cycle);
      start_cycle[slot]  = cycle;
      end_cycle[slot] = 32'hFFFF_FFFF;
      seen[slot]  = 0;
      foreach (recent[i]) if (recent[i].slot == slot) check(recent[i]);
    endfunction

    function void release_at(int slot, int unsigned cycle);
      if (start_cycle[slot] != 0 && end_cycle[slot] == 32'hFFFF_FFFF) end_cycle[slot] = cycle;
    endfunction

    function void pair(int id, int unsigned first, int unsigned last);
      string what = (id == 1) ? "write-back data" : "payload data";
      note(id, what, first, last);
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        while (recent.size() > 0 && recent[0].last + 8 < vif.cycle) void'(recent.pop_front());
        if (vif.rst_n !== 1'b1) begin
          aw_ids.delete();
          early_first.delete();
          early_last.delete();
          burst_open = 0;
          continue;
        end

        // address requests, taken or not
        if (vif.awvalid === 1'b1)
          note(vif.awid, (vif.awid == 1) ? "write-back address" : "payload address", vif.cycle,
               vif.cycle);
        if (vif.arvalid === 1'b1 && vif.arid == 1) note(1, "read address", vif.cycle, vif.cycle);
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
          if (early_first.size() > 0)
            pair(vif.awid, early_first.pop_front(), early_last.pop_front());
          else aw_ids.push_back(vif.awid);
        end

        // data beats, by burst
        if (vif.wvalid === 1'b1 && !burst_open) begin
          burst_open  = 1;
          burst_first = vif.cycle;
        end
        if (vif.wvalid === 1'b1 && vif.wready === 1'b1 && vif.wlast === 1'b1) begin
          burst_open = 0;
          if (aw_ids.size() > 0) pair(aw_ids.pop_front(), burst_first, vif.cycle);
          else begin
            early_first.push_back(burst_first);
            early_last.push_back(vif.cycle);
          end
        end

        // responses
        if (vif.bvalid === 1'b1 && vif.bready === 1'b1)
          note(vif.bid, (vif.bid == 1) ? "write-back response" : "payload response", vif.cycle,
               vif.cycle);
      end
    endtask
  endclass

  class test_eng_offline extends mrn_test;
    int                 engine = NUM_ENGINES - 1;
    bit                 stop_feed;
    int                 feeders;
    mrn_offline_monitor access_monitor;

    task feed_plain(int q);
      feeders++;
      while (!stop_feed) begin
        int        op = ($urandom_range(1, 0) == 0) ? OP_DEC_UCI : OP_DEC_DCI;
        mrn_tb_job job = env.gen.random_op(op, 1024);
        job.q = q;
        env.make_llrs(job, $urandom_range(6, 1), 20);
        env.submit(job);
        env.clocks($urandom_range(300, 50));
      end
      feeders--;
    endtask

    // Chains of three or four repetitions on one buffer, the last one ending it.
    task feed_chain(int q, int buffer);
      feeders++;
      while (!stop_feed) begin
        int a_len = $urandom_range(120, 20);
        int e_len = env.gen.pick_e(OP_DEC_UCI, a_len, 200, 1100);
        int reps  = $urandom_range(4, 3);
        for (int rep = 0; rep < reps; rep++) begin
          mrn_tb_job job = env.gen.make(OP_DEC_UCI, a_len, e_len);
          job.q          = q;
          job.comb_buf   = buffer;
          job.comb_first = (rep == 0);
          job.comb_last  = (rep == reps - 1);
          env.make_llrs(job, -2.0, 20);
          env.submit(job);
        end
        env.clocks($urandom_range(400, 100));
      end
      feeders--;
    endtask

    task feed_enc(int q);
      feeders++;
      while (!stop_feed) begin
        env.submit(enc_job(q, OP_ENC_DCI, $urandom_range(140, 12), $urandom_range(600, 150)));
        env.clocks($urandom_range(400, 100));
      end
      feeders--;
    endtask

    // Decoding bit of a job whose LLRs are still being read, and of its decode
    task decoding_bit();
      bit [31:0]   value;
      int unsigned first_set = 0;
      int          engine_set = -1;
      mrn_tb_job   job;
      env.axi.latency = 600;
      job = dec_job(0, OP_DEC_UCI, 117, 1024, 3.0);
      env.submit(job);
      while (job.done_count == 0 && env.apb_vif.cycle < 200000) begin
        env.apb.read(REG_ENG_STATUS, value);
        if (value[NUM_ENGINES - 1:0] != 0 && first_set == 0) begin
          first_set = env.apb.last_cycle;
          for (int e = NUM_ENGINES - 1; e >= 0; e--) if (value[e]) engine_set = e;
        end
      end
      env.axi.latency = 20;
      if (first_set == 0) tb_error("no engine shown decoding during a decode");
      else if (first_set <= env.sb.r_last_cycle[1])
        tb_error($sformatf("engine %0d shown decoding at cycle %0d, its LLRs were read until %0d",
                           engine_set, first_set, env.sb.r_last_cycle[1]));
      else if (engine_set != env.sb.engine_of(job))
        tb_error($sformatf("engine %0d shown decoding, payload written by engine %0d", engine_set,
                           env.sb.engine_of(job)));
      env.clocks(20);
      env.apb.read(REG_ENG_STATUS, value);
      if (value[NUM_ENGINES - 1:0] != 0)
        tb_error($sformatf("ENG_STATUS 0x%03h with no job in the block", value[11:0]));
    endtask

    // Polls ENG_STATUS until the engine is offline and idle, and from that read
    // on no AXI access of the engine is allowed.
    task idle_polled(int e, int mask, int unsigned start);
      bit [31:0]   value;
      int unsigned idle_cycle = 0;
      while (env.apb_vif.cycle < start + 10000) begin
        env.apb.read(REG_ENG_STATUS, value);
        if (value[e] && value[8 + e])
          tb_error($sformatf("ENG_STATUS 0x%03h: engine %0d decoding and offline", value[11:0], e));
        if (value[8 + e]) begin
          idle_cycle = env.apb.last_cycle;
          break;
        end
        env.clocks(4);
      end
      if (idle_cycle == 0) begin
        tb_error($sformatf("engine %0d not offline and idle 10000 cycles after ENG_CTRL", e));
        return;
      end
      tb_info($sformatf("engine %0d offline and idle %0d cycles after ENG_CTRL", e,
                        idle_cycle - start));
      access_monitor.watch(e, idle_cycle);
      if (NUM_ENGINES == 1 && mask == env.all_engines())
        access_monitor.watch(access_monitor.ALL, idle_cycle);
    endtask

    task offline_polled(int e, int mask);
      env.engines_offline(mask);
      idle_polled(e, mask, env.apb.last_cycle);
    endtask

    // The engine's payload write is held at AWREADY from its first address
    // request, and the engine is taken offline. OFFLINE_IDLE stays clear until
    // the write is let go.
    task offline_held(int e);
      bit [31:0]   value;
      bit          requested = 0;
      int unsigned start = env.apb_vif.cycle;
      env.axi.hold_aw[3 + e] = 1;
      while (!requested && env.apb_vif.cycle < start + 20000) begin
        @(posedge env.apb_vif.clk);
        requested = env.axi_vif.awvalid === 1'b1 && env.axi_vif.awid == 3 + e;
      end
      if (!requested) begin
        env.axi.hold_aw[3 + e] = 0;
        tb_error($sformatf("engine %0d wrote no payload in 20000 cycles", e));
        return;
      end
      env.engines_offline(1 << e);
      start = env.apb.last_cycle;
      while (env.apb_vif.cycle < start + 4000) begin
        env.apb.read(REG_ENG_STATUS, value);
        if (value[8 + e]) begin
          tb_error($sformatf("ENG_STATUS 0x%03h in cycle %0d: engine %0d offline and idle with its payload write held",
                             value[11:0], env.apb.last_cycle, e));
          break;
        end
        env.clocks(4);
      end
      tb_info($sformatf("engine %0d payload write held for %0d cycles after ENG_CTRL", e,
                        env.apb_vif.cycle - start));
      env.axi.hold_aw[3 + e] = 0;
      idle_polled(e, 1 << e, start);
    endtask

    task online_checked(int e, int mask);
      bit [31:0] value;
      env.apb.read(REG_ENG_STATUS, value);
      if (!value[8 + e] || value[e])
        tb_error($sformatf("ENG_STATUS 0x%03h while engine %0d is offline", value[11:0], e));
      env.engines_offline(mask);
      access_monitor.release_at(e, env.apb.last_cycle);
      access_monitor.release_at(access_monitor.ALL, env.apb.last_cycle);
      env.clocks(4);
      env.apb.read(REG_ENG_STATUS, value);
      if (value[8 + e]) tb_error($sformatf("engine %0d still offline after ENG_CTRL cleared it", e));
    endtask

    virtual task body();
      int unsigned decodes;
      access_monitor = new(env);
      fork
        access_monitor.run();
      join_none
      env.setup_queue(0, 5, dec_ctx(MAX_LIST_LOG2, 0, 0, 1));
      env.setup_queue(1, 5, dec_ctx(1, 1, 1'b1));
      env.setup_queue(2, 4, enc_ctx());
      if (NUM_QUEUES > 3) env.setup_queue(3, 5, dec_ctx(2, 0, 1'b1, 2));
      decoding_bit();

      fork
        feed_plain(0);
        feed_chain(1, 3);
        feed_enc(2);
      join_none
      if (NUM_QUEUES > 3) fork
        feed_chain(3, 9);
      join_none
      env.clocks(4000);

      // offline in mid traffic, and back online
      offline_polled(engine, 1 << engine);
      decodes = env.sb.decodes_ok;
      env.clocks(5000);
      if (NUM_ENGINES > 1 && env.sb.decodes_ok == decodes)
        tb_error("no decode completed on the online engine");
      online_checked(engine, 0);
      env.clocks(3000);

      // offline with a payload write held back
      offline_held(engine);
      env.clocks(2000);
      online_checked(engine, 0);
      env.clocks(2000);

      // a commit on a queue while its jobs may be recalled
      env.commit(0, dec_ctx($urandom_range(MAX_LIST_LOG2, 0), 0, 0, 1));
      offline_polled(0, 1);
      env.commit(1, dec_ctx(MAX_LIST_LOG2, 0, 1'b1));
      env.clocks(4000);
      online_checked(0, 0);
      stop_feed = 1;
      wait (feeders == 0);
    endtask
  endclass

  // ===========================================================================
  // Abort of a queue whose completion stream is stopped
  // ===========================================================================
  class test_abort_cpl_stop extends mrn_test;
    localparam int FAIL_INDEX = 2;
    localparam int WINDOW     = 30000;
    localparam int MIN_DONE   = 3;

    int stop_queue = (NUM_QUEUES > 4) ? 5 : 1;
    int others[3]  = '{0, 2, 3};
    bit stop_feed;

    task feeder(int q);
      while (!stop_feed) begin
        if (q == 2) env.submit(dec_job(q, OP_DEC_UCI, 40, 256, 99.0));
        else env.submit(enc_job(q, (q == 0) ? OP_ENC_DCI : OP_ENC_BCH, (q == 0) ? 40 : 32,
                                (q == 0) ? 216 : 864));
        env.clocks($urandom_range(400, 100));
      end
    endtask

    function int done_between(int q, int unsigned from, int unsigned to);
      int count = 0;
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == q && env.sb.all_jobs[i].done_count > 0 &&
            env.sb.all_jobs[i].done_cycle > from && env.sb.all_jobs[i].done_cycle <= to)
          count++;
      return count;
    endfunction

    function int pending_of(int q);
      int count = 0;
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == q && env.sb.all_jobs[i].done_count == 0) count++;
      return count;
    endfunction

    task expect_status(bit [31:0] value, int field, bit expected, string what);
      if (value[field] != expected)
        tb_error($sformatf("q%0d %s: STATUS 0x%04h, bit %0d expected %0b", stop_queue, what,
                           value[15:0], field, expected));
    endtask

    virtual task body();
      bit [31:0]   value;
      bit [31:0]   old_base = CQ_REGION + RING_STRIDE * stop_queue;
      bit [31:0]   new_base = old_base + 32'h8000;
      bit [6:0]    sq_cons_stopped;
      int          fetched_stopped;
      int unsigned waited = 0;
      int unsigned abort_cycle;
      int unsigned resume_cycle;
      int unsigned mid_cycle;
      mrn_tb_job   stopped_jobs[$];

      env.setup_queue(stop_queue, 6, dec_ctx(0, 0));
      env.setup_queue(0, 4, enc_ctx());
      env.setup_queue(2, 4, dec_ctx(0, 0));
      env.setup_queue(3, 4, enc_ctx());
      env.clear_log();

      // full 64-entry ring, one record write fails
      env.axi.add_err_range(old_base + 16 * FAIL_INDEX, old_base + 16 * FAIL_INDEX + 15,
                            RESP_SLVERR, 1'b0, 1'b1);
      for (int i = 0; i < 64; i++) begin
        mrn_tb_job job = dec_job(stop_queue, OP_DEC_UCI, 40, 512, 99.0);
        job.abort_ok = (i > FAIL_INDEX);
        env.queue_job(job);
        stopped_jobs.push_back(job);
      end
      env.doorbell(stop_queue);
      fork
        feeder(0);
        feeder(2);
        feeder(3);
      join_none

      // stream stopped at the failed record
      do begin
        env.clocks(50);
        waited += 50;
        env.apb.qread(stop_queue, Q_STATUS, value);
      end while (!value[3] && waited < 100000);
      if (!value[3]) tb_error("CPL_STOPPED not set after a failed record write");
      env.clocks(500);
      env.apb.qread(stop_queue, Q_STATUS, value);
      expect_status(value, 1, 1'b1, "after the failed record");
      expect_status(value, 3, 1'b1, "after the failed record");
      env.apb.qread(stop_queue, Q_CQ_PROD, value);
      if (value[6:0] != FAIL_INDEX)
        tb_error($sformatf("CQ_PROD %0d, expected it held at the failed record %0d", value[6:0],
                           FAIL_INDEX));
      env.expect_log(LOG_CPL_WRITE, "record write SLVERR");

      // abort while the stream is stopped
      env.apb.qread(stop_queue, Q_SQ_CONS, value);
      sq_cons_stopped = value[6:0];
      fetched_stopped = env.sb.fetch_next[stop_queue];
      env.apb.qwrite(stop_queue, Q_CMD, CMD_ABORT);
      abort_cycle = env.apb.last_cycle;
      foreach (stopped_jobs[i]) if (!stopped_jobs[i].fetched) stopped_jobs[i].must_abort = 1;
      tb_info($sformatf("abort at cycle %0d with %0d descriptors of q%0d read", abort_cycle,
                        fetched_stopped, stop_queue));

      // other queues keep completing while the abort waits
      env.clocks(WINDOW / 2);
      mid_cycle = env.apb_vif.cycle;
      env.clocks(WINDOW / 2);
      foreach (others[k]) begin
        int q = others[k];
        int first_half = done_between(q, abort_cycle, mid_cycle);
        int second_half = done_between(q, mid_cycle, env.apb_vif.cycle);
        tb_info($sformatf("q%0d: %0d and %0d records in the two halves of the stopped window", q,
                          first_half, second_half));
        if (first_half < MIN_DONE || second_half < MIN_DONE)
          tb_error($sformatf("q%0d stalled while q%0d was aborting with its stream stopped", q,
                             stop_queue));
      end
      env.apb.qread(stop_queue, Q_STATUS, value);
      expect_status(value, 2, 1'b1, "while stopped");
      expect_status(value, 3, 1'b1, "while stopped");
      env.apb.qread(stop_queue, Q_SQ_CONS, value);
      if (value[6:0] != sq_cons_stopped || env.sb.fetch_next[stop_queue] != fetched_stopped)
        tb_error($sformatf("abort read descriptors with the stream stopped (SQ_CONS %0d to %0d)",
                           sq_cons_stopped, value[6:0]));
      env.apb.qread(stop_queue, Q_CQ_PROD, value);
      if (value[6:0] != FAIL_INDEX)
        tb_error($sformatf("CQ_PROD %0d moved while the stream was stopped", value[6:0]));

      // new ring base, then resume rewrites the failed record and the abort ends
      env.axi.allow_write(new_base, 16 * 64);
      env.axi.fill(new_base, 16 * 64, 8'h00);
      env.apb.qwrite(stop_queue, Q_CQ_BASE, new_base);
      env.sb.cq_base[stop_queue] = new_base;
      env.apb.qwrite(stop_queue, Q_CMD, CMD_RESUME);
      resume_cycle = env.apb.last_cycle;
      while (pending_of(stop_queue) > 0 && env.apb_vif.cycle < resume_cycle + 50000)
        env.clocks(10);
      if (pending_of(stop_queue) > 0)
        tb_error($sformatf("%0d jobs of q%0d without a record 50000 cycles after resume",
                           pending_of(stop_queue), stop_queue));
      else tb_info($sformatf("last record of q%0d %0d cycles after resume", stop_queue,
                             env.apb_vif.cycle - resume_cycle));

      // PAUSED and the end of ABORTING may follow the last record by a few cycles.
      for (int poll = 0; poll < 4; poll++) begin
        env.apb.qread(stop_queue, Q_STATUS, value);
        if (value[0] && !value[2]) break;
        env.clocks(2);
      end
      expect_status(value, 0, 1'b1, "after the abort");
      expect_status(value, 2, 1'b0, "after the abort");
      expect_status(value, 3, 1'b0, "after the abort");
      env.apb.qread(stop_queue, Q_SQ_CONS, value);
      if (value[6:0] != env.sq_prod[stop_queue][6:0])
        tb_error($sformatf("SQ_CONS %0d differs from SQ_PROD %0d after the abort", value[6:0],
                           env.sq_prod[stop_queue]));
      env.apb.qread(stop_queue, Q_CQ_PROD, value);
      if (value[6:0] != env.sq_prod[stop_queue][6:0])
        tb_error($sformatf("CQ_PROD %0d, expected %0d after the abort", value[6:0],
                           env.sq_prod[stop_queue]));
      stop_feed = 1;

      // the queue works again after resume
      env.apb.qwrite(stop_queue, Q_CMD, CMD_RESUME);
      repeat (2) env.submit(dec_job(stop_queue, OP_DEC_UCI, 40, 512, 99.0));
    endtask
  endclass

  // ===========================================================================
  // Context SECDED injection
  // ===========================================================================
  class test_ecc_inject extends mrn_test;
    bit [15:0] gen_seen[16];

    task commit_checked(int q, bit [15:0] ctx);
      bit [31:0] value;
      env.commit(q, ctx);
      env.apb.qread(q, Q_GEN, value);
      if (value[15:0] != gen_seen[q] + 16'd1)
        tb_error($sformatf("q%0d GEN %0d after a commit from %0d", q, value[15:0], gen_seen[q]));
      if (value[15:0] != env.sb.current_gen(q))
        tb_error($sformatf("q%0d GEN %0d, %0d commits written", q, value[15:0],
                           env.sb.current_gen(q)));
      gen_seen[q] = value[15:0];
    endtask

    function mrn_tb_job queue_job_of(int q);
      if (q % 2 == 0) return enc_job(q, OP_ENC_DCI, $urandom_range(140, 12), 432);
      return dec_job(q, OP_DEC_UCI, $urandom_range(120, 20), $urandom_range(600, 200), 1.0);
    endfunction

    task background(int skip = -1);
      if (skip != 0)
        env.submit(enc_job(0, (env.sq_prod[0] % 2) ? OP_ENC_BCH : OP_ENC_DCI,
                           (env.sq_prod[0] % 2) ? 32 : 40, (env.sq_prod[0] % 2) ? 864 : 216));
      if (skip != 1)
        env.submit(dec_job(1, OP_DEC_UCI, $urandom_range(100, 20), $urandom_range(500, 150), 2.0));
    endtask

    task check_count(int single, int double, string what);
      bit [31:0] value;
      env.apb.read(REG_ECC_COUNT, value);
      if (value[15:0] != single || value[31:16] != double)
        tb_error($sformatf("%s: ECC_COUNT corrected %0d uncorrectable %0d, expected %0d and %0d",
                           what, value[15:0], value[31:16], single, double));
    endtask

    task inject(bit [21:0] mask);
      bit [31:0] value;
      env.apb.write(REG_ECC_INJECT, mask);
      env.apb.read(REG_ECC_INJECT, value);
      if (value != mask)
        tb_error($sformatf("ECC_INJECT reads 0x%06h before the commit, written 0x%06h", value,
                           mask));
    endtask

    task single(int q, bit [15:0] ctx, int bit_pos);
      bit [31:0] value;
      string     what = $sformatf("q%0d single error on bit %0d", q, bit_pos);
      env.apb.write(REG_ECC_COUNT, 0);
      inject(22'(1) << bit_pos);
      commit_checked(q, ctx);
      env.apb.read(REG_ECC_INJECT, value);
      if (value != 0) tb_error($sformatf("%s: ECC_INJECT reads 0x%06h after the commit", what, value));
      background(q);
      repeat (2) env.submit(queue_job_of(q));
      background(q);
      env.wait_done(100000);
      check_count(2, 0, what);
      env.apb.qread(q, Q_ACTIVE_CTX, value);
      if (value[15:0] != ctx)
        tb_error($sformatf("%s: ACTIVE_CTX 0x%04h, committed 0x%04h", what, value[15:0], ctx));
      env.apb.qread(q, Q_STATUS, value);
      if (value[0]) tb_error($sformatf("%s: queue paused", what));
    endtask

    task double(int q, bit [15:0] ctx, bit [21:0] mask, bit [15:0] clean_ctx);
      bit [31:0] value;
      mrn_tb_job job;
      mrn_tb_job held;
      int        code;
      int        log_q;
      int        info;
      bit [31:0] addr;
      int        entries;
      bit        found = 0;
      string     what = $sformatf("q%0d double error 0x%06h", q, mask);
      env.clear_log();
      env.apb.write(REG_ECC_COUNT, 0);
      inject(mask);
      commit_checked(q, ctx);
      background();
      job = queue_job_of(q);
      job.exp_bad_rule = 3;
      env.submit(job);
      env.wait_done(100000);
      check_count(0, 1, what);
      for (int i = 0; i < 8 && !found; i++) begin
        env.pop_log(code, log_q, info, addr, entries);
        if (entries == 0) break;
        if (code == LOG_ECC_DOUBLE) begin
          found = 1;
          if (log_q != q) tb_error($sformatf("%s: ECC_DOUBLE entry names queue %0d", what, log_q));
        end
      end
      if (!found) tb_error($sformatf("%s: no ECC_DOUBLE log entry", what));
      env.apb.qread(q, Q_STATUS, value);
      if (!value[0]) tb_error($sformatf("%s: queue not paused", what));

      // nothing fetched while paused
      held = queue_job_of(q);
      env.submit(held);
      background();
      env.clocks(3000);
      if (held.fetched) tb_error($sformatf("%s: descriptor fetched from a paused queue", what));

      // clean commit, then resume
      commit_checked(q, clean_ctx);
      env.apb.qwrite(q, Q_CMD, CMD_RESUME);
      repeat (2) env.submit(queue_job_of(q));
      env.wait_done(100000);
      check_count(0, 1, $sformatf("%s, after the clean commit", what));
      env.apb.qread(q, Q_ACTIVE_CTX, value);
      if (value[15:0] != clean_ctx)
        tb_error($sformatf("%s: ACTIVE_CTX 0x%04h after the clean commit 0x%04h", what,
                           value[15:0], clean_ctx));
      env.apb.qread(q, Q_STATUS, value);
      if (value[0]) tb_error($sformatf("%s: queue still paused after resume", what));
    endtask

    virtual task body();
      bit [31:0] value;
      env.setup_queue(0, 5, enc_ctx(1));
      env.setup_queue(1, 5, dec_ctx(0, 0));
      env.setup_queue(2, 4, enc_ctx(0, 0));
      env.setup_queue(3, 4, dec_ctx(0, 1));
      for (int q = 0; q < 4; q++) begin
        env.apb.qread(q, Q_GEN, value);
        gen_seen[q] = value[15:0];
      end

      // single errors on data and check bits
      single(2, enc_ctx(2, 1), 0);
      single(2, enc_ctx(3, 0), 7);
      single(2, 16'hF800 | enc_ctx(1, 1), 15);
      single(2, enc_ctx(0, 1), 16);
      single(2, enc_ctx(1, 0), 21);
      single(3, dec_ctx(0, 2), 3);
      single(3, dec_ctx(0, 1), 1);
      single(3, dec_ctx(0, 3, 0, 2), 18);

      // The injection follows the next commit of any queue, here a background one.
      single(0, enc_ctx(2), 8);
      commit_checked(0, enc_ctx(1));

      // double errors, data, data and check, check
      double(2, enc_ctx(1, 0), 22'h00_0003, enc_ctx(2, 0));
      double(3, dec_ctx(0, 1), 22'h02_0010, dec_ctx(0, 2));
      double(2, enc_ctx(3, 1), 22'h30_0000, enc_ctx(0, 0));

      // clean traffic at the end
      repeat (3) begin
        background();
        env.submit(queue_job_of(2));
        env.submit(queue_job_of(3));
      end
    endtask
  endclass

  // ===========================================================================
  // Commit isolation, the same traffic with and without commits
  // ===========================================================================
  class test_commit_isolation extends mrn_test;
    localparam int COMMIT_Q   = 3;
    localparam int JOBS_EACH  = 14;
    localparam int LIMIT      = 16;

    mrn_tb_job       plan[$];
    bit              stop_commits;
    bit              commits_done;
    int unsigned     commit_count;
    int unsigned     replay_seed;
    mrn_desc_monitor monitor;
    int              offsets[int];
    int              aims;

    function bit [15:0] ctx_of(int q);
      case (q)
        0:       return enc_ctx(1);
        1:       return dec_ctx(0, 0, 0, 2);
        2:       return enc_ctx(0, 1);
        default: return dec_ctx(0, 1, 0, 1);
      endcase
    endfunction


    function void make_plan();
      for (int n = 0; n < JOBS_EACH; n++)
        for (int q = 0; q < 4; q++) begin
          mrn_tb_job job;
          case (q)
            0: job = enc_job(q, (n % 3 == 0) ? OP_ENC_BCH : OP_ENC_DCI, (n % 3 == 0) ? 32 :
                             $urandom_range(140, 12), 864);
            1: job = dec_job(q, OP_DEC_UCI, $urandom_range(120, 20), $urandom_range(700, 200), 2.0);
            2: job = enc_job(q, OP_ENC_UCI, $urandom_range(300, 20), $urandom_range(1500, 400));
            default: job = dec_job(q, OP_DEC_DCI, $urandom_range(100, 20), 432, 1.0);
          endcase
          job.in_offset = $urandom_range(15, 0);
          plan.push_back(job);
        end
    endfunction

    function bit [15:0] neutral_ctx();
      bit [15:0] ctx = ctx_of(COMMIT_Q);
      ctx[15:11] = 5'(commit_count);
      ctx[10:9]  = 2'(commit_count % IRQ_GROUPS);
      return ctx;
    endfunction

    function int hits(int offset);
      return offsets.exists(offset) ? offsets[offset] : 0;
    endfunction

    // A commit every 20 cycles, except that a planned descriptor read of the
    // queue gets a commit aimed one cycle before its capture boundary, at it or
    // one cycle after it, the hardest first. The offset reached is measured from
    // the real last beat.
    task committer();
      int aim_order[] = '{-1, 0, -1, 1};
      aims         = 0;
      commits_done = 0;
      env.apb.qwrite(COMMIT_Q, Q_SHADOW_CTX, neutral_ctx());
      while (!stop_commits) begin
        int unsigned wait_start = env.apb_vif.cycle;
        int unsigned last_beat;
        int          queue;
        bit          due    = 0;
        bit          placed = 0;
        while (env.apb_vif.cycle < wait_start + 20 && !due) begin
          @(posedge env.apb_vif.clk);
          due = desc_planned(COMMIT_Q, queue, last_beat);
        end
        if (due) begin
          int          done   = monitor.done_count[COMMIT_Q];
          int          offset = COMMIT_BOUNDARY + aim_order[aims % aim_order.size()];
          int unsigned commit_cycle;
          commit_aimed(COMMIT_Q, last_beat, offset, placed);
          if (placed) begin
            aims++;
            commit_cycle = env.apb.last_cycle;
            while (monitor.done_count[COMMIT_Q] == done && !stop_commits)
              @(posedge env.apb_vif.clk);
            offset = int'(commit_cycle) - int'(monitor.last_beat[COMMIT_Q]);
            offsets[offset] = hits(offset) + 1;
          end
        end
        if (!placed) env.apb.qwrite(COMMIT_Q, Q_CMD, CMD_COMMIT);
        commit_count++;
        env.apb.qwrite(COMMIT_Q, Q_SHADOW_CTX, neutral_ctx());
      end
      commits_done = 1;
    endtask

    task replay(bit with_commits, output mrn_tb_job jobs[$], output int unsigned start);
      reset_dut();
      env.axi.replay_start(replay_seed);
      start = env.apb_vif.cycle;
      env.data_next = DATA_REGION;
      for (int q = 0; q < 4; q++) env.setup_queue(q, 5, ctx_of(q));
      foreach (plan[i]) begin
        mrn_tb_job job = plan[i].clone();
        env.queue_job(job);
        jobs.push_back(job);
      end
      ring_all();
      stop_commits = 0;
      if (with_commits) fork
        committer();
      join_none
      env.wait_done(400000);
      stop_commits = 1;
      if (with_commits) wait (commits_done);
      env.sb.final_check();
    endtask

    virtual task body();
      mrn_tb_job   quiet[$];
      mrn_tb_job   busy[$];
      int unsigned quiet_start;
      int unsigned busy_start;
      int          worst = -1000000;
      int          best  = 1000000;
      int          compared = 0;
      int unsigned gens_before;
      replay_seed = $urandom;
      env.axi.latency   = 40;
      env.axi.b_latency = 20;
      env.axi.set_backpressure(4, 30);
      env.axi.desc_lead = 6;
      monitor = new(env);
      fork
        monitor.run();
      join_none
      make_plan();
      replay(1'b0, quiet, quiet_start);
      gens_before = env.sb.gens_checked[COMMIT_Q];
      replay(1'b1, busy, busy_start);
      foreach (quiet[i]) begin
        int delta;
        if (quiet[i].q == COMMIT_Q) continue;
        if (quiet[i].done_count != 1 || busy[i].done_count != 1) begin
          tb_error($sformatf("%s: no record in one of the runs", quiet[i].name()));
          continue;
        end
        delta = int'(busy[i].done_cycle - busy_start) - int'(quiet[i].done_cycle - quiet_start);
        compared++;
        if (delta > worst) worst = delta;
        if (delta < best) best = delta;
        if (delta > LIMIT)
          tb_error($sformatf("%s: completes %0d cycles later with commits on q%0d",
                             quiet[i].name(), delta, COMMIT_Q));
      end
      tb_info($sformatf("%0d commits on q%0d, %0d jobs of other queues compared, delta %0d to %0d",
                        commit_count, COMMIT_Q, compared, best, worst));
      tb_info($sformatf("%0d commits aimed on q%0d, at the boundary - 1, at it and + 1: %0d, %0d, %0d",
                        aims, COMMIT_Q, hits(COMMIT_BOUNDARY - 1), hits(COMMIT_BOUNDARY),
                        hits(COMMIT_BOUNDARY + 1)));
      tb_info($sformatf("%0d captured generations of q%0d checked with commits",
                        env.sb.gens_checked[COMMIT_Q] - gens_before, COMMIT_Q));
      for (int side = -1; side <= 1; side++)
        if (hits(COMMIT_BOUNDARY + side) == 0)
          tb_error($sformatf("no commit landed at boundary %0d of a q%0d capture", side, COMMIT_Q));
      $display("MEASURE commit isolation max delta %0d cycles", worst);
    endtask
  endclass

  // ===========================================================================
  // Completion interrupts, error interrupt and the error log
  // ===========================================================================
  class test_irq extends mrn_test;
    localparam bit [31:0] ERR_BIT = 32'h0001_0000;

    function bit [31:0] group_mask();
      return (32'd1 << IRQ_GROUPS) - 1;
    endfunction

    // The lines are given four cycles to follow a change of status or enable.
    task check_lines(bit [31:0] exp_groups, bit exp_err, string what);
      env.clocks(4);
      if (32'(env.apb_vif.irq) != exp_groups || env.apb_vif.irq_err !== exp_err)
        tb_error($sformatf("%s: irq_o 0x%0h irq_err_o %0b, expected 0x%0h and %0b", what,
                           env.apb_vif.irq, env.apb_vif.irq_err, exp_groups, exp_err));
    endtask

    task check_status(bit [31:0] expected, string what);
      bit [31:0] value;
      env.apb.read(REG_IRQ_STATUS, value);
      if ((value & (group_mask() | ERR_BIT)) != expected)
        tb_error($sformatf("%s: IRQ_STATUS 0x%05h, expected 0x%05h", what, value, expected));
    endtask

    // The line must stay low until the record has its write response.
    task run_job(int q, int group, bit enabled);
      mrn_tb_job   job = enc_job(q, OP_ENC_DCI, 40, 216);
      int unsigned waited = 0;
      int unsigned rise = 0;
      string       what = $sformatf("q%0d group %0d", q, group);
      env.submit(job);
      while (job.done_count == 0 && waited < 20000) begin
        @(posedge env.apb_vif.clk);
        waited++;
        if (env.apb_vif.irq[group] !== 1'b0)
          tb_error($sformatf("%s: irq_o set before the record's write response", what));
      end
      if (job.done_count == 0) begin
        tb_error($sformatf("%s: no record", what));
        return;
      end
      if (enabled) begin
        while (env.apb_vif.irq[group] !== 1'b1 && rise < 8) begin
          @(posedge env.apb_vif.clk);
          rise++;
        end
        if (env.apb_vif.irq[group] !== 1'b1)
          tb_error($sformatf("%s: irq_o not set within 8 cycles of the record", what));
        else tb_info($sformatf("%s: irq_o set %0d cycles after the record's write response", what,
                               env.apb_vif.cycle - job.done_cycle));
      end else begin
        env.clocks(8);
      end
      check_status(32'd1 << group, what);
    endtask

    task refuse_doorbell(int q, int step, string what);
      bit err;
      env.apb.write_err(QREG_BASE + QREG_STRIDE * q + Q_SQ_PROD, (env.sq_prod[q] + step) % 128, err);
      if (err) tb_error($sformatf("%s: refused doorbell asserted PSLVERR", what));
    endtask

    virtual task body();
      bit [31:0] value;
      int        code;
      int        log_q;
      int        info;
      bit [31:0] addr;
      int        entries;
      for (int g = 0; g < IRQ_GROUPS; g++) env.setup_queue(g, 3, enc_ctx(0, g));
      env.clear_log();
      env.apb.write(REG_IRQ_ENABLE, 0);
      env.apb.write(REG_IRQ_STATUS, group_mask() | ERR_BIT);
      check_status(0, "after clearing");
      check_lines(0, 0, "after clearing");

      // one record a group, then W1C
      env.apb.write(REG_IRQ_ENABLE, group_mask() | ERR_BIT);
      env.apb.read(REG_IRQ_ENABLE, value);
      if (value != (group_mask() | ERR_BIT)) tb_error($sformatf("IRQ_ENABLE reads 0x%05h", value));
      for (int g = 0; g < IRQ_GROUPS; g++) begin
        run_job(g, g, 1'b1);
        check_lines(32'd1 << g, 0, $sformatf("group %0d pending", g));
        env.apb.write(REG_IRQ_STATUS, group_mask() & ~(32'd1 << g));
        check_status(32'd1 << g, $sformatf("group %0d after W1C of other bits", g));
        env.apb.write(REG_IRQ_STATUS, 32'd1 << g);
        check_status(0, $sformatf("group %0d after W1C", g));
        check_lines(0, 0, $sformatf("group %0d after W1C", g));
      end

      // IRQ_ENABLE masks the line, not the pending bit
      env.apb.write(REG_IRQ_ENABLE, ERR_BIT);
      run_job(IRQ_GROUPS - 1, IRQ_GROUPS - 1, 1'b0);
      check_lines(0, 0, "group masked");
      env.apb.write(REG_IRQ_ENABLE, group_mask() | ERR_BIT);
      check_lines(32'd1 << (IRQ_GROUPS - 1), 0, "group enabled while pending");
      env.apb.write(REG_IRQ_STATUS, group_mask());

      // the group comes from the captured context
      env.commit(0, enc_ctx(0, IRQ_GROUPS - 1));
      run_job(0, IRQ_GROUPS - 1, 1'b1);
      env.apb.write(REG_IRQ_STATUS, group_mask());
      env.commit(0, enc_ctx(0, 0));
      run_job(0, 0, 1'b1);
      env.apb.write(REG_IRQ_STATUS, group_mask());
      check_lines(0, 0, "groups cleared");

      // error interrupt on a refused doorbell, enabled and masked
      refuse_doorbell(0, 9, "error interrupt");
      env.clocks(4);
      check_status(ERR_BIT, "refused doorbell");
      check_lines(0, 1, "refused doorbell");
      env.apb.write(REG_IRQ_STATUS, ERR_BIT);
      check_status(0, "error W1C");
      check_lines(0, 0, "error W1C");
      env.apb.write(REG_IRQ_ENABLE, group_mask());
      refuse_doorbell(0, 10, "masked error interrupt");
      env.clocks(4);
      check_status(ERR_BIT, "masked refused doorbell");
      check_lines(0, 0, "masked refused doorbell");
      env.apb.write(REG_IRQ_ENABLE, group_mask() | ERR_BIT);
      check_lines(0, 1, "error enabled while pending");
      env.apb.write(REG_IRQ_STATUS, ERR_BIT);
      env.clear_log();

      // ten refused doorbells against an eight-entry log
      for (int i = 0; i < 10; i++) refuse_doorbell(0, 9 + i, "log fill");
      env.apb.read(REG_LOG_STATUS, value);
      if (value[3:0] != 8 || !value[8])
        tb_error($sformatf("LOG_STATUS 0x%03h after ten entries, expected 8 held and overflow",
                           value));
      for (int i = 0; i < 8; i++) begin
        env.pop_log(code, log_q, info, addr, entries);
        if (entries != 8 - i || code != LOG_DOORBELL || log_q != 0 ||
            info != (env.sq_prod[0] + 9 + i) % 128)
          tb_error($sformatf("log entry %0d: %0d held, code %0d queue %0d info %0d", i, entries,
                             code, log_q, info));
      end
      env.apb.read(REG_LOG_STATUS, value);
      if (value[3:0] != 0 || !value[8])
        tb_error($sformatf("LOG_STATUS 0x%03h after eight pops, expected empty with overflow",
                           value));
      env.apb.write(REG_LOG_STATUS, 32'h100);
      env.apb.read(REG_LOG_STATUS, value);
      if (value[8]) tb_error("overflow flag not cleared");
      env.apb.write(REG_IRQ_STATUS, ERR_BIT);
      check_lines(0, 0, "end of log test");
      env.apb.qwrite(0, Q_CMD, CMD_CLR_DBREF);

      // traffic on every group afterwards
      for (int g = 0; g < IRQ_GROUPS; g++) repeat (3) env.submit(enc_job(g, OP_ENC_BCH, 32, 864));
    endtask
  endclass

  // ===========================================================================
  // Doorbell rule at 64 entries and CQ_CONS refusal
  // ===========================================================================
  class test_doorbell_s64 extends mrn_test;
    task fill(int count);
      repeat (count) env.queue_job(enc_job(0, OP_ENC_DCI, 24, 108));
    endtask

    task expect_sq_prod(int expected, string what);
      bit [31:0] value;
      env.apb.qread(0, Q_SQ_PROD, value);
      if (value[6:0] != expected[6:0])
        tb_error($sformatf("%s: SQ_PROD %0d, expected %0d", what, value[6:0], expected));
    endtask

    task expect_refused(int value_written, string what);
      bit [31:0] value;
      bit        err;
      bit        found = 0;
      int        code;
      int        log_q;
      int        info;
      bit [31:0] addr;
      int        entries;
      env.clear_log();
      env.apb.write_err(QREG_BASE + Q_SQ_PROD, value_written, err);
      if (err) tb_error($sformatf("%s: refused doorbell asserted PSLVERR", what));
      expect_sq_prod(env.sq_prod[0], what);
      env.apb.qread(0, Q_STATUS, value);
      if (!value[4]) tb_error($sformatf("%s: DB_REFUSED not set", what));
      for (int i = 0; i < 8 && !found; i++) begin
        env.pop_log(code, log_q, info, addr, entries);
        if (entries == 0) break;
        if (code == LOG_DOORBELL) begin
          found = 1;
          if (log_q != 0 || info != value_written)
            tb_error($sformatf("%s: DOORBELL entry queue %0d info %0d", what, log_q, info));
        end
      end
      if (!found) tb_error($sformatf("%s: no DOORBELL log entry", what));
      env.apb.qwrite(0, Q_CMD, CMD_CLR_DBREF);
    endtask

    task expect_no_refusal(int value_written, string what);
      bit [31:0] value;
      bit        err;
      env.clear_log();
      env.apb.write_err(QREG_BASE + Q_SQ_PROD, value_written, err);
      if (err) tb_error($sformatf("%s: doorbell asserted PSLVERR", what));
      expect_sq_prod(value_written, what);
      env.apb.qread(0, Q_STATUS, value);
      if (value[4]) tb_error($sformatf("%s: DB_REFUSED set", what));
      env.apb.read(REG_LOG_STATUS, value);
      if (value[3:0] != 0) tb_error($sformatf("%s: %0d error log entries", what, value[3:0]));
    endtask

    task expect_accepted(string what);
      bit [31:0] value;
      env.doorbell(0);
      expect_sq_prod(env.sq_prod[0], what);
      env.apb.qread(0, Q_STATUS, value);
      if (value[4]) tb_error($sformatf("%s: DB_REFUSED set", what));
    endtask

    task cq_cons(int value_written, bit refuse, string what);
      bit [31:0] value;
      bit        err;
      env.apb.write_err(QREG_BASE + Q_CQ_CONS, value_written, err);
      if (err != refuse)
        tb_error($sformatf("%s: CQ_CONS write of %0d %s PSLVERR", what, value_written,
                           err ? "got" : "did not get"));
      if (!refuse) env.cq_cons[0] = value_written % 128;
      env.apb.qread(0, Q_CQ_CONS, value);
      if (value[6:0] != env.cq_cons[0][6:0])
        tb_error($sformatf("%s: CQ_CONS reads %0d, expected %0d", what, value[6:0],
                           env.cq_cons[0]));
    endtask

    virtual task body();
      env.setup_queue(0, 6, enc_ctx());
      env.poll_on = 0;

      // one step of 64 fills the ring
      fill(64);
      expect_accepted("step of 64 into an empty ring");
      expect_refused(0, "step of 64 from a full ring");
      expect_refused(65, "step of 1 from a full ring");
      expect_no_refusal(64, "step of 0 on a full ring");
      env.wait_done(100000);
      expect_refused(0, "step of 64 with 64 records unconsumed");
      expect_refused(63, "step of 127 with 64 records unconsumed");

      // CQ_CONS past CQ_PROD
      cq_cons(65, 1, "one past CQ_PROD");
      cq_cons(127, 1, "far past CQ_PROD");
      cq_cons(64, 0, "step of 64 to CQ_PROD");
      cq_cons(65, 1, "one past CQ_PROD after consuming");

      // full step of 64 again, across the index wrap
      fill(64);
      expect_accepted("step of 64 to index 0");
      env.wait_done(100000);
      cq_cons(96, 0, "partial consume");
      fill(32);
      expect_accepted("step of 32 with 32 unconsumed");
      expect_refused(33, "step of 1 beyond the free space");
      env.wait_done(100000);
      cq_cons(33, 1, "one past CQ_PROD after the wrap");
      cq_cons(32, 0, "consume to CQ_PROD");

      // single steps
      for (int i = 0; i < 6; i++) begin
        fill(1);
        expect_accepted("step of 1");
      end
      env.poll_on = 1;
    endtask
  endclass

  // ===========================================================================
  // Round robin of completion records between queues
  // ===========================================================================
  typedef struct {
    bit [31:0]   addr;
    int          beats;
    int unsigned cycle;
  } data_write_t;

  class mrn_record_monitor extends mrn_tb_listener;
    mrn_tb_listener next;
    mrn_tb_sb       sb;
    data_write_t     data_b[$];
    int unsigned    record_aw[16][$];

    virtual function void on_apb_write(bit [11:0] addr, bit [31:0] data, bit err,
                                       int unsigned cycle);
      next.on_apb_write(addr, data, err, cycle);
    endfunction

    virtual function void on_ar(int id, bit [31:0] addr, int beats, int unsigned cycle);
      next.on_ar(id, addr, beats, cycle);
    endfunction

    virtual function void on_r_last(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                                    int unsigned cycle);
      next.on_r_last(id, addr, beats, resp, cycle);
    endfunction

    virtual function void on_aw(int id, bit [31:0] addr, int beats, int unsigned cycle);
      if (id == 0) begin
        int q = sb.queue_of_cq(addr);
        if (q >= 0) record_aw[q].push_back(cycle);
      end
      next.on_aw(id, addr, beats, cycle);
    endfunction

    virtual function void on_b(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                               int unsigned cycle);
      if (id != 0) begin
        data_write_t write;
        write.addr  = addr;
        write.beats = beats;
        write.cycle = cycle;
        data_b.push_back(write);
      end
      next.on_b(id, addr, beats, resp, cycle);
    endfunction

    function int unsigned data_done(mrn_tb_job job);
      int unsigned last = 0;
      foreach (data_b[i]) begin
        bit [31:0] hi = data_b[i].addr + 16 * data_b[i].beats - 1;
        if (data_b[i].addr <= job.out_addr + job.out_bytes() - 1 && hi >= job.out_addr &&
            data_b[i].cycle > last)
          last = data_b[i].cycle;
      end
      return last;
    endfunction
  endclass

  class test_cpl_rr extends mrn_test;
    localparam int SLACK     = 32;
    localparam int JOBS_EACH = 24;

    virtual task body();
      mrn_record_monitor monitor = new();
      mrn_tb_job         jobs[16][$];
      int                nq = (NUM_QUEUES > 6) ? 6 : NUM_QUEUES;
      int                worst = 0;
      int                contended = 0;
      monitor.next = env.sb;
      monitor.sb   = env.sb;
      env.axi.listener  = monitor;
      env.axi.latency   = 20;
      env.axi.b_latency = 30;
      env.axi.set_backpressure(100, 10);
      for (int q = 0; q < nq; q++) env.setup_queue(q, 5, enc_ctx(q % 4));
      for (int n = 0; n < JOBS_EACH; n++)
        for (int q = 0; q < nq; q++) begin
          mrn_tb_job job = enc_job(q, (n % 2) ? OP_ENC_BCH : OP_ENC_DCI, (n % 2) ? 32 : 24,
                                   (n % 2) ? 864 : 108);
          env.queue_job(job);
          jobs[q].push_back(job);
        end
      // Record responses are held at first, so every queue builds a backlog.
      env.axi.hold_b[0] = 1;
      ring_all();
      env.clocks(6000);
      env.axi.hold_b[0] = 0;
      env.wait_done(400000);

      // A record is ready once its data and the queue's previous record have responses.
      for (int p = 0; p < nq; p++) begin
        if (monitor.record_aw[p].size() != jobs[p].size()) begin
          tb_error($sformatf("q%0d: %0d record writes for %0d jobs", p, monitor.record_aw[p].size(),
                             jobs[p].size()));
          continue;
        end
        for (int k = 0; k < jobs[p].size(); k++) begin
          int unsigned ready = monitor.data_done(jobs[p][k]);
          int unsigned issue = monitor.record_aw[p][k];
          if (k > 0 && jobs[p][k - 1].done_cycle > ready) ready = jobs[p][k - 1].done_cycle;
          ready += SLACK;
          if (ready >= issue) continue;
          contended++;
          for (int q = 0; q < nq; q++) begin
            int ahead = 0;
            if (q == p) continue;
            for (int j = 0; j < monitor.record_aw[q].size(); j++)
              if (monitor.record_aw[q][j] > ready && monitor.record_aw[q][j] < issue) ahead++;
            if (ahead > worst) worst = ahead;
            if (ahead > 1)
              tb_error($sformatf("%s: record waited from cycle %0d to %0d behind %0d records of q%0d",
                                 jobs[p][k].name(), ready, issue, ahead, q));
          end
        end
      end
      tb_info($sformatf("%0d records waited more than %0d cycles after ready, at most %0d records of one other queue went first",
                        contended, SLACK, worst));
      if (contended == 0) tb_error("no record ever waited, so the round robin was not exercised");
    endtask
  endclass

  // ===========================================================================
  // Combining corner cases, one buffer each
  // ===========================================================================
  class test_comb_cases extends mrn_test;
    bit hold_on;

    function bit record_comb_valid(mrn_tb_job job);
      bit [31:0] addr = env.sb.cq_base[job.q] + 16 * (job.idx % (1 << env.sb.ring_log2[job.q]));
      bit [31:0] word = env.axi.peek32(addr);
      return word[19];
    endfunction

    // status and COMB_VALID straight from the specification
    function void expect_record(mrn_tb_job job, int exp_status, bit exp_valid, string what);
      bit seen_valid;
      if (job.done_count != 1) begin
        tb_error($sformatf("%s: %s has %0d records", job.name(), what, job.done_count));
        return;
      end
      seen_valid = record_comb_valid(job);
      if (exp_status >= 0 && job.status_seen != exp_status)
        tb_error($sformatf("%s: %s status expected %0d seen %0d", job.name(), what, exp_status,
                           job.status_seen));
      if (seen_valid != exp_valid)
        tb_error($sformatf("%s: %s COMB_VALID expected %0d seen %0d", job.name(), what,
                           exp_valid, seen_valid));
    endfunction

    function mrn_tb_job comb_job(int buf_index, int a_len, int e_len, bit first, bit last,
                                 real es_n0_db = 2.0);
      mrn_tb_job job = dec_job(0, OP_DEC_UCI, a_len, e_len, es_n0_db);
      job.comb_buf   = buf_index;
      job.comb_first = first;
      job.comb_last  = last;
      return job;
    endfunction

    task run_job(mrn_tb_job job);
      env.submit(job);
      env.wait_done(100000);
    endtask

    // COMB_INV is only written while the buffer has no owner, so the model clears its copy too.
    task invalidate(int buf_index);
      env.apb.write(REG_COMB_INV, buf_index);
      env.clocks(4);
      env.sb.comb[buf_index].valid = 0;
    endtask

    virtual task body();
      mrn_tb_job job;
      mrn_tb_job chain[4];
      env.setup_queue(0, 6, dec_ctx(0, 0, 1'b1));
      env.setup_queue(1, 6, dec_ctx(0, 0));
      env.clear_log();

      // start without COMB_FIRST, unused buffer
      job = comb_job(1, 40, 512, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "first job without COMB_FIRST");
      job = comb_job(1, 40, 512, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "second repetition");
      job = comb_job(1, 117, 1024, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, ST_BAD_DESC, 1'b1, "other sizes");
      env.expect_log(LOG_BAD_DESC, "rule 8 after a start without COMB_FIRST");
      job = comb_job(1, 40, 512, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "repetition after the BAD_DESC job");

      // start without COMB_FIRST, invalidated buffer
      job = comb_job(2, 117, 1024, 1'b1, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "sequence before COMB_INV");
      invalidate(2);
      job = comb_job(2, 40, 512, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "new sizes after COMB_INV");
      job = comb_job(2, 40, 512, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "repetition after COMB_INV");
      job = comb_job(2, 117, 1024, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, ST_BAD_DESC, 1'b1, "old sizes after COMB_INV");
      env.expect_log(LOG_BAD_DESC, "rule 8 after COMB_INV");
      job = comb_job(2, 40, 512, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "repetition after the BAD_DESC job");

      // COMB_FIRST job failing on its LLR read
      job = comb_job(3, 117, 1024, 1'b1, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "sequence before the failing first");
      job = comb_job(3, 117, 1024, 1'b1, 1'b0);
      env.queue_job(job);
      job.exp_axi_err = 1;
      env.axi.add_err_range(job.in_addr, job.in_addr + 3, RESP_SLVERR, 1'b1, 1'b0);
      env.doorbell(0);
      env.wait_done(100000);
      void'(env.axi.err_ranges.pop_back());
      expect_record(job, ST_AXI_ERR, 1'b0, "failing COMB_FIRST");
      env.expect_log(LOG_AXI_READ, "LLR read SLVERR of a COMB_FIRST job");
      // The scoreboard keeps contents-valid after an AXI_ERR, so the rule for a failed first is applied here.
      env.sb.comb[3].valid = 0;
      job = comb_job(3, 117, 1024, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "repetition after the failed first");

      // COMB_INV on a buffer without owner
      job = comb_job(4, 117, 1024, 1'b1, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "sequence before COMB_INV");
      invalidate(4);
      job = comb_job(4, 117, 1024, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "repetition after COMB_INV");

      // N = 32 chain, write-back responses held
      if (n_log_of(OP_DEC_UCI, 14, 26) != 5) tb_error("chain sizes do not give N = 32");
      hold_on = 1;
      fork
        while (hold_on) begin
          env.axi.hold_b[1] = 1;
          env.clocks(1500);
          env.axi.hold_b[1] = 0;
          env.clocks(30);
        end
      join_none
      foreach (chain[rep]) begin
        chain[rep] = comb_job(6, 14, 26, rep == 0, rep == 3, 0.0);
        env.queue_job(chain[rep]);
      end
      env.doorbell(0);
      env.wait_done(200000);
      hold_on = 0;
      env.clocks(1600);
      foreach (chain[rep]) expect_record(chain[rep], -1, rep != 3, "N = 32 chain");

      // SLVERR on a combining write-back
      job = comb_job(8, 117, 1024, 1'b1, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "sequence before the failed write-back");
      job = comb_job(8, 117, 1024, 1'b0, 1'b0);
      begin
        bit [31:0] other = COMB_REGION + 2048 * 8 + 1024 * (1 - env.sb.comb[8].slot);
        env.queue_job(job);
        job.exp_axi_err = 1;
        env.axi.add_err_range(other, other + 15, RESP_SLVERR, 1'b0, 1'b1);
        env.doorbell(0);
        env.wait_done(100000);
        void'(env.axi.err_ranges.pop_back());
      end
      expect_record(job, ST_AXI_ERR, 1'b1, "failed write-back");
      env.expect_log(LOG_AXI_WRITE, "combining write-back SLVERR");
      job = comb_job(8, 117, 1024, 1'b0, 1'b0);
      run_job(job);
      expect_record(job, -1, 1'b1, "repetition after the failed write-back");
      job = comb_job(8, 117, 1024, 1'b0, 1'b1);
      run_job(job);
      expect_record(job, -1, 1'b0, "last repetition");
      for (int i = 0; i < 8; i++) env.submit(dec_job(1, OP_DEC_UCI, 117, 1024, 4.0));
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_test_select(string name);
    case (name)
      "enc_dci":       begin test_enc_dci       t = new(); return t; end
      "enc_bch":       begin test_enc_bch       t = new(); return t; end
      "enc_uci":       begin test_enc_uci       t = new(); return t; end
      "dec_l1":        begin test_dec_l1        t = new(); return t; end
      "dec_alt_n":     begin test_dec_alt_n     t = new(); return t; end
      "dec_alt_l":     begin test_dec_alt_l     t = new(); return t; end
      "dec_dci_rnti":  begin test_dec_dci_rnti  t = new(); return t; end
      "crc_fail":      begin test_crc_fail      t = new(); return t; end
      "dec_list":      begin test_dec_list      t = new(); return t; end
      "axi_err_data":  begin test_axi_err_data  t = new(); return t; end
      "desc_axi_err":  begin test_desc_axi_err  t = new(); return t; end
      "ring_wrap":     begin test_ring_wrap     t = new(); return t; end
      "priority_age":  begin test_priority_age  t = new(); return t; end
      "cpl_err":       begin test_cpl_err       t = new(); return t; end
      "gen_capture":   begin test_gen_capture   t = new(); return t; end
      "bad_desc":      begin test_bad_desc      t = new(); return t; end
      "unaligned":     begin test_unaligned     t = new(); return t; end
      "outstanding":   begin test_outstanding   t = new(); return t; end
      "reset_mid":     begin test_reset_mid     t = new(); return t; end
      "random_mix":    begin test_random_mix    t = new(); return t; end
      "rand_init":     begin test_rand_init     t = new(); return t; end
      "throughput":    begin test_throughput    t = new(); return t; end
      "enc_rate":      begin test_enc_rate      t = new(); return t; end
      "occupancy":     begin test_occupancy     t = new(); return t; end
      "comb_chain":    begin test_comb_chain    t = new(); return t; end
      "abort":         begin test_abort         t = new(); return t; end
      "abort_cpl_stop": begin test_abort_cpl_stop t = new(); return t; end
      "eng_offline":   begin test_eng_offline   t = new(); return t; end
      "ecc_inject":    begin test_ecc_inject    t = new(); return t; end
      "commit_isolation": begin test_commit_isolation t = new(); return t; end
      "irq":           begin test_irq           t = new(); return t; end
      "doorbell_s64":  begin test_doorbell_s64  t = new(); return t; end
      "cpl_rr":        begin test_cpl_rr        t = new(); return t; end
      "comb_cases":    begin test_comb_cases    t = new(); return t; end
      default:         return null;
    endcase
  endfunction

endpackage
