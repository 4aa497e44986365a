// =============================================================================
// mrn_tests_upset_pkg.sv
// Upsets of triplicated state under traffic
// =============================================================================

package mrn_tests_upset_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;
  import mrn_tests_recfg_pkg::*;

  localparam bit [11:0] REG_UPSET_STATUS = 12'h068;
  localparam bit [11:0] REG_STAT_UPSET   = 12'hC4C;
  localparam bit [11:0] REG_UPSET_CLEAR  = 12'hC80;
  localparam bit [31:0] CLEAR_UPSET      = 32'h8;
  localparam string     COPY_MARK        = ".g_triple.g_copy[";

`ifdef MRN_BUILD_SMALL
  localparam bit TRIPLE_BUILD = 1'b0;
`else
  localparam bit TRIPLE_BUILD = 1'b1;
`endif

  // One triplicated register, found from the paths of its copies
  typedef struct {
    string       path;
    int unsigned width;
    int unsigned copy[3];
  } upset_reg_t;

  function automatic bit has_text(string text, string part);
    if (part.len() == 0) return 1;
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    return 0;
  endfunction

  function automatic int find_text(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return i;
    return -1;
  endfunction

  // ===========================================================================
  // Registers, upsets and the predicted upset registers
  // ===========================================================================
  class mrn_upset_injector;
    virtual mrn_tb_apb_if vif;
    mrn_tb_env            env;
    upset_reg_t           regs[$];

    int unsigned upsets[$];
    int unsigned status_clears[$];
    int unsigned stat_clears[$];

    int unsigned status_reads;
    int unsigned stat_reads;
    int unsigned status_before;
    int unsigned status_after;
    int unsigned stat_before;
    int unsigned stat_after;

    function new(mrn_tb_env env);
      this.env = env;
      vif      = env.apb_vif;
    endfunction

    // Copies of triplicated registers are grouped by the path above g_triple.
    function void find_registers();
      int slot_of[string];
      foreach (mrn_tb_upset_pkg::copies[i]) begin
        string path = mrn_tb_upset_pkg::copies[i].path;
        int    cut  = find_text(path, COPY_MARK);
        string key;
        int    c;
        if (cut < 0) continue;
        key = path.substr(0, cut - 1);
        c   = path.substr(cut + COPY_MARK.len(), cut + COPY_MARK.len()).atoi();
        if (!slot_of.exists(key)) begin
          upset_reg_t entry;
          entry.path  = key;
          entry.width = mrn_tb_upset_pkg::copies[i].width;
          entry.copy  = '{default: 0};
          slot_of[key] = regs.size();
          regs.push_back(entry);
        end
        regs[slot_of[key]].copy[c] = i;
      end
      if ($test$plusargs("UPSET_LIST"))
        foreach (regs[r]) tb_info($sformatf("register %0d: %s, %0d bits", r, regs[r].path, regs[r].width));
    endfunction

    // Registers whose path contains one of the words in any, and none in none
    function void select(string any[$], string none[$], output int unsigned picked[$]);
      picked.delete();
      foreach (regs[r]) begin
        bit hit = 0;
        foreach (any[w]) hit |= has_text(regs[r].path, any[w]);
        foreach (none[w]) if (has_text(regs[r].path, none[w])) hit = 0;
        if (hit) picked.push_back(r);
      end
    endfunction

    // -------------------------------------------------------------------------
    // One upset, armed between edges so that it lands on the next one
    // -------------------------------------------------------------------------
    task inject(int unsigned r, int c, int b, output int unsigned t);
      int unsigned flips_seen = mrn_tb_upset_pkg::flips;
      @(negedge vif.clk);
      mrn_tb_upset_pkg::arm(regs[r].copy[c], b);
      t = vif.cycle + 1;
      @(negedge vif.clk);
      mrn_tb_upset_pkg::disarm();
      if (mrn_tb_upset_pkg::flips != flips_seen + 1)
        tb_error($sformatf("upset of %s copy %0d bit %0d at cycle %0d did not land", regs[r].path,
                           c, b, t));
      upsets.push_back(t);
    endtask

    task inject_random(int unsigned r, output int unsigned t);
      inject(r, $urandom_range(2, 0), $urandom_range(regs[r].width - 1, 0), t);
    endtask

    // -------------------------------------------------------------------------
    // Predicted values
    // -------------------------------------------------------------------------
    // An upset in cycle t sets UPSET_STATUS[0] at the end of t + 2. A W1C write
    // completing in w clears it at the end of w + 1, which an upset setting it
    // at the end of that cycle overrides.
    function bit status_at(int unsigned r);
      bit          cleared = 0;
      int unsigned from;
      foreach (status_clears[i])
        if (status_clears[i] + 2 <= r) begin
          cleared = 1;
          from    = status_clears[i] + 1;
        end
      foreach (upsets[i])
        if (upsets[i] + 3 <= r && (!cleared || upsets[i] + 2 >= from)) return 1'b1;
      return 1'b0;
    endfunction

    // A statistics read completing in r returns the count held in r - 1, which
    // holds upsets counted up to the end of r - 2.
    function int unsigned stat_at(int unsigned r);
      bit          cleared = 0;
      int unsigned from;
      int unsigned count = 0;
      foreach (stat_clears[i])
        if (stat_clears[i] + 2 <= r) begin
          cleared = 1;
          from    = stat_clears[i] + 1;
        end
      foreach (upsets[i])
        if (upsets[i] + 2 <= r - 2 && (!cleared || upsets[i] + 2 >= from)) count++;
      return count;
    endfunction

    // -------------------------------------------------------------------------
    // Checked accesses
    // -------------------------------------------------------------------------
    task read_status(string what, output bit [31:0] value);
      int unsigned r;
      bit          expected;
      env.apb.read(REG_UPSET_STATUS, value);
      r        = env.apb.last_cycle;
      expected = status_at(r);
      status_reads++;
      if (!expected && status_at(r + 1)) status_before++;
      if (expected && !status_at(r - 1)) status_after++;
      if (value != 32'(expected))
        tb_error($sformatf("%s: UPSET_STATUS read in cycle %0d is 0x%08h, expected %0d", what, r,
                           value, expected));
    endtask

    task read_stat(string what, output bit [31:0] value);
      int unsigned r;
      int unsigned expected;
      env.apb.read(REG_STAT_UPSET, value);
      r        = env.apb.last_cycle;
      expected = stat_at(r);
      stat_reads++;
      if (env.apb.last_wait_states != 2)
        tb_error($sformatf("%s: STAT_UPSET read took %0d wait states", what,
                           env.apb.last_wait_states));
      if (expected != stat_at(r + 1)) stat_before++;
      if (expected != stat_at(r - 1)) stat_after++;
      if (value != expected)
        tb_error($sformatf("%s: STAT_UPSET read in cycle %0d is %0d, expected %0d", what, r, value,
                           expected));
    endtask

    task check_status(string what);
      bit [31:0] value;
      read_status(what, value);
    endtask

    task check_stat(string what);
      bit [31:0] value;
      read_stat(what, value);
    endtask

    task clear_status();
      env.apb.write(REG_UPSET_STATUS, 32'h1);
      status_clears.push_back(env.apb.last_cycle);
    endtask

    task clear_stat();
      env.apb.write(REG_UPSET_CLEAR, CLEAR_UPSET);
      stat_clears.push_back(env.apb.last_cycle);
    endtask

    task check_id(string what);
      bit [31:0] value;
      env.apb.read(REG_ID, value);
      if (value[31] != TRIPLE_BUILD || value[30] != 1'b1)
        tb_error($sformatf("%s: ID reads 0x%08h, expected [31] %0d and [30] 1", what, value,
                           TRIPLE_BUILD));
    endtask
  endclass

  // ===========================================================================
  // Shared steps of the upset tests
  // ===========================================================================
  class mrn_upset_test extends mrn_recfg_test;
    mrn_upset_injector injector;
    bit                stop_traffic;
    bit                traffic_idle = 1;
    bit                controls     = 1;
    int unsigned       jobs_sent;
    int unsigned       actions[string];

    // A name ending in _<n> runs from a seed of its own.
    function void reseed();
      int cut = -1;
      int seed;
      for (int i = name.len() - 1; i > 0; i--)
        if (name[i] == "_") begin
          cut = i;
          break;
        end
      if (cut < 0 || name.substr(cut + 1, name.len() - 1).atoi() == 0) return;
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      void'($urandom(seed * 7919 + name.substr(cut + 1, name.len() - 1).atoi()));
    endfunction

    function bit [15:0] queue_ctx(int q);
      return (q % 2) ? dec_ctx($urandom_range(MAX_LIST_LOG2, 0), $urandom_range(2, 0), 1'b0,
                               $urandom_range(3, 0)) : enc_ctx($urandom_range(3, 0));
    endfunction

    function int traffic_queues();
      return (NUM_QUEUES > 6) ? 6 : NUM_QUEUES;
    endfunction

    task setup_traffic();
      env.axi.set_backpressure(6, 40);
      for (int q = 0; q < traffic_queues(); q++) env.setup_queue(q, $urandom_range(5, 2), queue_ctx(q));
    endtask

    task send_job(int q);
      int        ops[] = '{OP_ENC_DCI, OP_ENC_BCH, OP_ENC_UCI, OP_DEC_UCI, OP_DEC_DCI};
      int        op    = (q % 2) ? ops[$urandom_range(4, 3)] : ops[$urandom_range(2, 0)];
      mrn_tb_job job   = env.gen.random_op(op, 2048);
      job.q = q;
      if (op_decode(op)) env.make_llrs(job, $urandom_range(8, 0), 20);
      env.submit(job);
      jobs_sent++;
    endtask

    // -------------------------------------------------------------------------
    // Random traffic with commits, pauses, aborts and engines taken offline
    // -------------------------------------------------------------------------
    // Control steps run in the submitting thread, so no descriptor is written
    // to a queue while it is paused or aborting.
    task traffic();
      int unsigned abort_cycle;
      traffic_idle = 0;
      while (!stop_traffic) begin
        int q    = $urandom_range(traffic_queues() - 1, 0);
        int pick = controls ? $urandom_range(99, 0) : 0;
        if (pick < 78) begin
          send_job(q);
        end else if (pick < 86) begin
          env.commit(q, queue_ctx(q));
          actions["commit"]++;
        end else if (pick < 92) begin
          env.apb.qwrite(q, Q_CMD, CMD_PAUSE);
          env.clocks($urandom_range(400, 20));
          env.apb.qwrite(q, Q_CMD, CMD_RESUME);
          actions["pause"]++;
        end else if (pick < 95) begin
          abort_queue(q, abort_cycle);
          wait_queue(q, 60000);
          resume_after_abort(q);
          actions["abort"]++;
        end else begin
          env.engines_offline($urandom_range(env.all_engines(), 1));
          env.clocks($urandom_range(1500, 100));
          env.engines_offline(0);
          actions["offline"]++;
        end
        env.clocks($urandom_range(60, 0));
      end
      traffic_idle = 1;
    endtask

    task start_traffic();
      stop_traffic = 0;
      fork
        traffic();
      join_none
      wait (!traffic_idle);
    endtask

    task stop_and_drain();
      stop_traffic = 1;
      wait (traffic_idle);
      env.wait_done(400000);
    endtask

    function string action_summary();
      string text = "";
      foreach (actions[kind]) text = {text, $sformatf(" %s %0d", kind, actions[kind])};
      return text;
    endfunction

    // Upsets counted and sticky bit set, then cleared by its W1C write. Each
    // read is also checked against the prediction.
    task final_check(int unsigned expected_count, bit expected_status);
      bit [31:0] value;
      env.clocks(8);
      injector.read_stat("at the end", value);
      if (value != expected_count)
        tb_error($sformatf("STAT_UPSET %0d at the end, %0d expected", value, expected_count));
      injector.read_status("at the end", value);
      if (value[0] != expected_status)
        tb_error($sformatf("UPSET_STATUS 0x%08h at the end, [0] expected %0d", value,
                           expected_status));
      injector.clear_status();
      env.clocks(2);
      injector.check_status("after its W1C write");
      injector.check_id("at the end");
      tb_info($sformatf("%0d upsets, %0d jobs,%s", injector.upsets.size(), jobs_sent,
                        action_summary()));
      tb_info($sformatf("%0d UPSET_STATUS reads (%0d a cycle before a change, %0d a cycle after), %0d STAT_UPSET reads (%0d before, %0d after)",
                        injector.status_reads, injector.status_before, injector.status_after,
                        injector.stat_reads, injector.stat_before, injector.stat_after));
    endtask
  endclass

  // ===========================================================================
  // Random upsets of the scheduler and the register block under traffic
  // ===========================================================================
  class test_upset_random extends mrn_upset_test;
    localparam int UPSETS = 300;

    virtual task body();
      int unsigned sched[$];
      int unsigned csr[$];
      int unsigned t;
      string       none[$];

      reseed();
      injector = new(env);
      injector.find_registers();
      injector.select('{".u_sched."}, none, sched);
      injector.select('{".u_csr."}, none, csr);
      injector.check_id("after reset");
      tb_info($sformatf("%0d triplicated registers, %0d in the scheduler and %0d in the register block",
                        injector.regs.size(), sched.size(), csr.size()));

      setup_traffic();
      start_traffic();

      if (!TRIPLE_BUILD) begin
        if (injector.regs.size() != 0)
          tb_error($sformatf("%0d triplicated registers on a build without them",
                             injector.regs.size()));
        repeat (20) begin
          env.clocks($urandom_range(3000, 500));
          injector.check_status("small build");
          injector.check_stat("small build");
        end
      end else begin
        if (sched.size() == 0 || csr.size() == 0)
          tb_error("no triplicated register to upset in the scheduler or the register block");
        for (int n = 0; n < UPSETS && (sched.size() + csr.size()) > 0; n++) begin
          bit          in_csr = (sched.size() == 0) || (csr.size() > 0 && $urandom_range(1, 0));
          int unsigned r      = in_csr ? csr[$urandom_range(csr.size() - 1, 0)] :
                                         sched[$urandom_range(sched.size() - 1, 0)];
          int          gap    = ($urandom_range(9, 0) == 0) ? 0 : $urandom_range(300, 1);
          env.clocks(gap);
          injector.inject_random(r, t);
          if (n % 25 == 24) injector.check_status("during traffic");
          if (n % 40 == 39) injector.check_stat("during traffic");
          if (n == UPSETS / 2) injector.clear_status();
        end
      end

      stop_and_drain();
      final_check(injector.upsets.size(), TRIPLE_BUILD);
    endtask
  endclass

  // ===========================================================================
  // Upsets of each scheduler sub-unit and of the register block's rings and
  // shadow contexts, with the offsets of the counter and the sticky bit
  // ===========================================================================
  class test_upset_directed extends mrn_upset_test;

    // Every register of a group once, a copy and bit drawn at random, a few
    // cycles apart while traffic runs
    task upset_group(string label, int unsigned picked[$], int max_gap = 8);
      int unsigned t;
      if (picked.size() == 0) begin
        tb_error($sformatf("%s: no triplicated register found", label));
        return;
      end
      picked.shuffle();
      foreach (picked[i]) begin
        env.clocks($urandom_range(max_gap, 0));
        injector.inject_random(picked[i], t);
      end
      tb_info($sformatf("%s: %0d registers upset", label, picked.size()));
    endtask

    // Reads of both upset registers at every phase after one upset, and W1C
    // writes of UPSET_STATUS at every offset from an upset
    task offsets(int unsigned picked[$]);
      int unsigned t;
      env.poll_on = 0;
      env.clocks(3 * env.poll_gap);
      for (int phase = 0; phase < 6; phase++) begin
        env.clocks(6);
        injector.inject_random(picked[$urandom_range(picked.size() - 1, 0)], t);
        env.clocks(phase / 2);
        repeat (3) injector.check_status("offset");
        injector.check_stat("offset");
        injector.check_stat("offset");
      end
      for (int offset = 0; offset < 6; offset++) begin
        int unsigned r = picked[$urandom_range(picked.size() - 1, 0)];
        fork
          injector.clear_status();
          begin
            env.clocks(offset);
            injector.inject_random(r, t);
          end
        join
        repeat (3) injector.check_status("clear against an upset");
      end
      env.poll_on = 1;
    endtask

    // Shadow contexts upset between the SHADOW_CTX write and the commit that
    // copies them, and at every offset around the commit
    task shadow_commits(int unsigned picked[$]);
      int unsigned t;
      for (int round = 0; round < 6; round++) begin
        int        q   = $urandom_range(traffic_queues() - 1, 0);
        bit [15:0] ctx = queue_ctx(q);
        env.apb.qwrite(q, Q_SHADOW_CTX, ctx);
        foreach (picked[i]) injector.inject_random(picked[i], t);
        fork
          env.apb.qwrite(q, Q_CMD, CMD_COMMIT);
          begin
            env.clocks(round % 4);
            injector.inject_random(picked[$urandom_range(picked.size() - 1, 0)], t);
          end
        join
        repeat (3) send_job(q);
      end
      tb_info($sformatf("u_csr shadow contexts: 6 commits, %0d registers upset before each",
                        picked.size()));
    endtask

    virtual task body();
      int unsigned arb[$];
      int unsigned fetch[$];
      int unsigned table_regs[$];
      int unsigned tag[$];
      int unsigned retire[$];
      int unsigned sched_rest[$];
      int unsigned shadow[$];
      int unsigned ring[$];
      int unsigned csr_rest[$];
      int unsigned all[$];
      string       none[$];
      string       ring_words[$]   = '{"prod", "cons"};

      injector = new(env);
      injector.find_registers();
      injector.check_id("after reset");
      injector.select('{".u_sched.u_arb."}, none, arb);
      injector.select('{".u_sched.u_fetch."}, none, fetch);
      injector.select('{".u_sched.u_table."}, none, table_regs);
      injector.select('{".u_sched.u_tag."}, none, tag);
      injector.select('{".u_sched.u_retire."}, none, retire);
      injector.select('{".u_sched."}, '{".u_arb.", ".u_fetch.", ".u_table.", ".u_tag.", ".u_retire."},
                      sched_rest);
      injector.select('{".u_csr."}, none, all);
      foreach (all[i]) begin
        string path = injector.regs[all[i]].path;
        bit    is_shadow = has_text(path, "shadow");
        bit    is_ring   = 0;
        foreach (ring_words[w]) is_ring |= has_text(path, ring_words[w]);
        if (is_shadow) shadow.push_back(all[i]);
        else if (is_ring) ring.push_back(all[i]);
        else csr_rest.push_back(all[i]);
      end
      tb_info($sformatf("registers: arb %0d, fetch %0d, table %0d, tag %0d, retire %0d, sched %0d, shadow %0d, ring %0d, csr %0d",
                        arb.size(), fetch.size(), table_regs.size(), tag.size(), retire.size(),
                        sched_rest.size(), shadow.size(), ring.size(), csr_rest.size()));

      controls = 0;
      setup_traffic();
      start_traffic();
      env.clocks(2000);

      upset_group("u_arb", arb);
      upset_group("u_fetch", fetch);
      upset_group("u_table", table_regs);
      upset_group("u_tag", tag);
      upset_group("u_retire", retire);
      upset_group("rest of u_sched", sched_rest);
      upset_group("u_csr ring indexes", ring);
      upset_group("rest of u_csr", csr_rest, 20);
      injector.check_stat("after the scheduler and ring upsets");

      if (shadow.size() == 0) tb_error("u_csr shadow contexts: no triplicated register found");
      else shadow_commits(shadow);

      // tag buffer in use, an abort of a full ring under upsets
      for (int round = 0; round < 3 && tag.size() > 0; round++) begin
        int unsigned abort_cycle;
        int unsigned t;
        int          q = 1;
        stop_traffic = 1;
        wait (traffic_idle);
        wait_queue(q, 60000);
        for (int i = 0; i < env.ring_size(q); i++) begin
          mrn_tb_job job = dec_job(q, OP_DEC_UCI, 117, 1024, 4.0);
          env.queue_job(job);
        end
        env.doorbell(q);
        env.clocks($urandom_range(900, 200));
        abort_queue(q, abort_cycle);
        repeat (40) begin
          env.clocks($urandom_range(20, 1));
          injector.inject_random(tag[$urandom_range(tag.size() - 1, 0)], t);
        end
        wait_queue(q, 60000);
        resume_after_abort(q);
        start_traffic();
      end

      injector.select('{".u_sched.", ".u_csr."}, none, all);
      if (all.size() > 0) begin
        offsets(all);
        injector.clear_stat();
        injector.check_stat("after STAT_CLEAR[3]");
        for (int i = 0; i < 8; i++) begin
          int unsigned t;
          injector.inject_random(all[$urandom_range(all.size() - 1, 0)], t);
          if (i % 2) fork
            injector.clear_stat();
          join
          injector.check_stat("around STAT_CLEAR[3]");
        end
      end
      if (injector.status_before == 0 || injector.status_after == 0 || injector.stat_before == 0 ||
          injector.stat_after == 0)
        tb_error($sformatf("offsets not reached: UPSET_STATUS %0d before and %0d after, STAT_UPSET %0d before and %0d after",
                           injector.status_before, injector.status_after, injector.stat_before,
                           injector.stat_after));

      stop_and_drain();
      final_check(injector.stat_at(env.apb_vif.cycle + 16), injector.status_at(env.apb_vif.cycle + 16));
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_upset_test_select(string name);
    if (name == "upset_random" || has_text(name, "upset_random_")) begin
      test_upset_random t = new();
      return t;
    end
    case (name)
      "upset_directed": begin test_upset_directed t = new(); return t; end
      default: return null;
    endcase
  endfunction

endpackage
