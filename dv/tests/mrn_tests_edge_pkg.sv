// =============================================================================
// mrn_tests_edge_pkg.sv
// Marked decoder roots and combining jobs refused by rule 7
// =============================================================================

package mrn_tests_edge_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;

  // ===========================================================================
  // Rate-1 and single-parity-check roots at N = 32
  // ===========================================================================
  class test_dec_root_node extends mrn_test;
    // Rate-1 root (A = 21, K = 32) in transmission order, and its outcome at
    // 32 elements a path from the fork steps of the root
    localparam byte RATE1_LLR[32] = '{6, 9, 7, 5, 12, -8, -9, 12, 5, -4, 0, -3, -11, 14, 8, 0,
                                      -1, 4, -5, 0, 6, -1, 16, -5, -12, -13, -4, 3, 4, -16, 6, 5};
    localparam byte unsigned RATE1_PAYLOAD[3] = '{8'h3F, 8'h6F, 8'h05};

    // Single-parity-check root (A = 20, K = 31) that passes CRC at L = 4 and 8
    // only when the root is decoded as one node
    localparam byte SPC_LLR[32] = '{-1, -5, 0, 3, -7, -8, -6, 8, -3, 6, 14, -19, 6, 13, 12, -3,
                                    4, -3, 5, -5, -3, 8, 2, -8, -4, -8, 13, -6, -14, 6, 18, 6};

    int        jobs_per_list = 120;
    int        split_min     = 8;
    int        jobs_max      = 400;
    mrn_tb_job directed[$];
    mrn_tb_job noisy[$];

    function int half_pe();
      return PE_PER_PATH / 2;
    endfunction

    function int model_decode(mrn_tb_job job, int list_log2, int pe, output int metric,
                              output byte unsigned payload[0:1023]);
      byte comb_in[0:1023];
      byte comb_out[0:1023];
      foreach (comb_in[i]) comb_in[i] = 0;
      return mrn_model_decode(job.op, job.a_len, job.e_len, job.rnti, list_log2, pe, 0, job.llr,
                              0, comb_in, comb_out, metric, payload);
    endfunction

    // A job whose outcome changes when the root of 32 is split into two
    // children of 16. Only such a job tells the two decoders apart.
    function bit split_changes(mrn_tb_job job, int list_log2);
      int           metric;
      int           split_metric;
      int           status;
      int           split_status;
      byte unsigned payload[0:1023];
      byte unsigned split_payload[0:1023];
      if (PE_PER_PATH < 32) return 0;
      status       = model_decode(job, list_log2, PE_PER_PATH, metric, payload);
      split_status = model_decode(job, list_log2, half_pe(), split_metric, split_payload);
      if (status != split_status || metric != split_metric) return 1;
      for (int b = 0; b < (job.a_len + 7) / 8; b++) if (payload[b] != split_payload[b]) return 1;
      return 0;
    endfunction

    function mrn_tb_job fixed_job(int q, int a_len, byte llr[32]);
      mrn_tb_job job = env.gen.make(OP_DEC_UCI, a_len, 32);
      job.q = q;
      foreach (job.llr[i]) job.llr[i] = (i < 32) ? llr[i] : 8'sd0;
      return job;
    endfunction

    // The issue's outcome follows from sections 11.3 and 11.4 by hand, so the
    // model is held to it before any record is compared with the model.
    function void check_model();
      mrn_tb_job    job = fixed_job(0, 21, RATE1_LLR);
      int           metric;
      int           status;
      byte unsigned payload[0:1023];
      for (int list_log2 = 1; list_log2 <= 3; list_log2 += 2) begin
        status = model_decode(job, list_log2, 32, metric, payload);
        if (status != ST_CRC_FAIL || metric != 0 || payload[0] != RATE1_PAYLOAD[0] ||
            payload[1] != RATE1_PAYLOAD[1] || payload[2] != RATE1_PAYLOAD[2])
          tb_error($sformatf("model at L=%0d gives status %0d metric %0d payload %02h %02h %02h for the Rate-1 root",
                             1 << list_log2, status, metric, payload[0], payload[1], payload[2]));
      end
    endfunction

    function void check_directed(mrn_tb_job job);
      string seen = "";
      for (int b = 0; b < 3; b++) seen = {seen, $sformatf(" %02h", env.axi.peek(job.out_addr + b))};
      tb_info($sformatf("%s L=%0d: status %0d metric %0d payload%s", job.name(),
                        1 << job.cap_ctx[2:1], job.status_seen, job.metric_seen, seen));
      if (job.a_len != 21 || PE_PER_PATH < 32 || job.done_count != 1) return;
      if (job.status_seen != ST_CRC_FAIL || job.metric_seen != 0)
        tb_error($sformatf("%s: Rate-1 root gives status %0d metric %0d, expected CRC_FAIL 0",
                           job.name(), job.status_seen, job.metric_seen));
      if (seen != " 3f 6f 05")
        tb_error($sformatf("%s: Rate-1 root payload%s, expected 3f 6f 05", job.name(), seen));
    endfunction

    // Records that differ from the model, per list size
    function void summary(int split_changed[4]);
      int jobs[4];
      int differ[4];
      foreach (noisy[i]) begin
        mrn_tb_job    job = noisy[i];
        int           list_log2 = job.cap_ctx[2:1];
        int           metric;
        int           status;
        byte unsigned payload[0:1023];
        bit           wrong;
        if (job.done_count == 0) continue;
        jobs[list_log2]++;
        status = model_decode(job, list_log2, PE_PER_PATH, metric, payload);
        wrong  = (job.status_seen != status) || (job.metric_seen != metric);
        for (int b = 0; b < (job.a_len + 7) / 8; b++)
          if (env.axi.peek(job.out_addr + b) != payload[b]) wrong = 1;
        differ[list_log2] += wrong;
      end
      for (int l = 1; l <= MAX_LIST_LOG2; l++)
        $display("TB: L=%0d: %0d noisy jobs at N = 32, %0d that change when the root is split, %0d differ from the model",
                 1 << l, jobs[l], split_changed[l], differ[l]);
    endfunction

    virtual task body();
      int split_changed[4];
      int count[4];
      int queue_of[4];
      int q = 0;

      check_model();
      for (int l = 1; l <= MAX_LIST_LOG2; l++) begin
        queue_of[l] = q;
        env.setup_queue(q, 6, dec_ctx(l, 0));
        q++;
      end

      // directed roots at the largest L and at L = 2
      begin
        int lists[2] = '{MAX_LIST_LOG2, 1};
        foreach (lists[i]) begin
          mrn_tb_job job = fixed_job(queue_of[lists[i]], 21, RATE1_LLR);
          directed.push_back(job);
          env.submit(job);
        end
        directed.push_back(fixed_job(queue_of[MAX_LIST_LOG2], 20, SPC_LLR));
        env.submit(directed[$]);
      end
      env.wait_done(50000);
      foreach (directed[i]) check_directed(directed[i]);

      // Noisy jobs until every list size has its count and, where the root is
      // marked, enough jobs whose outcome depends on it
      for (int l = 1; l <= MAX_LIST_LOG2; l++) begin
        while (count[l] < jobs_max &&
               (count[l] < jobs_per_list || (PE_PER_PATH >= 32 && split_changed[l] < split_min)))
        begin
          int        a_len = (count[l] % 2 == 0) ? 20 : 21;
          real       es_n0 = 1.0 + 4.0 * real'($urandom_range(1000, 0)) / 1000.0;
          mrn_tb_job job   = dec_job(queue_of[l], OP_DEC_UCI, a_len, 32, es_n0);
          split_changed[l] += split_changes(job, l);
          count[l]++;
          noisy.push_back(job);
          env.submit(job);
        end
        if (PE_PER_PATH >= 32 && split_changed[l] < split_min)
          tb_error($sformatf("L=%0d: only %0d of %0d jobs depend on the root node", 1 << l,
                             split_changed[l], count[l]));
      end
      env.wait_done(400000);
      summary(split_changed);
    endtask
  endclass

  // ===========================================================================
  // Combining jobs with COMB_FIRST refused under rule 7
  // ===========================================================================
  class test_comb_bad_desc extends mrn_test;
    localparam int CASE_WAIT = 60000;

    int entries;
    int resets;

    // The current slot of a buffer after a block reset is not the one the
    // scoreboard followed, so every reset moves the cases to unused buffers.
    function int main_buf();
      return 1 + 2 * resets;
    endfunction

    function int other_buf();
      return 2 + 2 * resets;
    endfunction

    function bit record_comb_valid(mrn_tb_job job);
      bit [31:0] word = env.sb.record_word(job, 0);
      return word[19];
    endfunction

    function mrn_tb_job comb_job(int q, int buffer, int a_len, int e_len, bit first, bit last);
      mrn_tb_job job = dec_job(q, OP_DEC_UCI, a_len, e_len, 2.0);
      job.comb_buf   = buffer;
      job.comb_first = first;
      job.comb_last  = last;
      return job;
    endfunction

    // status and COMB_VALID of a refused COMB_FIRST job from section 16
    function void expect_refused(mrn_tb_job job, string what);
      if (job.done_count != 1) return;
      if (job.status_seen != ST_BAD_DESC)
        tb_error($sformatf("%s: %s status %0d, expected BAD_DESC", job.name(), what,
                           job.status_seen));
      if (record_comb_valid(job) != 1'b0)
        tb_error($sformatf("%s: %s COMB_VALID 1, expected 0", job.name(), what));
    endfunction

    function void show(mrn_tb_job jobs[$], string what);
      foreach (jobs[i])
        tb_info($sformatf("%s: %s: %s", what, jobs[i].name(), (jobs[i].done_count == 0) ?
                          "no record" : $sformatf("status %0d COMB_VALID %0d metric %0d",
                                                  jobs[i].status_seen,
                                                  record_comb_valid(jobs[i]),
                                                  jobs[i].metric_seen)));
    endfunction

    task setup_queues();
      env.setup_queue(0, 3, dec_ctx(1, 0, 1'b1));
      env.setup_queue(1, 6, dec_ctx(1, 0, 1'b1));
      env.setup_queue(2, 3, dec_ctx(0, 0, 1'b1));
    endtask

    // A queue left with jobs that never complete is reset, so that the next
    // case starts clean and shows its own outcome.
    task settle(mrn_tb_job jobs[$], string what);
      env.wait_done(CASE_WAIT);
      show(jobs, what);
      if (env.sb.pending() == 0) return;
      tb_error($sformatf("%s: %0d jobs without a record after %0d cycles, block reset",
                         what, env.sb.pending(), CASE_WAIT));
      resets++;
      reset_dut();
      env.apb.write(REG_COMB_BASE, COMB_REGION);
      env.poll_on = 1;
      setup_queues();
    endtask

    // Descriptor 1 of the case breaks rule 7 while descriptor 0 holds the lock
    task bad_second(int a_len, int e_len);
      mrn_tb_job jobs[$];
      string     what = $sformatf("COMB_FIRST with A %0d E %0d behind a sequence start", a_len,
                                  e_len);
      jobs.push_back(comb_job(0, main_buf(), 40, 120, 1'b1, 1'b0));
      jobs.push_back(comb_job(0, main_buf(), a_len, e_len, 1'b1, 1'b0));
      jobs.push_back(comb_job(0, main_buf(), 40, 120, 1'b0, 1'b0));
      foreach (jobs[i]) env.queue_job(jobs[i]);
      env.doorbell(0);
      settle(jobs, what);
      expect_refused(jobs[1], what);
      if (jobs[2].done_count == 1 && record_comb_valid(jobs[2]) != 1'b1)
        tb_error($sformatf("%s: repetition after the refused job has COMB_VALID 0", what));
    endtask

    // More refused COMB_FIRST jobs than the job table has entries, on two
    // buffers, then good sequences on both
    task bad_many();
      mrn_tb_job jobs[$];
      int        a_set[4] = '{11, 40, 40, 1013};
      int        e_set[4] = '{120, 8193, 8292, 1087};
      string     what = $sformatf("%0d refused COMB_FIRST jobs", entries + 4);
      jobs.push_back(comb_job(1, main_buf(), 40, 120, 1'b1, 1'b0));
      for (int i = 0; i < entries + 4; i++) begin
        int buffer = (i % 3 == 2) ? other_buf() : main_buf();
        jobs.push_back(comb_job(1, buffer, a_set[i % 4], e_set[i % 4], 1'b1, 1'b0));
      end
      jobs.push_back(comb_job(1, main_buf(), 40, 120, 1'b0, 1'b0));
      jobs.push_back(comb_job(1, other_buf(), 117, 1024, 1'b1, 1'b0));
      jobs.push_back(comb_job(1, other_buf(), 117, 1024, 1'b0, 1'b0));
      jobs.push_back(comb_job(1, main_buf(), 40, 120, 1'b0, 1'b1));
      jobs.push_back(comb_job(1, other_buf(), 117, 1024, 1'b0, 1'b1));
      foreach (jobs[i]) env.queue_job(jobs[i]);
      env.doorbell(1);
      settle(jobs, what);
      for (int i = 1; i <= entries + 4; i++) expect_refused(jobs[i], what);
    endtask

    // Both buffers must have no owner left, so sequences of another queue run.
    task lock_free();
      mrn_tb_job jobs[$];
      jobs.push_back(comb_job(2, main_buf(), 40, 120, 1'b1, 1'b0));
      jobs.push_back(comb_job(2, other_buf(), 40, 120, 1'b1, 1'b0));
      jobs.push_back(comb_job(2, main_buf(), 40, 120, 1'b0, 1'b1));
      foreach (jobs[i]) env.queue_job(jobs[i]);
      env.doorbell(2);
      if (resets > 0) tb_info("the buffers of this case had no refused jobs since the last reset");
      settle(jobs, "sequences of another queue on both buffers");
    endtask

    virtual task body();
      bit [31:0] id;
      env.apb.read(REG_ID, id);
      entries = id[29:24];
      tb_info($sformatf("%0d job table entries", entries));
      setup_queues();
      bad_second(11, 120);
      bad_second(40, 8193);
      bad_second(40, 8292);
      bad_many();
      lock_free();
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_edge_test_select(string name);
    case (name)
      "dec_root_node": begin test_dec_root_node t = new(); return t; end
      "comb_bad_desc": begin test_comb_bad_desc t = new(); return t; end
      default:         return null;
    endcase
  endfunction

endpackage
