// =============================================================================
// mrn_tests_list_pkg.sv
// List decoding tests under random load and corner cases
// =============================================================================

package mrn_tests_list_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;

  // ===========================================================================
  // Operating points
  // ===========================================================================
  // Gap to the QPSK Shannon limit at a block error rate of 3e-2 and L = 8, fitted by
  // dv/py/list_snr.py over 1, 1/sqrt(K), log2(E/N) for repetition, log2(N), R, R^2, R^3
  localparam real GAP_FIT[7] = '{-3.377, 6.642, 0.550, 0.393, 6.502, -14.739, 11.111};

  function automatic real list_snr_db(int op, int a_len, int e_len);
    int  k_len = a_len + crc_len(op, a_len);
    int  n_len = 1 << n_log_of(op, a_len, e_len);
    real rate  = real'(k_len) / real'(e_len);
    real ratio = (e_len > n_len) ? real'(e_len) / real'(n_len) : 1.0;
    real terms[7];
    real gap = 0.0;
    terms = '{1.0, 1.0 / $sqrt(real'(k_len)), $ln(ratio) / $ln(2.0), $ln(real'(n_len)) / $ln(2.0),
              rate, rate ** 2, rate ** 3};
    foreach (terms[i]) gap += GAP_FIT[i] * terms[i];
    return 10.0 * $log10(2.0 ** (2.0 * rate) - 1.0) + gap;
  endfunction

  // ===========================================================================
  // Base of the list tests
  // ===========================================================================
  class mrn_list_test extends mrn_test;
    mrn_tb_job list_jobs[$];
    int        queues;

    function int list_queues();
      return (NUM_QUEUES < 4) ? NUM_QUEUES : 4;
    endfunction

    // -------------------------------------------------------------------------
    // Random (op, A, E) whose mother code length lies in [n_lo, n_hi]
    // -------------------------------------------------------------------------
    function void draw_point(int n_lo, int n_hi, output int op, output int a_len,
                             output int e_len);
      int n_len;
      do begin
        op = ($urandom_range(2, 0) == 0) ? OP_DEC_DCI : OP_DEC_UCI;
        if (op == OP_DEC_DCI) a_len = $urandom_range(140, 12);
        else if ($urandom_range(3, 0) == 0) a_len = $urandom_range(19, 12);
        else if ($urandom_range(1, 0) == 0) a_len = $urandom_range(120, 20);
        else a_len = $urandom_range(1012, 20);
        e_len = log_uniform(a_len + crc_len(op, a_len) + npc_of(op, a_len), 8192);
        n_len = 1 << n_log_of(op, a_len, e_len);
      end while (!limits_ok(op, a_len, e_len) || n_len < n_lo || n_len > n_hi);
    endfunction

    function int log_uniform(int lo, int hi);
      real position = real'($urandom_range(1000000, 0)) / 1000000.0;
      int  value    = int'($exp($ln(real'(lo)) + position * ($ln(real'(hi)) - $ln(real'(lo)))));
      if (value < lo) value = lo;
      if (value > hi) value = hi;
      return value;
    endfunction

    // AWGN job near its operating point, a wrong RNTI on some DCI jobs. The LLRs
    // of a queue with an LLR shift are scaled up by 2^(shift + 1), because the
    // arithmetic shift rounds towards minus infinity and long repetition sums
    // that bias.
    function mrn_tb_job noisy_job(int q, int op, int a_len, int e_len, real spread_lo = -0.5,
                                  real spread_hi = 0.5, int shift = 0);
      real       offset = spread_lo + (spread_hi - spread_lo) *
                          real'($urandom_range(1000, 0)) / 1000.0;
      mrn_tb_job job    = env.gen.make(op, a_len, e_len);
      job.q = q;
      env.make_llrs(job, list_snr_db(op, a_len, e_len) + offset, 20,
                    (shift > 0) ? 2.0 * (1 << (shift + 1)) : 2.0);
      if (op == OP_DEC_DCI && $urandom_range(4, 0) == 0)
        job.rnti = job.enc_rnti ^ 16'(1 << $urandom_range(15, 0));
      return job;
    endfunction

    task submit_list(mrn_tb_job job);
      list_jobs.push_back(job);
      env.submit(job);
    endtask

    // -------------------------------------------------------------------------
    // Checks beyond the scoreboard
    // -------------------------------------------------------------------------
    // The record's cycle count cannot exceed the time from capture to record.
    function void check_cycles();
      foreach (list_jobs[i]) begin
        mrn_tb_job job = list_jobs[i];
        if (job.done_count == 0 || !(job.status_seen inside {ST_OK, ST_CRC_FAIL})) continue;
        if (job.cycles_seen > job.done_cycle - job.capture_cycle)
          tb_error($sformatf("%s: %0d cycles reported, %0d from capture to record", job.name(),
                             job.cycles_seen, job.done_cycle - job.capture_cycle));
      end
    endfunction

    // Tallies per list size: block errors of jobs with the right RNTI, and
    // decodes whose outcome differs from L = 1
    function void summary(int min_each = 0);
      int decodes[4];
      int failed[4];
      int changed[4];
      int errors[4];
      int clean[4];
      foreach (list_jobs[i]) begin
        mrn_tb_job    job = list_jobs[i];
        int           list_log2;
        int           metric;
        int           status;
        byte unsigned payload[0:1023];
        byte unsigned single[0:1023];
        byte          comb_in[0:1023];
        byte          comb_out[0:1023];
        bit           differs;
        if (job.done_count == 0 || !(job.status_seen inside {ST_OK, ST_CRC_FAIL})) continue;
        list_log2 = job.cap_ctx[2:1];
        decodes[list_log2]++;
        if (job.status_seen == ST_CRC_FAIL) failed[list_log2]++;
        foreach (comb_in[b]) comb_in[b] = 0;
        status = mrn_model_decode(job.op, job.a_len, job.e_len, job.rnti, list_log2,
                                  PE_PER_PATH, job.cap_ctx[5:3], job.llr, 0, comb_in, comb_out,
                                  metric, payload);
        if (job.rnti == job.enc_rnti) begin
          bit wrong = (status != ST_OK);
          for (int b = 0; b < (job.a_len + 7) / 8; b++) if (payload[b] != job.payload[b]) wrong = 1;
          clean[list_log2]++;
          errors[list_log2] += wrong;
          if (wrong)
            tb_info($sformatf("%s: block error at L=%0d, shift %0d", job.name(), 1 << list_log2,
                              job.cap_ctx[5:3]));
        end
        if (list_log2 == 0) continue;
        differs = mrn_model_decode(job.op, job.a_len, job.e_len, job.rnti, 0, PE_PER_PATH,
                                   job.cap_ctx[5:3], job.llr, 0, comb_in, comb_out, metric,
                                   single) != status;
        for (int b = 0; b < (job.a_len + 7) / 8; b++) if (payload[b] != single[b]) differs = 1;
        if (differs) changed[list_log2]++;
      end
      for (int l = 0; l <= MAX_LIST_LOG2; l++) begin
        $display("TB: L=%0d: %0d decodes, %0d CRC_FAIL, %0d block errors in %0d, %0d decided otherwise than at L=1",
                 1 << l, decodes[l], failed[l], errors[l], clean[l], changed[l]);
        if (decodes[l] < min_each)
          tb_error($sformatf("only %0d decodes at L=%0d", decodes[l], 1 << l));
        if (l > 0 && min_each > 0 && decodes[l] >= 20 && changed[l] == 0)
          tb_error($sformatf("no decode at L=%0d where the list changed the outcome", 1 << l));
      end
    endfunction
  endclass

  // ===========================================================================
  // Random list decoding near the operating point
  // ===========================================================================
  class test_list_rand extends mrn_list_test;
    int n_lo;
    int n_hi;
    int count;
    int min_each;

    function new(int n_lo, int n_hi, int count, int min_each);
      this.n_lo     = n_lo;
      this.n_hi     = n_hi;
      this.count    = count;
      this.min_each = min_each;
    endfunction

    virtual task body();
      int plusarg_count;
      int round = 0;
      if ($value$plusargs("LIST_JOBS=%d", plusarg_count)) count = plusarg_count;
      queues = list_queues();
      env.axi.set_backpressure(4, 30);

      // List sizes rotate over the queues, so that each size gets its share. Queue 1
      // keeps an LLR shift of 1, because a job's LLR scale is chosen when it is queued.
      for (int q = 0; q < queues; q++)
        env.setup_queue(q, 5, dec_ctx(q % (MAX_LIST_LOG2 + 1), q == 1, 0, $urandom_range(3, 0)));

      for (int n = 0; n < count; n++) begin
        int op;
        int a_len;
        int e_len;
        int q = $urandom_range(queues - 1, 0);
        draw_point(n_lo, n_hi, op, a_len, e_len);
        submit_list(noisy_job(q, op, a_len, e_len, -0.3, 0.7, q == 1));
        if (n % 30 == 29) begin
          round++;
          for (int r = 0; r < queues; r++)
            env.commit(r, dec_ctx((r + round) % (MAX_LIST_LOG2 + 1), r == 1, 0,
                                  $urandom_range(3, 0)));
        end
      end
      env.wait_done(1500000);
      check_cycles();
      summary(min_each);
    endtask
  endclass

  // ===========================================================================
  // Tied and reordered survivors passing CRC
  // ===========================================================================
  class test_list_tie extends mrn_list_test;
    // Blocks from dv/py/list_ties.py, each a line of
    // L_LOG2 PE KIND A E WINNER METRIC and E LLRs
    string case_file = "dv/tests/cases/list_ties.txt";

    // Winner and metric again from the model's survivors, by the final choice rule
    function void recheck(mrn_tb_job job, int list_log2, int exp_winner, int exp_metric);
      int           slots;
      int           winner;
      int           metric;
      int           metrics[0:7];
      int           fork_metrics[0:7];
      byte unsigned passes[0:7];
      int           last_fork;
      byte unsigned payload[0:1023];
      int           best = -1;
      int           status;
      string        text = "";
      status = mrn_model_decode_list(job.op, job.a_len, job.e_len, job.rnti, list_log2,
                                     PE_PER_PATH, 0, job.llr, slots, winner, metric, metrics,
                                     fork_metrics, passes, last_fork, payload);
      for (int s = 0; s < slots; s++) begin
        if (passes[s] && (best < 0 || metrics[s] < metrics[best])) best = s;
        text = {text, $sformatf(" %0d:%0d/%0d%s", s, fork_metrics[s], metrics[s],
                                passes[s] ? "p" : "")};
      end
      tb_info($sformatf("%s L=%0d: slot fork/final metrics%s, last fork at u %0d", job.name(),
                        1 << list_log2, text, last_fork));
      if (status != ST_OK || best != exp_winner || metrics[best] != exp_metric || winner != best)
        tb_error($sformatf("%s: case file gives slot %0d metric %0d, model survivors give slot %0d metric %0d",
                           job.name(), exp_winner, exp_metric, best, best >= 0 ? metrics[best] : 0));
    endfunction

    virtual task body();
      int    file;
      int    kinds[string];
      string kind;
      int    list_log2;
      int    pe;
      int    a_len;
      int    e_len;
      int    winner;
      int    metric;
      int    value;
      string line;
      bit    reordered = 0;

      for (int l = 1; l <= MAX_LIST_LOG2; l++) env.setup_queue(l - 1, 5, dec_ctx(l, 0));
      file = $fopen(case_file, "r");
      if (file == 0) begin
        tb_error($sformatf("cannot open %s", case_file));
        return;
      end

      while (!$feof(file)) begin
        mrn_tb_job job;
        if ($fscanf(file, "%s", line) != 1) break;
        if (line == "#") begin
          void'($fgets(line, file));
          continue;
        end
        list_log2 = line.atoi();
        if ($fscanf(file, "%d %s %d %d %d %d", pe, kind, a_len, e_len, winner, metric) != 6) begin
          tb_error("case file line cut short");
          break;
        end
        job = env.gen.make(OP_DEC_UCI, a_len, e_len);
        for (int i = 0; i < e_len; i++) begin
          if ($fscanf(file, "%d", value) != 1) tb_error("case file line cut short");
          job.llr[i] = byte'(value);
        end
        if (pe != PE_PER_PATH || list_log2 > MAX_LIST_LOG2) continue;
        job.q = list_log2 - 1;
        recheck(job, list_log2, winner, metric);
        kinds[$sformatf("L=%0d %s", 1 << list_log2, kind)]++;
        submit_list(job);
      end
      $fclose(file);

      foreach (kinds[name]) $display("TB: %s: %0d blocks", name, kinds[name]);
      for (int l = 1; l <= MAX_LIST_LOG2; l++) begin
        if (!kinds.exists($sformatf("L=%0d tie", 1 << l)))
          tb_error($sformatf("no tied block at L=%0d", 1 << l));
        if (kinds.exists($sformatf("L=%0d reorder", 1 << l))) reordered = 1;
      end
      if (!reordered) tb_error("no block where trailing penalties reorder the passing survivors");
      env.wait_done(200000);
      check_cycles();
    endtask
  endclass

  // ===========================================================================
  // N = 32 and N = 1,024 back to back while L changes
  // ===========================================================================
  class test_list_alt_nl extends mrn_list_test;
    mrn_desc_monitor monitor;
    int              list_next[16];
    int              commits;
    bit              stop;
    int              seen[4][2];

    // A commit after each descriptor of queues 0 and 1 changes L, landing after its capture.
    task committer();
      while (!stop) begin
        int q;
        int delay;
        @(monitor.desc_done);
        q = monitor.desc_q;
        if (q > 1) continue;
        delay = $urandom_range(12, 1);
        fork
          begin
            automatic int queue = q;
            automatic int wait_cycles = delay;
            env.clocks(wait_cycles);
            list_next[queue] = (list_next[queue] + 1 + $urandom_range(MAX_LIST_LOG2 - 1, 0)) %
                               (MAX_LIST_LOG2 + 1);
            env.commit(queue, dec_ctx(list_next[queue], 0));
            commits++;
          end
        join_none
      end
    endtask

    virtual task body();
      int pairs = 24;
      monitor = new(env);
      env.axi.set_backpressure(3, 20);
      env.setup_queue(0, 5, dec_ctx(0, 0));
      env.setup_queue(1, 5, dec_ctx(0, 0));
      fork
        monitor.run();
        committer();
      join_none

      // DEC_UCI alternates N = 32 and N = 1,024, and DEC_DCI its own extremes 64 and 512.
      for (int i = 0; i < pairs; i++) begin
        int a_len = $urandom_range(14, 12);
        submit_list(noisy_job(0, OP_DEC_UCI, a_len, $urandom_range(32, a_len + 9)));
        a_len = $urandom_range(24, 12);
        submit_list(noisy_job(1, OP_DEC_DCI, a_len, $urandom_range(64, a_len + 24)));
        a_len = $urandom_range(359, 60);
        submit_list(noisy_job(0, OP_DEC_UCI, a_len, $urandom_range(2048, 1024)));
        submit_list(noisy_job(1, OP_DEC_DCI, $urandom_range(140, 60), $urandom_range(1024, 600)));
      end
      env.wait_done(400000);
      stop = 1;

      foreach (list_jobs[i]) begin
        mrn_tb_job job = list_jobs[i];
        int n_log = n_log_of(job.op, job.a_len, job.e_len);
        if (!(n_log inside {5, 6, 9, 10}))
          tb_error($sformatf("%s: N = %0d is not an extreme", job.name(), 1 << n_log));
        if (job.done_count == 0) continue;
        if (job.op == OP_DEC_UCI) seen[job.cap_ctx[2:1]][n_log == 10]++;
      end
      for (int l = 0; l <= MAX_LIST_LOG2; l++) begin
        $display("TB: L=%0d: %0d jobs at N=32, %0d at N=1024", 1 << l, seen[l][0], seen[l][1]);
        if (seen[l][0] == 0 || seen[l][1] == 0)
          tb_error($sformatf("L=%0d missed N=32 or N=1024", 1 << l));
      end
      $display("TB: %0d commits between fetches", commits);
      check_cycles();
      summary();
    endtask
  endclass

  // ===========================================================================
  // Long repetition with saturating sums
  // ===========================================================================
  class test_list_rep_sat extends mrn_list_test;
    // Saturating LLR patterns: codeword at +-127 and -128, full-range bytes, or
    // heavy noise scaled until most bytes clip.
    function void sat_llrs(mrn_tb_job job, int style);
      byte unsigned codeword[0:1023];
      int           enc_op   = (job.op == OP_DEC_DCI) ? OP_ENC_DCI : OP_ENC_UCI;
      int           e_len    = job.e_len;
      real          es_n0_db = -12.0;
      real          scale    = 600.0;
      mrn_model_encode(enc_op, job.a_len, job.e_len, job.enc_rnti, job.payload, codeword);
      foreach (job.llr[i]) job.llr[i] = 0;
      case (style)
        0: for (int i = 0; i < job.e_len; i++)
             job.llr[i] = codeword[i / 8][i % 8] ? byte'(-128 + $urandom_range(1, 0)) : 8'sd127;
        1: for (int i = 0; i < job.e_len; i++) job.llr[i] = byte'($urandom);
        default: mrn_tb_llr_src::awgn(codeword, e_len, es_n0_db, scale, job.llr);
      endcase
    endfunction

    function mrn_tb_job sat_job(int q, int op, int a_len, int e_len, int style);
      mrn_tb_job job = env.gen.make(op, a_len, e_len);
      job.q = q;
      sat_llrs(job, style);
      return job;
    endfunction

    virtual task body();
      // E = 8,192 at the smallest N the construction allows, and the largest E at N = 32 and 64
      int ops[]    = '{OP_DEC_UCI, OP_DEC_UCI, OP_DEC_DCI, OP_DEC_UCI, OP_DEC_UCI, OP_DEC_UCI};
      int a_set[]  = '{12, 19, 12, 12, 14, 29};
      int e_set[]  = '{8192, 8192, 8192, 36, 36, 72};
      int shifts[] = '{0, 7};
      int nq       = list_queues();
      env.axi.set_backpressure(3, 20);

      // queues 0 and 1 without combining, 2 and 3 with it, shift 0 and 7
      for (int q = 0; q < nq; q++)
        env.setup_queue(q, 5, dec_ctx(MAX_LIST_LOG2 - (q % 2), shifts[q % 2], q >= 2));

      foreach (a_set[p]) begin
        for (int style = 0; style < 3; style++) begin
          for (int q = 0; q < 2 && q < nq; q++)
            submit_list(sat_job(q, ops[p], a_set[p], e_set[p], style));

          // a combining sequence of three on buffers of the combining queues
          for (int q = 2; q < nq; q++) begin
            for (int r = 0; r < 3; r++) begin
              mrn_tb_job job = sat_job(q, ops[p], a_set[p], e_set[p], (style + r) % 3);
              job.comb_buf   = (2 * p + q) % NUM_COMB_BUFS;
              job.comb_first = (r == 0);
              job.comb_last  = (r == 2);
              submit_list(job);
            end
          end
        end
      end

      // every list size at the longest repetition
      for (int l = 0; l <= MAX_LIST_LOG2; l++) begin
        env.commit(0, dec_ctx(l, $urandom_range(1, 0) ? 7 : 0));
        submit_list(sat_job(0, OP_DEC_UCI, 12, 8192, l % 3));
        submit_list(sat_job(0, OP_DEC_UCI, 13, 36, (l + 1) % 3));
      end
      env.wait_done(400000);
      check_cycles();
    endtask
  endclass

  // ===========================================================================
  // Commits in the capture cycle of a fetch on the same queue
  // ===========================================================================
  class test_list_commit_fetch extends mrn_list_test;
    mrn_desc_monitor monitor;
    bit              stop;
    int              aimed;
    bit              class_flip[16];
    int              offsets[int];

    function int hits(int offset);
      return offsets.exists(offset) ? offsets[offset] : 0;
    endfunction

    function int gens_checked(int nq);
      int total = 0;
      for (int q = 0; q < nq; q++) total += env.sb.gens_checked[q];
      return total;
    endfunction

    function bit [15:0] next_ctx(int q);
      bit decode = (q != 2);
      // An occasional commit of the other class makes a capture visible as BAD_DESC.
      if (!class_flip[q] && $urandom_range(7, 0) == 0) begin
        class_flip[q] = 1;
        decode = !decode;
      end else class_flip[q] = 0;
      if (decode) return dec_ctx($urandom_range(MAX_LIST_LOG2, 0), $urandom_range(2, 0), 0,
                                 $urandom_range(3, 0), $urandom_range(IRQ_GROUPS - 1, 0));
      return enc_ctx($urandom_range(3, 0), $urandom_range(IRQ_GROUPS - 1, 0));
    endfunction

    // A commit is aimed at a planned descriptor read one cycle before its capture
    // boundary, at it or one cycle after it, and the offset reached is measured
    // from the real last beat. The shadow context is written ahead, so the commit
    // is a single access.
    task committer();
      while (!stop) begin
        int          q;
        int unsigned last_beat;
        int unsigned commit_cycle;
        int          done;
        int          offset;
        bit          placed;
        @(posedge env.apb_vif.clk);
        if (!desc_planned(-1, q, last_beat)) continue;
        if ($urandom_range(3, 0) == 0) continue;
        done = monitor.done_count[q];
        commit_aimed(q, last_beat, COMMIT_BOUNDARY + $urandom_range(2, 0) - 1, placed);
        if (!placed) continue;
        aimed++;
        commit_cycle = env.apb.last_cycle;
        env.apb.qwrite(q, Q_SHADOW_CTX, next_ctx(q));
        while (monitor.done_count[q] == done) @(posedge env.apb_vif.clk);
        offset = int'(commit_cycle) - int'(monitor.last_beat[q]);
        offsets[offset] = hits(offset) + 1;
      end
    endtask

    virtual task body();
      int nq = list_queues();
      int count = 160;
      monitor = new(env);
      env.axi.set_backpressure(4, 30);
      env.axi.desc_lead = 4;

      // A slow poller keeps the APB free for the commits.
      env.poll_gap = 400;
      for (int q = 0; q < nq; q++) begin
        env.setup_queue(q, 4, (q == 2) ? enc_ctx() : dec_ctx(q % (MAX_LIST_LOG2 + 1), 0));
        env.apb.qwrite(q, Q_SHADOW_CTX, next_ctx(q));
      end
      fork
        monitor.run();
        committer();
      join_none

      for (int n = 0; n < count; n++) begin
        int q = $urandom_range(nq - 1, 0);
        if (q == 2) begin
          mrn_tb_job job = env.gen.random_op($urandom_range(1, 0) ? OP_ENC_DCI : OP_ENC_UCI, 1024);
          job.q = q;
          submit_list(job);
        end else begin
          int op;
          int a_len;
          int e_len;
          draw_point(32, 512, op, a_len, e_len);
          submit_list(noisy_job(q, op, a_len, e_len));
        end
      end
      env.wait_done(400000);
      stop = 1;
      $display("TB: %0d commits aimed, %0d one cycle before the boundary, %0d at it, %0d one cycle after, %0d elsewhere",
               aimed, hits(COMMIT_BOUNDARY - 1), hits(COMMIT_BOUNDARY), hits(COMMIT_BOUNDARY + 1),
               aimed - hits(COMMIT_BOUNDARY - 1) - hits(COMMIT_BOUNDARY) -
               hits(COMMIT_BOUNDARY + 1));
      tb_info($sformatf("%0d captured generations checked", gens_checked(nq)));
      foreach (offsets[offset])
        if (offset < COMMIT_BOUNDARY - 1 || offset > COMMIT_BOUNDARY + 1)
          tb_info($sformatf("%0d commits landed %0d cycles from the last beat", offsets[offset],
                            offset));
      if (hits(COMMIT_BOUNDARY) < count / 8)
        tb_error($sformatf("only %0d commits landed on the boundary", hits(COMMIT_BOUNDARY)));
      for (int side = -1; side <= 1; side += 2)
        if (hits(COMMIT_BOUNDARY + side) < count / 20)
          tb_error($sformatf("only %0d commits landed at boundary %0d", hits(COMMIT_BOUNDARY + side),
                             side));
      check_cycles();
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_list_test_select(string name);
    case (name)
      "list_rand_short": begin test_list_rand t = new(32, 128, 240, 25); return t; end
      "list_rand_mid":   begin test_list_rand t = new(256, 512, 160, 15); return t; end
      "list_rand_long":  begin test_list_rand t = new(1024, 1024, 80, 6); return t; end
      "list_tie":        begin test_list_tie t = new(); return t; end
      "list_alt_nl":     begin test_list_alt_nl t = new(); return t; end
      "list_rep_sat":    begin test_list_rep_sat t = new(); return t; end
      "list_commit_fetch": begin test_list_commit_fetch t = new(); return t; end
      default: return null;
    endcase
  endfunction

endpackage
