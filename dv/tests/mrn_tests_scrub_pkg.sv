// =============================================================================
// mrn_tests_scrub_pkg.sv
// Context scrubber and upset register tests
// =============================================================================

package mrn_tests_scrub_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;

  localparam bit [11:0] REG_SCRUB_PERIOD = 12'h060;
  localparam bit [11:0] REG_SCRUB_COUNT  = 12'h064;
  localparam bit [11:0] REG_UPSET_STATUS = 12'h068;
  localparam bit [11:0] REG_STAT_UPSET   = 12'hC4C;
  localparam bit [11:0] REG_STAT_CLEAR   = 12'hC80;

  localparam int        LOG_SCRUB        = 7;
  localparam bit [31:0] ERROR_IRQ        = 32'h0001_0000;

  // ===========================================================================
  // Register block model on the APB traffic
  // ===========================================================================
  typedef struct {
    bit [11:0]   addr;
    bit [31:0]   data;
    int unsigned cycle;
    string       what;
  } read_check_t;

  // Reads are checked CHECK_LAG cycles after they complete, once every capture
  // that can still change the prediction has reached the model.
  class mrn_csr_monitor extends mrn_tb_listener;
    localparam int CHECK_LAG   = 64;
    localparam int COUNT_SLACK = 16;

    mrn_tb_env   env;
    bit [15:0]   shadow[16];
    read_check_t checks[$];
    string       what = "";
    int unsigned checked;
    int unsigned skipped;

    // captures handed to the model, by position in the scoreboard's job list
    bit          pushed[int];
    int unsigned capture_cycles[$];

    // rising edges of irq_err_o
    int unsigned irq_rises[$];

    function new(mrn_tb_env env);
      this.env = env;
    endfunction

    function void start();
      mrn_tb_fanout fanout = new();
      if (mrn_model_csr_reset(NUM_QUEUES) == 0)
        tb_error($sformatf("the model has no build of %0d queues", NUM_QUEUES));
      foreach (shadow[q]) shadow[q] = '0;
      fanout.add(env.sb);
      fanout.add(this);
      env.apb.listener = fanout;
    endfunction

    virtual function void on_apb_write(bit [11:0] addr, bit [31:0] data, bit err,
                                       int unsigned cycle);
      int        q;
      bit [11:0] offset;
      case (addr)
        REG_ECC_INJECT:   mrn_model_csr_inject(int'(data[21:0]), cycle);
        REG_ECC_COUNT:    mrn_model_csr_ecc_clear(cycle);
        REG_SCRUB_PERIOD: mrn_model_csr_period(int'(data[15:0]), cycle);
        REG_SCRUB_COUNT:  mrn_model_csr_scrub_clear(cycle);
        REG_UPSET_STATUS: if (data[0]) mrn_model_csr_upset_ack(cycle);
        REG_STAT_CLEAR:   mrn_model_csr_stat_clear(int'(data), cycle);
        default: ;
      endcase
      if (addr < QREG_BASE || addr >= QREG_BASE + QREG_STRIDE * NUM_QUEUES) return;
      q      = (addr - QREG_BASE) / QREG_STRIDE;
      offset = (addr - QREG_BASE) % QREG_STRIDE;
      if (offset == Q_SHADOW_CTX) shadow[q] = data[15:0];
      if (offset == Q_CMD && data[0]) mrn_model_csr_commit(q, int'(shadow[q]), cycle);
    endfunction

    virtual function void on_apb_read(bit [11:0] addr, bit [31:0] data, int unsigned cycle);
      read_check_t check;
      check.addr  = addr;
      check.data  = data;
      check.cycle = cycle;
      check.what  = what;
      checks.push_back(check);
    endfunction

    // ECC_COUNT counts a capture at a time the specification leaves open, so a
    // read close behind a capture is not checked.
    function bit capture_near(int unsigned cycle);
      foreach (capture_cycles[i])
        if (capture_cycles[i] <= cycle && capture_cycles[i] + COUNT_SLACK >= cycle) return 1;
      return 0;
    endfunction

    function void check_read(read_check_t check);
      int value;
      if (mrn_model_csr_read(int'(check.addr), int'(check.cycle), value) == 0) return;
      if (check.addr == REG_ECC_COUNT && capture_near(check.cycle)) begin
        skipped++;
        return;
      end
      checked++;
      if (check.data != 32'(value))
        tb_error($sformatf("%s: read of 0x%03h in cycle %0d gave 0x%08h, model 0x%08h",
                           check.what, check.addr, check.cycle, check.data, value));
    endfunction

    // Every fetched job's capture goes to the model, and a double error in the
    // captured word is expected to give BAD_DESC.
    function void push_captures(int unsigned now);
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        int        outcome;
        int        ctx;
        if (pushed.exists(i) || !job.fetched) continue;
        if (job.desc_err) begin
          pushed[i] = 1;
          continue;
        end
        if (now < job.capture_cycle + 4) continue;
        pushed[i] = 1;
        outcome = mrn_model_csr_capture(job.q, int'(job.capture_cycle + CAPTURE_DELAY), ctx);
        capture_cycles.push_back(job.capture_cycle + CAPTURE_DELAY);
        if (outcome >= 2 && job.exp_bad_rule == 0) job.exp_bad_rule = 3;
      end
    endfunction

    task run();
      bit irq_last = 0;
      forever begin
        @(posedge env.apb_vif.clk);
        push_captures(env.apb_vif.cycle);
        while (checks.size() > 0 && checks[0].cycle + CHECK_LAG <= env.apb_vif.cycle)
          check_read(checks.pop_front());
        if (env.apb_vif.rst_n === 1'b1 && env.apb_vif.irq_err === 1'b1 && !irq_last)
          irq_rises.push_back(env.apb_vif.cycle);
        irq_last = (env.apb_vif.irq_err === 1'b1);
      end
    endtask

    function int rises_after(int unsigned cycle);
      int count = 0;
      foreach (irq_rises[i]) if (irq_rises[i] > cycle) count++;
      return count;
    endfunction
  endclass

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  typedef struct {
    int        code;
    int        q;
    int        info;
    bit [31:0] addr;
  } log_entry_t;

  class mrn_scrub_test extends mrn_test;
    mrn_csr_monitor csr;

    task start_model();
      csr = new(env);
      csr.start();
      fork
        csr.run();
      join_none
    endtask

    // Every read still owed a check is checked before the test ends.
    task finish_checks(bit report = 1);
      env.clocks(mrn_csr_monitor::CHECK_LAG + 8);
      if (report)
        tb_info($sformatf("%0d register reads checked against the model, %0d left open near a capture",
                          csr.checked, csr.skipped));
    endtask

    function int unsigned now();
      return env.apb_vif.cycle;
    endfunction

    task wait_cycle(int unsigned cycle);
      while (now() < cycle) @(posedge env.apb_vif.clk);
    endtask

    task read_reg(bit [11:0] addr, string what, output bit [31:0] value);
      csr.what = what;
      env.apb.read(addr, value);
    endtask

    task read_queue(int q, bit [11:0] offset, string what, output bit [31:0] value);
      read_reg(QREG_BASE + QREG_STRIDE * q + offset, what, value);
    endtask

    // An access started at the edge of cycle c completes in cycle c + 2, and
    // the poller must be off so that the bus is free at that edge.
    task access_at(bit write, bit [11:0] addr, bit [31:0] data, int unsigned cycle, string what,
                   output bit [31:0] value);
      bit err;
      if (now() + 2 > cycle) begin
        tb_error($sformatf("%s: access for cycle %0d placed too late at cycle %0d", what, cycle,
                           now()));
        return;
      end
      while (now() + 2 < cycle) @(posedge env.apb_vif.clk);
      csr.what = what;
      env.apb.access(write, addr, data, value, err);
      if (env.apb.last_cycle != cycle)
        tb_error($sformatf("%s: access completed in cycle %0d, placed for %0d", what,
                           env.apb.last_cycle, cycle));
    endtask

    // The commit's access completes in cycle c - 1, so it takes effect in cycle c.
    task commit_effective(int q, int unsigned cycle, string what);
      bit [31:0] value;
      access_at(1'b1, QREG_BASE + QREG_STRIDE * q + Q_CMD, CMD_COMMIT, cycle - 1, what, value);
    endtask

    task quiet_bus();
      env.poll_on = 0;
      env.clocks(4 * env.poll_gap);
    endtask

    task set_period(int period, output int unsigned write_cycle);
      env.apb.write(REG_SCRUB_PERIOD, period);
      write_cycle = env.apb.last_cycle;
    endtask

    // The specification leaves open whether a read of the old walk in the
    // cycle of a SCRUB_PERIOD write still acts, so a write to a running walk
    // is placed at least two cycles from every read.
    function bit read_near(int unsigned cycle);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        int read_cycle = mrn_model_csr_next_read(q, cycle - 1);
        if (read_cycle >= 0 && read_cycle <= int'(cycle) + 1) return 1;
      end
      return 0;
    endfunction

    task set_period_apart(int period, output int unsigned write_cycle);
      bit [31:0]   value;
      int unsigned cycle = now() + 3;
      while (read_near(cycle)) cycle++;
      access_at(1'b1, REG_SCRUB_PERIOD, period, cycle, "period write", value);
      write_cycle = env.apb.last_cycle;
    endtask

    task clear_counts();
      env.apb.write(REG_SCRUB_COUNT, 0);
      env.apb.write(REG_ECC_COUNT, 0);
    endtask

    task inject_commit(int q, bit [15:0] ctx, bit [21:0] mask);
      env.apb.write(REG_ECC_INJECT, mask);
      env.commit(q, ctx);
    endtask

    function bit [31:0] model_read(bit [11:0] addr, int unsigned cycle);
      int value;
      if (mrn_model_csr_read(int'(addr), int'(cycle), value) == 0) return 32'hDEAD_0000;
      return 32'(value);
    endfunction

    function bit [31:0] model_scrub_count();
      return model_read(REG_SCRUB_COUNT, now() + 1);
    endfunction

    function int model_reports(int unsigned cycle);
      int q;
      int read_cycle;
      return mrn_model_csr_report(int'(cycle), 0, q, read_cycle);
    endfunction

    function int unsigned report_read(int index, int unsigned cycle, output int q);
      int read_cycle;
      void'(mrn_model_csr_report(int'(cycle), index, q, read_cycle));
      return read_cycle;
    endfunction

    function int unsigned walk(int period);
      return period * NUM_QUEUES;
    endfunction

    task drain_log(output log_entry_t entries[$]);
      log_entry_t entry;
      int         held;
      entries.delete();
      for (int i = 0; i < 9; i++) begin
        env.pop_log(entry.code, entry.q, entry.info, entry.addr, held);
        if (held == 0) break;
        entries.push_back(entry);
      end
    endtask

    function string log_text(log_entry_t entries[$]);
      string text = "";
      foreach (entries[i])
        text = {text, $sformatf(" (code %0d q%0d info 0x%04h addr 0x%08h)", entries[i].code,
                                entries[i].q, entries[i].info, entries[i].addr)};
      return (text == "") ? " none" : text;
    endfunction

    // A SCRUB entry names its queue, with information and address 0.
    function int count_scrub(log_entry_t entries[$], int q, string what);
      int count = 0;
      foreach (entries[i]) begin
        if (entries[i].code != LOG_SCRUB) continue;
        count++;
        if (entries[i].q != q || entries[i].info != 0 || entries[i].addr != 0)
          tb_error($sformatf("%s: SCRUB entry q%0d info 0x%04h addr 0x%08h, expected q%0d and zeros",
                             what, entries[i].q, entries[i].info, entries[i].addr, q));
      end
      return count;
    endfunction

    function mrn_tb_job job_for(int q, bit [15:0] ctx);
      if (ctx[0]) return dec_job(q, OP_DEC_UCI, $urandom_range(60, 20), $urandom_range(400, 160));
      return enc_job(q, OP_ENC_DCI, $urandom_range(100, 20), 216);
    endfunction

    task expect_job(mrn_tb_job job, int status, string what);
      if (job.done_count != 1)
        tb_error($sformatf("%s: %s has %0d records", what, job.name(), job.done_count));
      else if (job.status_seen != status)
        tb_error($sformatf("%s: %s status %0d, expected %0d", what, job.name(), job.status_seen,
                           status));
    endtask

    // Runs one job on the queue and expects it to finish under the context
    // and generation the model holds for the queue.
    task run_job(int q, bit [15:0] ctx, string what);
      mrn_tb_job job = job_for(q, ctx);
      bit [31:0] gen;
      read_queue(q, Q_GEN, what, gen);
      env.poll_on = 1;
      env.submit(job);
      env.wait_done(60000);
      if (job.done_count == 1 && job.cap_gen != gen[15:0])
        tb_error($sformatf("%s: job captured generation %0d, GEN read %0d", what, job.cap_gen,
                           gen[15:0]));
      if (job.done_count == 1 && job.status_seen inside {ST_BAD_DESC, ST_ABORTED, ST_AXI_ERR})
        tb_error($sformatf("%s: %s ended with status %0d", what, job.name(), job.status_seen));
      if (job.done_count != 1)
        tb_error($sformatf("%s: %s has %0d records", what, job.name(), job.done_count));
    endtask
  endclass

  // ===========================================================================
  // Identification and the new registers
  // ===========================================================================
  class test_scrub_regs extends mrn_scrub_test;
    task read_all(string what);
      bit [31:0] value;
      read_reg(REG_ID, what, value);
      read_reg(REG_VERSION, what, value);
      read_reg(REG_SCRUB_PERIOD, what, value);
      read_reg(REG_SCRUB_COUNT, what, value);
      read_reg(REG_UPSET_STATUS, what, value);
      read_reg(REG_STAT_UPSET, what, value);
      read_reg(REG_ECC_INJECT, what, value);
      read_reg(REG_ECC_COUNT, what, value);
    endtask

    // Reset with the walk running, and an access in the first cycle after it
    task reset_then_read(bit [11:0] addr, string what);
      bit [31:0] value;
      bit        err;
      finish_checks(0);
      env.poll_on = 0;
      @(posedge env.apb_vif.clk);
      env.apb_vif.rst_n <= 1'b0;
      env.forget_queues();
      void'(mrn_model_csr_reset(NUM_QUEUES));
      env.clocks(8);
      env.apb_vif.rst_n <= 1'b1;
      csr.what = what;
      env.apb.access(1'b0, addr, '0, value, err);
    endtask

    virtual task body();
      bit [31:0]   value;
      bit          err;
      int unsigned write_cycle;
      bit [31:0]   periods[5] = '{32'hFFFF_FFFF, 32'h0001_0000, 32'h0000_A5A5, 32'h0000_0001, 32'h0};
      int          id = mrn_model_csr_id(NUM_QUEUES);
      start_model();

      // the model against the build table and the release
      if (id[30] != 1'b1 || id[31] != (NUM_QUEUES == 16) || id[7:0] != NUM_QUEUES ||
          id[29:24] != JOB_ENTRIES)
        tb_error($sformatf("model ID 0x%08h does not fit the build", id));
      if (mrn_model_csr_version() != 32'h0102)
        tb_error($sformatf("model VERSION 0x%08h", mrn_model_csr_version()));
      read_all("after reset");

      // read-only and write-one-to-clear registers keep their values
      env.apb.write_err(REG_ID, 32'hFFFF_FFFF, err);
      if (err) tb_error("write to ID got PSLVERR");
      env.apb.write(REG_UPSET_STATUS, 32'hFFFF_FFFF);
      env.apb.write(REG_STAT_CLEAR, 32'h8);
      env.apb.write(REG_STAT_UPSET, 32'hFFFF_FFFF);
      read_all("after writes to read-only registers");

      // SCRUB_PERIOD holds 16 bits
      foreach (periods[i]) begin
        env.apb.write(REG_SCRUB_PERIOD, periods[i]);
        read_reg(REG_SCRUB_PERIOD, $sformatf("after writing 0x%08h", periods[i]), value);
      end
      env.apb.write(REG_SCRUB_COUNT, 32'hFFFF_FFFF);
      read_reg(REG_SCRUB_COUNT, "after a write", value);

      // clean traffic under a short period counts nothing
      env.setup_queue(0, 4, enc_ctx(1));
      env.setup_queue(NUM_QUEUES - 1, 4, dec_ctx(MAX_LIST_LOG2));
      set_period(4, write_cycle);
      for (int i = 0; i < 6; i++) begin
        env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
        env.submit(dec_job(NUM_QUEUES - 1, OP_DEC_UCI, 40, 300));
      end
      env.wait_done(100000);
      read_all("after clean traffic with a period of 4");
      for (int q = 0; q < NUM_QUEUES; q++) begin
        read_queue(q, Q_ACTIVE_CTX, "after clean traffic", value);
        read_queue(q, Q_GEN, "after clean traffic", value);
      end

      // every register after a reset in mid-walk
      reset_then_read(REG_SCRUB_PERIOD, "first access after a reset in mid-walk");
      read_all("after a reset in mid-walk");
      reset_then_read(REG_ID, "first access after a reset");
      reset_then_read(REG_SCRUB_COUNT, "first access after a reset");
      reset_then_read(REG_VERSION, "first access after a reset");
      env.apb.write(REG_COMB_BASE, COMB_REGION);
      env.poll_on = 1;
      finish_checks();
    endtask
  endclass

  // ===========================================================================
  // A single error written back before any capture
  // ===========================================================================
  class test_scrub_single extends mrn_scrub_test;
    task one(int q, int bit_pos, int period, bit running, bit [15:0] ctx, bit exact);
      bit [31:0]   value;
      int unsigned write_cycle;
      int          read_cycle;
      string       what = $sformatf("q%0d bit %0d period %0d", q, bit_pos, period);
      quiet_bus();
      if (running) set_period_apart(period, write_cycle);
      else set_period(0, write_cycle);
      clear_counts();
      inject_commit(q, ctx, 22'(1) << bit_pos);
      read_queue(q, Q_ACTIVE_CTX, {what, ", before the write-back"}, value);
      if (!running) set_period(period, write_cycle);

      // the read that corrects the word, and SCRUB_COUNT on either side of its write-back
      read_cycle = mrn_model_csr_next_read(q, now() + 4);
      if (read_cycle < 0) begin
        tb_error($sformatf("%s: the model holds no scrubber read of the queue", what));
        return;
      end
      if (exact) access_at(1'b0, REG_SCRUB_COUNT, '0, read_cycle + 1, {what, ", cycle r + 1"}, value);
      access_at(1'b0, REG_SCRUB_COUNT, '0, read_cycle + (exact ? 3 : 2),
                {what, ", after the write-back"}, value);
      wait_cycle(read_cycle + walk(period) + 4);
      read_reg(REG_SCRUB_COUNT, {what, ", after a whole walk"}, value);
      if (model_scrub_count() != 32'h0000_0001)
        tb_error($sformatf("%s: model SCRUB_COUNT 0x%08h, one correction expected", what,
                           model_scrub_count()));
      read_queue(q, Q_ACTIVE_CTX, {what, ", after the write-back"}, value);

      // a capture after the write-back finds a clean word
      run_job(q, ctx, what);
      read_reg(REG_ECC_COUNT, {what, ", after the job"}, value);
      if (value != 0) tb_error($sformatf("%s: ECC_COUNT 0x%08h after the write-back", what, value));
      read_reg(REG_SCRUB_COUNT, {what, ", after the job"}, value);
    endtask

    virtual task body();
      int last = NUM_QUEUES - 1;
      start_model();
      env.setup_queue(0, 4, enc_ctx(1));
      env.setup_queue(1, 4, dec_ctx(0, 0));
      env.setup_queue(2, 4, dec_ctx(MAX_LIST_LOG2, 1));
      env.setup_queue(last, 4, enc_ctx(2, 1));

      // data bits and check bits, on stopped and running walks
      one(1, 0, 8, 0, dec_ctx(1, 2), 1);
      one(1, 15, 8, 0, 16'hF800 | dec_ctx(0, 0), 0);
      one(0, 16, 16, 0, enc_ctx(3), 1);
      one(0, 21, 5, 0, enc_ctx(0, 1), 0);
      one(2, 6, 32, 1, dec_ctx(MAX_LIST_LOG2, 0, 0, 2), 1);
      one(last, 9, 12, 1, enc_ctx(1, 1), 0);
      one(last, 18, 7, 1, enc_ctx(2, 0), 1);
      one(2, 1, 3, 1, dec_ctx(0, 1), 0);

      quiet_bus();
      finish_checks();
      env.poll_on = 1;
    endtask
  endclass

  // ===========================================================================
  // One report for each uncorrectable fault
  // ===========================================================================
  class test_scrub_double_once extends mrn_scrub_test;
    localparam int PERIOD = 16;
    localparam int WALKS  = 12;

    // Lets the walk pass the queue WALKS times and expects exactly reports new
    // SCRUB entries and error interrupts, each at the cycle the model gives.
    // IRQ_STATUS[16] reads 1 from cycle r + 3, and a probe reads it once in
    // cycle r + probe of the first read r that finds the error.
    task watch(int q, int reports, int earlier, string what, int probe = 0);
      log_entry_t  entries[$];
      bit [31:0]   value;
      int unsigned start = now();
      int          found;
      int          model_count;
      int          read_cycle = mrn_model_csr_next_read(q, now() + 1);
      if (probe != 0 && read_cycle > 0 && read_cycle + probe >= now() + 3) begin
        access_at(1'b0, REG_IRQ_STATUS, '0, read_cycle + probe, {what, ", probe"}, value);
        if (value[16] != (probe >= 3))
          tb_error($sformatf("%s: IRQ_STATUS 0x%05h in cycle r + %0d of the read in cycle %0d",
                             what, value, probe, read_cycle));
      end else if (probe != 0)
        tb_info($sformatf("%s: read in cycle %0d too close for the IRQ_STATUS probe", what,
                          read_cycle));
      wait_cycle(start + WALKS * walk(PERIOD) + 8);
      model_count = model_reports(now()) - earlier;
      if (model_count != reports)
        tb_error($sformatf("%s: model gives %0d reports, %0d expected", what, model_count, reports));
      read_reg(REG_SCRUB_COUNT, what, value);
      read_reg(REG_IRQ_STATUS, what, value);
      if (value[16] != (reports > 0))
        tb_error($sformatf("%s: IRQ_STATUS 0x%05h", what, value));

      // the error interrupt rises once a report, from cycle r + 4
      if (csr.rises_after(start) != reports)
        tb_error($sformatf("%s: irq_err_o rose %0d times over %0d walks, %0d expected", what,
                           csr.rises_after(start), WALKS, reports));
      for (int i = 0; i < reports; i++) begin
        int          report_q;
        int unsigned read_cycle = report_read(earlier + i, now(), report_q);
        bit          seen = 0;
        foreach (csr.irq_rises[k]) if (csr.irq_rises[k] == read_cycle + 4) seen = 1;
        if (!seen)
          tb_error($sformatf("%s: no rise of irq_err_o in cycle %0d for the read in cycle %0d",
                             what, read_cycle + 4, read_cycle));
      end
      env.apb.write(REG_IRQ_STATUS, ERROR_IRQ);

      drain_log(entries);
      found = count_scrub(entries, q, what);
      if (found != reports || entries.size() != reports)
        tb_error($sformatf("%s: error log held%s, %0d SCRUB entries expected", what,
                           log_text(entries), reports));
    endtask

    virtual task body();
      int          q = NUM_QUEUES - 2;
      int unsigned write_cycle;
      bit [31:0]   value;
      start_model();
      env.setup_queue(q, 4, dec_ctx(0, 0));
      env.setup_queue(0, 4, enc_ctx(1));
      quiet_bus();
      env.clear_log();
      env.apb.write(REG_IRQ_STATUS, ERROR_IRQ);
      env.apb.write(REG_IRQ_ENABLE, ERROR_IRQ);
      clear_counts();
      set_period(PERIOD, write_cycle);

      // data bits, then a background queue's traffic beside it
      inject_commit(q, dec_ctx(1, 1), 22'h00_0006);
      watch(q, 1, 0, "first double error", 2);
      for (int i = 0; i < 4; i++) env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
      watch(q, 0, 1, "first double error, later walks");

      // a commit with a new double error, here in the check bits
      inject_commit(q, dec_ctx(2, 0), 22'h21_0000);
      watch(q, 1, 1, "second double error", 3);

      // data and check bit, while the walk runs at another period
      set_period_apart(PERIOD + 3, write_cycle);
      inject_commit(q, dec_ctx(0, 3), 22'h10_0100);
      set_period_apart(PERIOD, write_cycle);
      watch(q, 1, 2, "third double error");

      // a clean commit stops the reports
      env.commit(q, dec_ctx(MAX_LIST_LOG2, 0));
      watch(q, 0, 3, "after the clean commit");
      read_reg(REG_ECC_COUNT, "no capture of the queue", value);
      read_queue(q, Q_ACTIVE_CTX, "after the clean commit", value);
      run_job(q, dec_ctx(MAX_LIST_LOG2, 0), "after the clean commit");
      finish_checks();
    endtask
  endclass

  // ===========================================================================
  // Commits around the scrubber's read of the same word
  // ===========================================================================
  class test_scrub_commit_offsets extends mrn_scrub_test;
    localparam int PERIOD = 32;

    // Section 7.4: a commit that takes effect in r or r + 1 cancels the
    // write-back, one in r - 1 is read clean, and one in r + 2 follows it.
    function bit corrected(int offset);
      return offset >= 2;
    endfunction

    task one(int q, int offset, bit [15:0] old_ctx, bit [15:0] new_ctx, int bit_pos);
      bit [31:0]   value;
      bit [31:0]   count;
      int unsigned write_cycle;
      int          read_cycle;
      string       what = $sformatf("q%0d commit at r%s%0d", q, (offset < 0) ? "" : "+", offset);
      quiet_bus();
      set_period(0, write_cycle);
      clear_counts();
      inject_commit(q, old_ctx, 22'(1) << bit_pos);
      env.apb.qwrite(q, Q_SHADOW_CTX, new_ctx);

      // the read of queue q on the restarted walk
      set_period(PERIOD, write_cycle);
      read_cycle = mrn_model_csr_next_read(q, now() + 1);
      if (read_cycle != int'(write_cycle) + (q + 1) * PERIOD)
        tb_error($sformatf("%s: model reads the queue in cycle %0d, the walk from cycle %0d in cycle %0d",
                           what, read_cycle, write_cycle, write_cycle + (q + 1) * PERIOD));
      commit_effective(q, read_cycle + offset, what);

      // word, generation and counts
      wait_cycle(read_cycle + 8);
      read_queue(q, Q_ACTIVE_CTX, what, value);
      read_queue(q, Q_GEN, what, value);
      read_reg(REG_SCRUB_COUNT, what, count);
      if (model_scrub_count() != 32'(corrected(offset)))
        tb_error($sformatf("%s: model SCRUB_COUNT 0x%08h, section 7.4 gives %0d", what,
                           model_scrub_count(), corrected(offset)));
      if (model_read(QREG_BASE + QREG_STRIDE * q + Q_ACTIVE_CTX, now() + 1) != 32'(new_ctx))
        tb_error($sformatf("%s: model ACTIVE_CTX 0x%04h, committed 0x%04h", what,
                           model_read(QREG_BASE + QREG_STRIDE * q + Q_ACTIVE_CTX, now() + 1),
                           new_ctx));

      // the next capture runs the new context, clean
      set_period(0, write_cycle);
      run_job(q, new_ctx, what);
      read_reg(REG_ECC_COUNT, {what, ", after the job"}, value);
      if (value != 0) tb_error($sformatf("%s: ECC_COUNT 0x%08h after the job", what, value));
      read_queue(q, Q_ACTIVE_CTX, {what, ", after the job"}, value);
    endtask

    virtual task body();
      int offsets[4] = '{-1, 0, 1, 2};
      int queues[2]  = '{1, NUM_QUEUES - 1};
      int round      = 0;
      env.axi.set_backpressure(0, 0);
      start_model();
      foreach (queues[k]) env.setup_queue(queues[k], 4, enc_ctx(0));

      // The class changes with every commit, so a job under a stale word gets BAD_DESC.
      foreach (queues[k])
        foreach (offsets[i]) begin
          bit [15:0] enc = enc_ctx(round % 4, round % 2);
          bit [15:0] dec = dec_ctx((round % 2) ? MAX_LIST_LOG2 : 0, round % 3);
          if (round % 2 == 0) one(queues[k], offsets[i], enc, dec, round % 22);
          else one(queues[k], offsets[i], dec, enc, (5 * round) % 22);
          round++;
        end
      quiet_bus();
      finish_checks();
      env.poll_on = 1;
    endtask
  endclass

  // ===========================================================================
  // A stopped walk, and its restart at queue 0
  // ===========================================================================
  class test_scrub_period_zero extends mrn_scrub_test;
    // Reads SCRUB_COUNT just before and just after the write-back of the
    // read in cycle r, and checks the model's count against the expected step.
    task around(int unsigned read_cycle, int step, string what);
      bit [31:0] ahead;
      bit [31:0] behind;
      access_at(1'b0, REG_SCRUB_COUNT, '0, read_cycle + 1, {what, ", before the write-back"},
                ahead);
      access_at(1'b0, REG_SCRUB_COUNT, '0, read_cycle + 3, {what, ", after the write-back"},
                behind);
      if (model_read(REG_SCRUB_COUNT, read_cycle + 3) - model_read(REG_SCRUB_COUNT, read_cycle + 1)
          != step)
        tb_error($sformatf("%s: model counts %0d at the read in cycle %0d, %0d expected", what,
                           model_read(REG_SCRUB_COUNT, read_cycle + 3) -
                           model_read(REG_SCRUB_COUNT, read_cycle + 1), read_cycle, step));
    endtask

    virtual task body();
      int          q = 1;
      int          last = NUM_QUEUES - 1;
      int unsigned write_cycle;
      bit [31:0]   value;
      int          period;
      start_model();
      env.setup_queue(0, 4, enc_ctx(0));
      env.setup_queue(q, 4, enc_ctx(1));
      env.setup_queue(last, 4, dec_ctx(0, 0));
      clear_counts();

      // a stopped walk leaves the error to the captures, which count it each time
      inject_commit(q, enc_ctx(2, 1), 22'h00_0010);
      env.clocks(4000);
      read_reg(REG_SCRUB_COUNT, "stopped walk", value);
      read_queue(q, Q_ACTIVE_CTX, "stopped walk", value);
      run_job(q, enc_ctx(2, 1), "stopped walk, first capture");
      run_job(q, enc_ctx(2, 1), "stopped walk, second capture");
      read_reg(REG_ECC_COUNT, "stopped walk, after two captures", value);
      if (value != 32'h0000_0002)
        tb_error($sformatf("ECC_COUNT 0x%08h after two captures of a single error", value));
      read_reg(REG_SCRUB_COUNT, "stopped walk, after two captures", value);
      if (value != 0) tb_error($sformatf("SCRUB_COUNT 0x%08h with the walk stopped", value));

      // errors on queues 0 and the last, then a period: the walk starts at queue 0
      inject_commit(0, enc_ctx(3), 22'h00_4000);
      inject_commit(last, dec_ctx(1, 1), 22'h04_0000);
      quiet_bus();
      period = 24;
      set_period(period, write_cycle);
      around(write_cycle + period, 1, "restart, queue 0");
      around(write_cycle + 2 * period, 1, "restart, queue 1");
      around(write_cycle + 3 * period, 0, "restart, queue 2");
      around(write_cycle + NUM_QUEUES * period, 1, "restart, last queue");

      // a new period in mid-walk restarts at queue 0 again
      wait_cycle(write_cycle + (NUM_QUEUES + 2) * period + 4);
      inject_commit(0, enc_ctx(1, 1), 22'h00_0200);
      inject_commit(q, enc_ctx(0, 0), 22'h20_0000);
      env.clocks(period / 2);
      period = 40;
      set_period_apart(period, write_cycle);
      around(write_cycle + period, 1, "second restart, queue 0");
      around(write_cycle + 2 * period, 1, "second restart, queue 1");
      wait_cycle(write_cycle + (NUM_QUEUES + 1) * period + 4);
      read_reg(REG_SCRUB_COUNT, "after the second restart", value);
      if (value != 32'h0000_0005)
        tb_error($sformatf("SCRUB_COUNT 0x%08h after five corrections", value));

      // stopping again leaves a new error in place
      set_period(0, write_cycle);
      inject_commit(last, dec_ctx(0, 0), 22'h00_0001);
      env.clocks(3 * walk(40));
      read_reg(REG_SCRUB_COUNT, "stopped again", value);
      run_job(last, dec_ctx(0, 0), "stopped again, capture");
      run_job(0, enc_ctx(1, 1), "queue 0 after its correction");
      read_reg(REG_ECC_COUNT, "stopped again, after the captures", value);
      if (value != 32'h0000_0003)
        tb_error($sformatf("ECC_COUNT 0x%08h, three corrected captures expected", value));
      finish_checks();
      env.poll_on = 1;
    endtask
  endclass

  // ===========================================================================
  // A double error that a capture takes first
  // ===========================================================================
  class test_scrub_capture_double extends mrn_scrub_test;
    task one(int q, int period, bit [21:0] mask, string what);
      log_entry_t  entries[$];
      bit [31:0]   value;
      int unsigned write_cycle;
      mrn_tb_job   job;
      int          found;
      int          reports_earlier = model_reports(now());
      bit [15:0]   bad_ctx = dec_ctx(1, 0);
      bit [15:0]   good_ctx = dec_ctx(0, 1);
      int          ecc_pos;
      int          scrub_pos;

      env.clear_log();
      clear_counts();
      env.apb.write(REG_IRQ_STATUS, ERROR_IRQ);
      set_period(period, write_cycle);
      inject_commit(q, bad_ctx, mask);
      job = job_for(q, bad_ctx);
      env.submit(job);
      env.wait_done(60000);
      if (job.exp_bad_rule != 3)
        tb_error($sformatf("%s: the model found no double error at the capture", what));
      expect_job(job, ST_BAD_DESC, what);
      read_queue(q, Q_STATUS, what, value);
      if (!value[0]) tb_error($sformatf("%s: queue not paused, STATUS 0x%04h", what, value[15:0]));

      // the walk passes the queue twice more
      env.clocks(2 * walk(period) + 8);
      read_reg(REG_ECC_COUNT, what, value);
      if (value != 32'h0001_0000)
        tb_error($sformatf("%s: ECC_COUNT 0x%08h, one uncorrectable capture expected", what, value));
      read_reg(REG_SCRUB_COUNT, what, value);
      read_reg(REG_IRQ_STATUS, what, value);
      if (!value[16]) tb_error($sformatf("%s: no error interrupt pending", what));

      // ECC_DOUBLE from the capture, and the scrubber's own report when it read the word
      drain_log(entries);
      ecc_pos   = -1;
      scrub_pos = -1;
      foreach (entries[i]) begin
        if (entries[i].code == LOG_ECC_DOUBLE && ecc_pos < 0) ecc_pos = i;
        if (entries[i].code == LOG_SCRUB && scrub_pos < 0) scrub_pos = i;
      end
      found = count_scrub(entries, q, what);
      if (ecc_pos < 0 || entries[ecc_pos].q != q)
        tb_error($sformatf("%s: no ECC_DOUBLE entry of the queue, log held%s", what,
                           log_text(entries)));
      if (found != model_reports(now()) - reports_earlier)
        tb_error($sformatf("%s: %0d SCRUB entries, the model gives %0d, log held%s", what, found,
                           model_reports(now()) - reports_earlier, log_text(entries)));
      if (entries.size() != 1 + found)
        tb_error($sformatf("%s: log held%s", what, log_text(entries)));
      tb_info($sformatf("%s: log held%s", what, log_text(entries)));

      // repair by a commit and resume
      env.commit(q, good_ctx);
      env.apb.qwrite(q, Q_CMD, CMD_RESUME);
      run_job(q, good_ctx, {what, ", after the repair"});
      env.clocks(2 * walk(period));
      read_reg(REG_SCRUB_COUNT, {what, ", after the repair"}, value);
      drain_log(entries);
      if (entries.size() != 0)
        tb_error($sformatf("%s: log after the repair held%s", what, log_text(entries)));
    endtask

    virtual task body();
      start_model();
      env.setup_queue(1, 4, dec_ctx(0, 0));
      env.setup_queue(NUM_QUEUES - 1, 4, dec_ctx(0, 0));
      env.apb.write(REG_IRQ_ENABLE, ERROR_IRQ);

      // a long period leaves the capture first, a short one races it
      one(1, 600, 22'h00_0011, "long period");
      one(NUM_QUEUES - 1, 500, 22'h08_0002, "long period, last queue");
      one(1, 16, 22'h00_0300, "period 16");
      one(NUM_QUEUES - 1, 5, 22'h30_0000, "period 5");
      finish_checks();
    endtask
  endclass

  // ===========================================================================
  // A scrubber report and a refused doorbell in one cycle
  // ===========================================================================
  class test_scrub_doorbell_meet extends mrn_scrub_test;
    localparam int PERIOD = 32;

    // The refused doorbell's DOORBELL entry is offered in the cycle after its
    // access, here r + 2 + shift, where r is the read that finds the double
    // error. A ring of two entries refuses every step above two.
    task one(int q, int shift, bit [21:0] mask);
      log_entry_t  entries[$];
      bit [31:0]   value;
      bit [6:0]    prod = 7'(5 + shift);
      int unsigned write_cycle;
      int          read_cycle;
      int          report_q;
      int unsigned report_cycle;
      int          expected[$];
      string       what = $sformatf("doorbell offered at r + %0d", 2 + shift);
      int          earlier = model_reports(now());
      quiet_bus();
      set_period(0, write_cycle);
      env.clear_log();
      clear_counts();
      inject_commit(q, enc_ctx(2, 1), mask);
      set_period(PERIOD, write_cycle);
      read_cycle = mrn_model_csr_next_read(q, now() + 1);
      access_at(1'b1, QREG_BASE + Q_SQ_PROD, 32'(prod), read_cycle + 1 + shift, what, value);
      mrn_model_csr_doorbell_refused(int'(env.apb.last_cycle));

      // a doorbell in cycle r + 2 leaves the report to the next pass
      read_reg(REG_SCRUB_COUNT, {what, ", before the next pass"}, value);
      wait_cycle(read_cycle + walk(PERIOD) + 8);
      read_reg(REG_SCRUB_COUNT, {what, ", after the next pass"}, value);
      if (model_reports(now()) != earlier + 1)
        tb_error($sformatf("%s: the model gives %0d reports", what, model_reports(now()) - earlier));
      report_cycle = report_read(earlier, now(), report_q);
      if ((shift == 0) != (report_cycle != read_cycle))
        tb_error($sformatf("%s: the model reports the read in cycle %0d, first read %0d", what,
                           report_cycle, read_cycle));

      // entries in the order they were offered
      expected = (report_cycle + 2 < read_cycle + 2 + shift) ? '{LOG_SCRUB, LOG_DOORBELL} :
                 '{LOG_DOORBELL, LOG_SCRUB};
      drain_log(entries);
      if (entries.size() != 2 || entries[0].code != expected[0] || entries[1].code != expected[1])
        tb_error($sformatf("%s: log held%s, codes %0d and %0d expected", what, log_text(entries),
                           expected[0], expected[1]));
      void'(count_scrub(entries, q, what));
      foreach (entries[i])
        if (entries[i].code == LOG_DOORBELL && (entries[i].q != 0 || entries[i].info != prod))
          tb_error($sformatf("%s: DOORBELL entry q%0d info 0x%04h", what, entries[i].q,
                             entries[i].info));

      env.commit(q, enc_ctx(0));
      env.apb.qwrite(0, Q_CMD, CMD_CLR_DBREF);
    endtask

    virtual task body();
      int q = 2;
      start_model();
      env.setup_queue(0, 1, enc_ctx(0));
      env.setup_queue(q, 4, enc_ctx(0));
      one(q, -1, 22'h00_0005);
      one(q, 0, 22'h00_0840);
      one(q, 1, 22'h12_0000);
      quiet_bus();
      finish_checks();
      env.poll_on = 1;
      run_job(q, enc_ctx(0), "after the doorbell cases");
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_scrub_test_select(string name);
    case (name)
      "scrub_regs":           begin test_scrub_regs           t = new(); return t; end
      "scrub_single":         begin test_scrub_single         t = new(); return t; end
      "scrub_double_once":    begin test_scrub_double_once    t = new(); return t; end
      "scrub_commit_offsets": begin test_scrub_commit_offsets t = new(); return t; end
      "scrub_period_zero":    begin test_scrub_period_zero    t = new(); return t; end
      "scrub_capture_double": begin test_scrub_capture_double t = new(); return t; end
      "scrub_doorbell_meet":  begin test_scrub_doorbell_meet  t = new(); return t; end
      default:                return null;
    endcase
  endfunction

endpackage
