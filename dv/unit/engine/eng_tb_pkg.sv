// =============================================================================
// eng_tb_pkg.sv
// Engine unit testbench classes
// =============================================================================

package eng_tb_pkg;

  import mrn_cfg_pkg::*;
  import mrn_pkg::*;

  `include "mrn_model_dpi.svh"

  // ===========================================================================
  // Job with its tables, LLRs and expected result
  // ===========================================================================
  class eng_job;
    int           op;
    int           a_len;
    int           e_len;
    int           rnti;
    int           list_log2;
    int           cons_p;
    int           llr_shift;
    int           n_log;
    int           k_len;
    int           rm_mode;
    int           n_pc;
    int           n_pc_wm;
    int           job_id;
    int           ibuf;
    int           out_addr;
    bit           code_bad;
    bit           llr_err;
    bit           wr_err;
    bit           aborted;
    bit           released;
    bit           dropped;
    int           queue;
    string        label;

    byte unsigned frozen     [0:1023];
    byte unsigned pc         [0:1023];
    byte unsigned node       [0:2047];
    int           crc_col    [0:1024];
    int           ilv        [0: 163];
    byte          mother     [0:1023];

    int           exp_status;
    int           exp_metric;
    byte unsigned exp_payload[0:1023];

    function new(int op, int a_len, int e_len, int list_log2, string label);
      this.op        = op;
      this.a_len     = a_len;
      this.e_len     = e_len;
      this.list_log2 = list_log2;
      this.cons_p    = int'(PE_PER_PATH);
      this.label     = label;
      this.rnti      = int'($urandom_range(0, 65535));
      this.llr_shift = 0;
      this.out_addr  = int'($urandom_range(0, 32'h0fff_ffff)) & ~32'hf;
    endfunction

    function int n();
      return 1 << n_log;
    endfunction

    function crc_kind_e crc_kind();
      if (op == OP_DEC_DCI) return CRC_24C;
      return (a_len <= 19) ? CRC_6 : CRC_11;
    endfunction

    // tables from the model's construction at the job's list size
    function void construct();
      mrn_model_construct(op, a_len, e_len, list_log2, cons_p, n_log, k_len, rm_mode,
                          n_pc, n_pc_wm, frozen, pc, node, crc_col, ilv);
    endfunction

    // channel LLRs of an encoded random payload, amplitude and noise drawn
    function void make_llrs(int amplitude, int noise, int zero_pct);
      byte unsigned payload [0:1023];
      byte unsigned codeword[0:1023];
      byte          llr     [0:8191];
      int           value;
      int           enc_op;
      foreach (payload[i]) payload[i] = 8'($urandom);
      enc_op = (op == OP_DEC_DCI) ? int'(OP_ENC_DCI) : int'(OP_ENC_UCI);
      mrn_model_encode(enc_op, a_len, e_len, rnti, payload, codeword);
      foreach (llr[i]) llr[i] = 0;
      for (int i = 0; i < e_len; i++) begin
        value = codeword[i/8][i%8] ? -amplitude : amplitude;
        value += int'($urandom_range(0, 2 * noise)) - noise;
        if (int'($urandom_range(0, 99)) < zero_pct) value = 0;
        if (value > 127) value = 127;
        if (value < -128) value = -128;
        llr[i] = 8'(value);
      end
      mrn_model_rate_recover(op, a_len, e_len, llr_shift, llr, mother);
    endfunction

    // channel LLRs given in transmission order
    function void set_llrs(int values[$]);
      byte llr[0:8191];
      foreach (llr[i]) llr[i] = 0;
      foreach (values[i]) llr[i] = 8'(values[i]);
      mrn_model_rate_recover(op, a_len, e_len, llr_shift, llr, mother);
    endfunction

    // mother LLRs drawn directly, with planted zeros and extremes
    function void random_mother();
      foreach (mother[i]) begin
        case ($urandom_range(
            0, 9
        ))
          0:       mother[i] = 0;
          1:       mother[i] = -32;
          2:       mother[i] = 31;
          default: mother[i] = 8'(int'($urandom_range(0, 63)) - 32);
        endcase
      end
    endfunction

    function void predict();
      int metric;
      exp_status = mrn_model_decode_mother(op, a_len, e_len, rnti, list_log2, cons_p, mother,
                                           metric, exp_payload);
      exp_metric = metric;
      if (code_bad) begin
        exp_status = ST_BAD_DESC;
        exp_metric = 0;
      end else if (llr_err) begin
        exp_status = ST_AXI_ERR;
        exp_metric = 0;
      end else if (aborted) begin
        exp_status = ST_ABORTED;
        exp_metric = 0;
      end
    endfunction

    function bit decodes();
      return !code_bad && !llr_err && !aborted;
    endfunction
  endclass

  // ===========================================================================
  // Write responder, stands in for the memory side of mrn_dma
  // ===========================================================================
  class eng_wr_rec;
    int           addr;
    int           beats;
    bit           err;
    byte unsigned data    [$];
    bit           strb    [$];
    bit           last_ok;
  endclass

  class eng_wr_resp;
    virtual eng_tb_if tb;
    virtual mrn_wr_if wr;
    eng_wr_rec        done_q    [$];
    int               err_pct;
    int               stall_pct;

    function new(virtual eng_tb_if tb, virtual mrn_wr_if wr);
      this.tb        = tb;
      this.wr        = wr;
      this.err_pct   = 0;
      this.stall_pct = 30;
    endfunction

    task automatic run();
      eng_wr_rec rec;
      wr.req_ready = 1'b0;
      wr.dat_ready = 1'b0;
      wr.rsp_valid = 1'b0;
      wr.rsp_err   = 1'b0;
      forever begin
        @(negedge tb.clk_i);
        wr.req_ready = (int'($urandom_range(0, 99)) >= stall_pct);
        @(posedge tb.clk_i);
        if (!(wr.req_valid && wr.req_ready && tb.rst_ni)) continue;
        rec         = new();
        rec.addr    = int'(wr.req_addr);
        rec.beats   = int'(wr.req_beats);
        rec.err     = (int'($urandom_range(0, 99)) < err_pct);
        rec.last_ok = 1'b1;
        @(negedge tb.clk_i);
        wr.req_ready = 1'b0;
        for (int b = 0; b < rec.beats; b++) begin
          forever begin
            wr.dat_ready = (int'($urandom_range(0, 99)) >= stall_pct);
            @(posedge tb.clk_i);
            if ((wr.dat_valid && wr.dat_ready) || !tb.rst_ni) break;
            @(negedge tb.clk_i);
          end
          if (!tb.rst_ni) break;
          for (int j = 0; j < AXI_STRB_W; j++) begin
            rec.data.push_back(wr.dat_data[8*j+:8]);
            rec.strb.push_back(wr.dat_strb[j]);
          end
          if (wr.dat_last != (b == rec.beats - 1)) rec.last_ok = 1'b0;
          @(negedge tb.clk_i);
          wr.dat_ready = 1'b0;
        end
        wr.dat_ready = 1'b0;
        if (!tb.rst_ni) continue;
        repeat ($urandom_range(1, 20)) @(negedge tb.clk_i);
        if (!tb.rst_ni) continue;
        wr.rsp_valid = 1'b1;
        wr.rsp_err   = rec.err;
        done_q.push_back(rec);
        @(negedge tb.clk_i);
        wr.rsp_valid = 1'b0;
        wr.rsp_err   = 1'b0;
      end
    endtask
  endclass

  // ===========================================================================
  // Test: buffer fill, report and release checks
  // ===========================================================================
  class eng_test;
    virtual eng_tb_if  tb;
    virtual mrn_tbl_if tbl;
    virtual mrn_llr_if llr;
    virtual mrn_eng_if eng;
    virtual mrn_ctl_if ctl;
    virtual mrn_rpt_if rpt;
    eng_wr_resp        resp;

    eng_job            by_id[int];
    eng_job            pending       [$];
    int                buf_free      [2];
    eng_job            buf_job       [2];
    int                next_buf;
    int                next_id;
    int                errors;
    int                reports;
    int                releases;
    int                recalls;
    int                submitted;
    int                occupancy;
    int                occupancy_list;
    int                rpt_stall_pct;
    int                gap_pct;
    bit                filling;
    int                sweep_drops;

    function new(virtual eng_tb_if tb, virtual mrn_tbl_if tbl, virtual mrn_llr_if llr,
                 virtual mrn_eng_if eng, virtual mrn_ctl_if ctl, virtual mrn_wr_if wr,
                 virtual mrn_rpt_if rpt);
      this.tb            = tb;
      this.ctl           = ctl;
      this.tbl           = tbl;
      this.llr           = llr;
      this.eng           = eng;
      this.rpt           = rpt;
      this.resp          = new(tb, wr);
      this.buf_free[0]   = 1;
      this.buf_free[1]   = 1;
      this.next_buf      = 0;
      this.next_id       = 0;
      this.errors        = 0;
      this.reports       = 0;
      this.releases      = 0;
      this.recalls       = 0;
      this.submitted     = 0;
      this.occupancy     = -1;
      this.occupancy_list = -1;
      this.rpt_stall_pct = 30;
      this.gap_pct       = 20;
      this.sweep_drops   = 0;
    endfunction

    function void fail(string msg);
      errors++;
      $display("ERROR %0t %s", $time, msg);
    endfunction

    // -------------------------------------------------------------------------
    // Input buffer writes
    // -------------------------------------------------------------------------
    task automatic gap();
      while (int'($urandom_range(0, 99)) < gap_pct) @(negedge tb.clk_i);
    endtask

    task automatic tbl_write(int b, tbl_kind_e kind, int addr, logic [TBL_DATA_W-1:0] data,
                             job_t job, code_t code);
      gap();
      tbl.valid   = 1'b1;
      tbl.buf_sel = 1'(b);
      tbl.kind    = kind;
      tbl.addr    = TBL_ADDR_W'(addr);
      tbl.data    = data;
      tbl.job     = job;
      tbl.code    = code;
      do @(posedge tb.clk_i); while (!tbl.ready);
      @(negedge tb.clk_i);
      tbl.valid = 1'b0;
    endtask

    task automatic write_tables(eng_job job);
      job_t                   header;
      code_t                  code;
      logic  [TBL_DATA_W-1:0] word;
      int                     n;
      n                    = job.n();

      header               = '0;
      header.job_id        = JOB_ID_W'(job.job_id);
      header.queue         = QID_W'(job.queue);
      header.op            = 4'(job.op);
      header.rnti          = RNTI_W'(job.rnti);
      header.a_len         = ALEN_W'(job.a_len);
      header.e_len         = ELEN_W'(job.e_len);
      header.out_addr      = AXI_ADDR_W'(job.out_addr);
      header.ctx.is_decode = 1'b1;
      header.ctx.list_log2 = LLIST_W'(job.list_log2);
      header.ibuf          = 1'(job.ibuf);
      code                 = '0;
      code.bad             = job.code_bad;
      code.n_log           = NLOG_W'(job.n_log);
      code.k_len           = KLEN_W'(job.k_len);
      code.e_len           = ELEN_W'(job.e_len);
      code.rm_mode         = rm_mode_e'(job.rm_mode);
      code.crc_kind        = job.crc_kind();
      code.n_pc            = 3'(job.n_pc);
      code.n_pc_wm         = 1'(job.n_pc_wm);
      code.ch_ilv          = (job.op == OP_DEC_UCI);
      code.in_ilv          = (job.op == OP_DEC_DCI);

      if (!job.code_bad) begin
        for (int w = 0; w < (n + 63) / 64; w++) begin
          word = '0;
          for (int i = 0; i < 64; i++) if (64 * w + i < n) word[i] = job.frozen[64*w+i][0];
          tbl_write(job.ibuf, TBL_FROZEN, w, word, header, code);
          word = '0;
          for (int i = 0; i < 64; i++) if (64 * w + i < n) word[i] = job.pc[64*w+i][0];
          tbl_write(job.ibuf, TBL_PC, w, word, header, code);
        end
        for (int w = 0; w < (2 * n + 15) / 16; w++) begin
          word = '0;
          for (int i = 0; i < 16; i++) word[4*i+:4] = job.node[16*w+i][3:0];
          tbl_write(job.ibuf, TBL_NODE, w, word, header, code);
        end
        if (job.op == OP_DEC_DCI) begin
          for (int k = 0; k <= job.k_len; k++) begin
            tbl_write(job.ibuf, TBL_CRC, k, TBL_DATA_W'(job.crc_col[k] & 32'hff_ffff), header,
                      code);
          end
          for (int k = 0; k < job.k_len; k++) begin
            tbl_write(job.ibuf, TBL_ILV, k, TBL_DATA_W'(job.ilv[k] & 32'hff), header, code);
          end
        end
      end
      tbl_write(job.ibuf, TBL_HDR, 0, '0, header, code);
    endtask

    task automatic write_llrs(eng_job job);
      logic [LLR_PER_WORD*LLR_CH_W-1:0] data;
      int                               order[$];
      if (job.code_bad) return;
      for (int w = 0; w < job.n() / LLR_PER_WORD; w++) order.push_back(w);
      order.shuffle();
      foreach (order[idx]) begin
        int w;
        w = order[idx];
        for (int i = 0; i < LLR_PER_WORD; i++)
        data[LLR_CH_W*i+:LLR_CH_W] = job.mother[LLR_PER_WORD*w+i][5:0];
        gap();
        llr.valid   = 1'b1;
        llr.buf_sel = 1'(job.ibuf);
        llr.addr    = LLR_ADDR_W'(w);
        llr.data    = data;
        @(negedge tb.clk_i);
        llr.valid = 1'b0;
        if (job.llr_err && (idx == order.size() / 2)) break;
      end
      gap();
      llr.done    = 1'b1;
      llr.err     = job.llr_err;
      llr.buf_sel = 1'(job.ibuf);
      @(negedge tb.clk_i);
      llr.done = 1'b0;
      llr.err  = 1'b0;
    endtask

    // Tables and LLRs of one buffer arrive on their own ports, overlapped.
    task automatic submit(eng_job job);
      while (!buf_free[next_buf]) @(negedge tb.clk_i);
      job.ibuf           = next_buf;
      job.job_id         = next_id;
      buf_free[next_buf] = 0;
      buf_job[next_buf]  = job;
      next_buf           = 1 - next_buf;
      next_id            = (next_id + 1) % JOB_ENTRIES;
      job.predict();
      by_id[job.job_id] = job;
      pending.push_back(job);
      submitted++;
      fork
        write_tables(job);
        write_llrs(job);
      join
    endtask

    // -------------------------------------------------------------------------
    // Reports, payload writes and releases
    // -------------------------------------------------------------------------
    task automatic watch_release();
      forever begin
        @(posedge tb.clk_i);
        if (tb.rst_ni && eng.rel_valid) begin
          releases++;
          if (buf_free[eng.rel_buf]) fail($sformatf("release of free buffer %0d", eng.rel_buf));
          buf_free[eng.rel_buf] = 1;
          if (buf_job[eng.rel_buf] != null) buf_job[eng.rel_buf].released = 1'b1;
          if (eng.rel_recall) recall(buf_job[eng.rel_buf], int'(eng.rel_buf));
        end
      end
    endtask

    // A recalled job is taken off the expected reports, as the scheduler
    // would put it back on its waiting list or end it. The engine is still
    // busy in the cycle of a recall that dropped a buffer behind its decode.
    function void recall(eng_job job, int b);
      recalls++;
      if (job == null) begin
        fail("recall of an empty buffer");
        return;
      end
      job.dropped = eng.busy;
      if (job.dropped) begin
        if (!ctl.abort_q[job.queue])
          fail($sformatf("%s: dropped while its queue is not aborted", job.label));
        if (buf_free[1 - b] || (buf_job[1 - b] == null) || buf_job[1 - b].released)
          fail($sformatf("%s: dropped with no decode running", job.label));
        if (pending.size() == 0 || pending[$] != job)
          fail($sformatf("%s: dropped job is not the newest", job.label));
      end else begin
        if (!job.decodes()) fail($sformatf("%s: recall of a job that is not decodable", job.label));
        if (!eng.offline) fail($sformatf("%s: recalled while online", job.label));
      end
      // The previous job may still be writing its payload.
      foreach (pending[i]) begin
        if (pending[i] == job) begin
          if ((i > 1) && !job.dropped) fail($sformatf("%s: recalled out of order", job.label));
          pending.delete(i);
          by_id.delete(job.job_id);
          break;
        end
      end
      $display("%s %-28s", job.dropped ? "drop  " : "recall", job.label);
    endfunction

    function void check_payload(eng_job job, eng_wr_rec rec);
      int bytes;
      int mismatches;
      bytes = (job.a_len + 7) / 8;
      if (rec.addr != job.out_addr)
        fail($sformatf("%s: write address %h, expected %h", job.label, rec.addr, job.out_addr));
      if (rec.beats != (bytes + 15) / 16)
        fail($sformatf("%s: %0d beats for A = %0d", job.label, rec.beats, job.a_len));
      if (!rec.last_ok) fail($sformatf("%s: last flag misplaced", job.label));
      mismatches = 0;
      for (int i = 0; i < rec.data.size(); i++) begin
        if (rec.strb[i] != (i < bytes)) begin
          fail($sformatf("%s: strobe of byte %0d is %0d", job.label, i, rec.strb[i]));
          break;
        end
        if ((i < bytes) && (rec.data[i] != job.exp_payload[i]) && (mismatches < 4)) begin
          fail($sformatf(
               "%s: payload byte %0d is %h, expected %h",
               job.label,
               i,
               rec.data[i],
               job.exp_payload[i]
               ));
          mismatches++;
        end
      end
    endfunction

    task automatic watch_reports();
      eng_job    job;
      eng_wr_rec rec;
      int        expected;
      rpt.ready = 1'b0;
      forever begin
        @(negedge tb.clk_i);
        rpt.ready = (int'($urandom_range(0, 99)) >= rpt_stall_pct);
        @(posedge tb.clk_i);
        if (!(tb.rst_ni && rpt.valid && rpt.ready)) continue;
        reports++;
        if (!by_id.exists(int'(rpt.job_id))) begin
          fail($sformatf("report for unknown job %0d", rpt.job_id));
          continue;
        end
        job = by_id[int'(rpt.job_id)];
        by_id.delete(int'(rpt.job_id));
        if (pending.size() == 0 || pending[0] != job)
          fail($sformatf("%s: reported out of order", job.label));
        else void'(pending.pop_front());
        expected = job.exp_status;
        if (job.decodes()) begin
          if (resp.done_q.size() == 0) begin
            fail($sformatf("%s: report before its payload write completed", job.label));
          end else begin
            rec = resp.done_q.pop_front();
            check_payload(job, rec);
            if (rec.err) expected = ST_AXI_ERR;
          end
        end
        if (int'(rpt.status) != expected)
          fail($sformatf("%s: status %0d, expected %0d", job.label, rpt.status, expected));
        if (int'(rpt.metric) != job.exp_metric)
          fail($sformatf("%s: metric %0d, expected %0d", job.label, rpt.metric, job.exp_metric));
        $display("report %-28s N=%4d K=%4d L=%0d status=%0d metric=%5d cycles=%0d", job.label,
                 job.n(), job.k_len, 1 << job.list_log2, rpt.status, rpt.metric, rpt.cycles);
        if (job.label == "occupancy") occupancy = int'(rpt.cycles);
        if (job.label == "occupancy list") occupancy_list = int'(rpt.cycles);
      end
    endtask

    // -------------------------------------------------------------------------
    // Job mixes
    // -------------------------------------------------------------------------
    // A special-node limit of one leaf (cons_p = 1) gives a map of Rate-0
    // nodes and leaves only, so every information bit is a leaf fork.
    function eng_job coded(int op, int a_len, int e_len, int list_log2, string label, int amplitude,
                           int noise, int zero_pct, int cons_p = 0);
      eng_job job;
      job           = new(op, a_len, e_len, list_log2, label);
      if (cons_p != 0) job.cons_p = cons_p;
      job.llr_shift = int'($urandom_range(0, 1));
      job.construct();
      job.make_llrs(amplitude, noise, zero_pct);
      return job;
    endfunction

    function eng_job random_job(string label);
      eng_job job;
      int     op;
      int     a_len;
      int     e_len;
      do begin
        op = ($urandom_range(0, 2) == 0) ? int'(OP_DEC_DCI) : int'(OP_DEC_UCI);
        if (op == OP_DEC_DCI) a_len = int'($urandom_range(12, 140));
        else
          a_len = ($urandom_range(
              0, 3
          ) == 0) ? int'($urandom_range(
              12, 19
          )) : int'($urandom_range(
              20, 300
          ));
        e_len = int'($urandom_range(a_len + 30, 3 * a_len + 400));
      end while (!mrn_model_code_check(
          op, a_len, e_len
      ));
      job = coded(
          op,
          a_len,
          e_len,
          int'($urandom_range(
              0, $clog2(MAX_L)
          )),
          label,
          int'($urandom_range(
              4, 60
          )),
          int'($urandom_range(
              0, 60
          )),
          int'($urandom_range(
              0, 10))
      );
      if ($urandom_range(0, 7) == 0) job.random_mother();
      return job;
    endfunction

    task automatic directed();
      eng_job job;

      // occupancy point
      submit(coded(OP_DEC_UCI, 117, 1024, 0, "occupancy", 40, 10, 0));

      // punctured, shortened and repeated UCI with parity-check bits
      submit(coded(OP_DEC_UCI, 17, 240, 0, "uci crc6 pc", 30, 20, 5));
      submit(coded(OP_DEC_UCI, 12, 40, 0, "uci crc6 N=32", 30, 10, 0));
      submit(coded(OP_DEC_UCI, 19, 400, 0, "uci crc6 pc wm", 20, 25, 5));
      submit(coded(OP_DEC_UCI, 200, 300, 0, "uci shortened", 30, 20, 0));
      submit(coded(OP_DEC_UCI, 40, 3000, 0, "uci repetition", 3, 6, 0));
      submit(coded(OP_DEC_UCI, 1012, 1080, 0, "uci A=1012", 40, 10, 0));

      // DCI with the RNTI mask
      submit(coded(OP_DEC_DCI, 40, 216, 0, "dci punctured", 30, 20, 5));
      submit(coded(OP_DEC_DCI, 140, 432, 0, "dci A=140", 30, 15, 0));
      submit(coded(OP_DEC_DCI, 12, 108, 0, "dci A=12", 30, 15, 0));

      // shifted inputs with planted zeros
      job = coded(OP_DEC_UCI, 60, 500, 0, "uci zeros", 2, 3, 30);
      submit(job);

      // list decoding at every list size of the build
      submit(coded(OP_DEC_UCI, 117, 1024, $clog2(MAX_L), "occupancy list", 40, 10, 0));
      for (int list_log2 = 1; list_log2 <= $clog2(MAX_L); list_log2++) begin
        submit(coded(OP_DEC_UCI, 117, 1024, list_log2, "uci list noisy", 6, 40, 0));
        submit(coded(OP_DEC_DCI, 60, 300, list_log2, "dci list", 8, 30, 0));
        submit(coded(OP_DEC_UCI, 17, 240, list_log2, "uci crc6 pc list", 8, 30, 5));
        submit(coded(OP_DEC_UCI, 40, 3000, list_log2, "uci repetition list", 3, 6, 0));
        submit(coded(OP_DEC_UCI, 117, 1024, list_log2, "uci leaf forks", 6, 40, 0, 1));
        submit(coded(OP_DEC_DCI, 60, 300, list_log2, "dci leaf forks", 8, 30, 0, 1));
      end
      job = coded(OP_DEC_UCI, 15, 40, $clog2(MAX_L), "uci ties", 1, 1, 60);
      submit(job);

      // shortened codes end in frozen leaves, which add penalties after the
      // last fork
      for (int i = 0; i < 16; i++) begin
        submit(coded(OP_DEC_UCI, 12 + i % 8, 40 + 4 * (i % 4), $clog2(MAX_L), "uci shortened list",
                     6, 30, 0));
      end

      // mother LLRs drawn at random
      job = coded(OP_DEC_UCI, 30, 256, 0, "random mother", 10, 0, 0);
      job.random_mother();
      submit(job);

      // jobs that are reported without decoding
      job          = new(OP_DEC_UCI, 30, 256, 0, "bad descriptor");
      job.code_bad = 1'b1;
      submit(job);
      job         = coded(OP_DEC_UCI, 30, 256, 0, "llr read error", 10, 0, 0);
      job.llr_err = 1'b1;
      submit(job);
      submit(coded(OP_DEC_DCI, 20, 100, 0, "after errors", 30, 10, 0));
    endtask

    // A root of 32 leaves is a Rate-1 node at A = 21 and a single-parity-check
    // node at A = 20 (E = 32). The large build marks both at L > 1, so they
    // are decoded as one node. The small build descends them.
    task automatic roots();
      eng_job       job;
      int           values      [$];
      byte unsigned spec_payload[3];
      bit           model_ok;

      // The fixed case is checked against its result worked out by hand from
      // the specification, so a model fault shows up here as well.
      values = '{6, 9, 7, 5, 12, -8, -9, 12, 5, -4, 0, -3, -11, 14, 8, 0,
                 -1, 4, -5, 0, 6, -1, 16, -5, -12, -13, -4, 3, 4, -16, 6, 5};
      if (PE_PER_PATH >= 32) spec_payload = '{8'h3f, 8'h6f, 8'h05};
      else spec_payload = '{8'h0c, 8'h5c, 8'h05};
      for (int list_log2 = 1; list_log2 <= $clog2(MAX_L); list_log2++) begin
        job = new(OP_DEC_UCI, 21, 32, list_log2, "root rate-1 fixed");
        job.construct();
        job.set_llrs(values);
        job.predict();
        model_ok = (job.exp_status == ST_CRC_FAIL) && (job.exp_metric == 0);
        foreach (spec_payload[i]) if (job.exp_payload[i] != spec_payload[i]) model_ok = 1'b0;
        if (!model_ok)
          fail($sformatf("model gives status %0d metric %0d payload %h %h %h for the fixed root",
                         job.exp_status, job.exp_metric, job.exp_payload[0], job.exp_payload[1],
                         job.exp_payload[2]));
        submit(job);
      end

      // noisy roots of both kinds
      for (int list_log2 = 1; list_log2 <= $clog2(MAX_L); list_log2++) begin
        for (int i = 0; i < 24; i++) begin
          submit(coded(OP_DEC_UCI, 20 + i % 2, 32, list_log2,
                       (i % 2 == 0) ? "root spc noisy" : "root rate-1 noisy",
                       int'($urandom_range(4, 12)), int'($urandom_range(6, 20)), 0));
        end
      end
    endtask

    // While offline, a complete buffer is recalled and a failed one is
    // reported as usual. A decode already running finishes.
    task automatic offline_recall();
      eng_job job;
      eng_job again;
      int     recalls_before;
      while (pending.size() != 0) @(negedge tb.clk_i);
      repeat (5) @(negedge tb.clk_i);
      eng.offline    = 1'b1;
      recalls_before = recalls;
      job            = coded(OP_DEC_UCI, 30, 256, 0, "recalled", 20, 10, 0);
      submit(job);
      again          = new(OP_DEC_UCI, 30, 256, 0, "bad descriptor offline");
      again.code_bad = 1'b1;
      submit(again);
      repeat (300) begin
        @(negedge tb.clk_i);
        if (eng.busy) fail("engine started a job while offline");
      end
      if (recalls != recalls_before + 1) fail("complete buffer not recalled while offline");
      if (pending.size() != 0) fail("failed job not reported while offline");
      eng.offline = 1'b0;
      submit(coded(OP_DEC_UCI, 30, 256, 0, "after recall", 20, 10, 0));

      while (pending.size() != 0) @(negedge tb.clk_i);

      // offline raised during a decode
      job = coded(OP_DEC_UCI, 117, 1024, 0, "offline while running", 20, 10, 0);
      submit(job);
      while (!eng.busy) @(negedge tb.clk_i);
      repeat ($urandom_range(20, 400)) @(negedge tb.clk_i);
      eng.offline    = 1'b1;
      recalls_before = recalls;
      submit(coded(OP_DEC_UCI, 40, 512, 0, "recalled behind a decode", 20, 10, 0));
      while (pending.size() != 0) @(negedge tb.clk_i);
      repeat (50) @(negedge tb.clk_i);
      if (recalls != recalls_before + 1) fail("waiting buffer not recalled behind a decode");
      eng.offline = 1'b0;
    endtask

    // Jobs of an aborted queue are reported ABORTED without a payload write,
    // from the input buffer and from a running decode. Other queues go on.
    task automatic aborts();
      eng_job job;
      int     wait_cycles;
      while (pending.size() != 0) @(negedge tb.clk_i);

      // buffered, also while offline
      ctl.abort_q = NUM_QUEUES'(2);
      job         = coded(OP_DEC_UCI, 117, 1024, $clog2(MAX_L), "aborted in buffer", 20, 10, 0);
      job.queue   = 1;
      job.aborted = 1'b1;
      submit(job);
      while (pending.size() != 0) @(negedge tb.clk_i);
      eng.offline = 1'b1;
      job         = coded(OP_DEC_UCI, 40, 512, 0, "aborted offline", 20, 10, 0);
      job.queue   = 1;
      job.aborted = 1'b1;
      submit(job);
      while (pending.size() != 0) @(negedge tb.clk_i);
      eng.offline = 1'b0;
      ctl.abort_q = '0;

      // running, with a second job of the queue waiting and one of another
      // queue behind it
      for (int round = 0; round < 4; round++) begin
        wait_cycles = (round == 0) ? 0 : int'($urandom_range(10, 700));
        job         = coded(OP_DEC_UCI, 117, 1024, round % ($clog2(MAX_L) + 1), "aborted running",
                            20, 10, 0);
        job.queue   = 1;
        job.aborted = 1'b1;
        submit(job);
        while (!eng.busy) @(negedge tb.clk_i);
        job         = coded(OP_DEC_DCI, 40, 216, 0, "aborted waiting", 20, 10, 0);
        job.queue   = 1;
        job.aborted = 1'b1;
        submit(job);
        repeat (wait_cycles) @(negedge tb.clk_i);
        ctl.abort_q = NUM_QUEUES'(2);
        job         = coded(OP_DEC_UCI, 30, 256, 0, "after abort", 20, 10, 0);
        job.queue   = 0;
        submit(job);
        while (pending.size() > 1) @(negedge tb.clk_i);
        ctl.abort_q = '0;
      end
      while (pending.size() != 0) @(negedge tb.clk_i);

      // after DOP_END, during the final choice and the traceback
      job         = coded(OP_DEC_UCI, 117, 1024, $clog2(MAX_L), "aborted in final choice", 20, 10,
                          0);
      job.queue   = 1;
      job.aborted = 1'b1;
      submit(job);
      while (!eng.busy) @(negedge tb.clk_i);
      while (!eng.rel_valid) @(negedge tb.clk_i);
      ctl.abort_q = NUM_QUEUES'(2);
      while (pending.size() != 0) @(negedge tb.clk_i);
      ctl.abort_q = '0;
    endtask

    // A complete buffer of an aborted queue behind a running decode of
    // another queue is recalled within a few cycles, with no report, and the
    // decode goes on. The waiting job is complete, has a header marked bad,
    // or is still being written when the abort rises.
    task automatic drops();
      eng_job running;
      eng_job waiting;
      int     recalls_before;
      int     cycles;
      bit     late;
      for (int round = 0; round < 3; round++) begin
        while (pending.size() != 0) @(negedge tb.clk_i);
        running = coded(OP_DEC_UCI, 117, 1024, $clog2(MAX_L), "decoded past a drop", 20, 10, 0);
        running.queue = 0;
        submit(running);
        while (!eng.busy) @(negedge tb.clk_i);

        if (round == 1) begin
          waiting          = new(OP_DEC_UCI, 30, 256, 0, "dropped bad header");
          waiting.code_bad = 1'b1;
        end else begin
          waiting = coded(OP_DEC_DCI, 60, 300, 0,
                          (round == 0) ? "dropped complete" : "dropped after filling", 20, 10, 0);
        end
        waiting.queue   = 1;
        waiting.aborted = 1'b1;
        recalls_before  = recalls;

        if (round == 2) begin
          filling = 1'b1;
          fork
            begin
              submit(waiting);
              filling = 1'b0;
            end
          join_none
          repeat (20) @(negedge tb.clk_i);
          if (!filling) fail("waiting buffer filled before the abort");
          ctl.abort_q = NUM_QUEUES'(2);
          while (filling) begin
            @(negedge tb.clk_i);
            if (waiting.released && filling) fail("buffer released while being written");
          end
        end else begin
          submit(waiting);
          repeat (10) @(negedge tb.clk_i);
          ctl.abort_q = NUM_QUEUES'(2);
        end

        // the recall of the waiting buffer
        cycles = 0;
        while (!waiting.released && (cycles < 4)) begin
          @(negedge tb.clk_i);
          cycles++;
        end
        if (!waiting.released || !waiting.dropped || (recalls != recalls_before + 1))
          fail($sformatf("%s: not recalled within 4 cycles of its abort", waiting.label));
        if (running.released || !eng.busy)
          fail($sformatf("%s: decode ended by the drop", running.label));

        // An engine that missed the drop reports the job after the decode.
        while (!waiting.released) @(negedge tb.clk_i);
        ctl.abort_q = '0;
        while (pending.size() != 0) @(negedge tb.clk_i);
      end

      // The abort of a waiting header marked bad is swept one cycle at a time
      // across a short decode, so that it also meets its first and last
      // operations and its end. Once the decode has ended the job is skipped
      // with a report instead.
      late = 1'b0;
      for (int offset = 0; !late && (offset < 1000); offset++) begin
        while (pending.size() != 0) @(negedge tb.clk_i);
        running       = coded(OP_DEC_UCI, 12, 40, 0, "short decode", 30, 10, 0);
        running.queue = 0;
        submit(running);
        while (!eng.busy) @(negedge tb.clk_i);
        waiting          = new(OP_DEC_UCI, 30, 256, 0, "bad header swept");
        waiting.code_bad = 1'b1;
        waiting.queue    = 1;
        waiting.aborted  = 1'b1;
        submit(waiting);
        repeat (offset) @(negedge tb.clk_i);
        late        = running.released;
        ctl.abort_q = NUM_QUEUES'(2);
        while (!waiting.released) @(negedge tb.clk_i);
        ctl.abort_q = '0;
        if (waiting.dropped) sweep_drops++;
      end
      if (!late) fail("short decode still running after the last sweep step");
      if (sweep_drops == 0) fail("no drop in the abort sweep");
    endtask

    // Reset during a decode drops the job; a table write in the first cycle
    // after reset starts the next one.
    task automatic reset_mid_decode();
      while (pending.size() != 0) @(negedge tb.clk_i);
      submit(coded(OP_DEC_UCI, 117, 1024, 0, "killed by reset", 20, 10, 0));
      while (!eng.busy) @(negedge tb.clk_i);
      repeat ($urandom_range(50, 600)) @(negedge tb.clk_i);
      tb.rst_ni = 1'b0;
      repeat (3) @(negedge tb.clk_i);
      foreach (pending[i]) begin
        submitted--;
        if (pending[i].released) releases--;
      end
      pending.delete();
      by_id.delete();
      resp.done_q.delete();
      buf_free[0] = 1;
      buf_free[1] = 1;
      buf_job[0]  = null;
      buf_job[1]  = null;
      next_buf    = 0;
      tb.rst_ni   = 1'b1;
      gap_pct     = 0;
      submit(coded(OP_DEC_DCI, 40, 216, 0, "first cycle after reset", 30, 10, 0));
      gap_pct     = 20;
    endtask

    task automatic random_jobs(int count);
      for (int i = 0; i < count; i++) submit(random_job($sformatf("random %0d", i)));
    endtask

    task automatic write_errors();
      resp.err_pct = 50;
      for (int i = 0; i < 6; i++) submit(random_job($sformatf("write error %0d", i)));
      while (pending.size() != 0) @(negedge tb.clk_i);
      resp.err_pct = 0;
    endtask

    task automatic drain();
      int timeout;
      timeout = 0;
      while ((pending.size() != 0) && (timeout < 200000)) begin
        @(negedge tb.clk_i);
        timeout++;
      end
      if (pending.size() != 0) fail($sformatf("%0d jobs not reported", pending.size()));
      repeat (20) @(negedge tb.clk_i);
    endtask

    // -------------------------------------------------------------------------
    // Main
    // -------------------------------------------------------------------------
    task automatic run(int random_count);
      tbl.valid   = 1'b0;
      llr.valid   = 1'b0;
      llr.done    = 1'b0;
      llr.err     = 1'b0;
      eng.offline = 1'b0;
      ctl.abort_q = '0;
      tb.rst_ni   = 1'b0;
      repeat (5) @(negedge tb.clk_i);
      tb.rst_ni = 1'b1;

      fork
        resp.run();
        watch_release();
        watch_reports();
      join_none

      directed();
      roots();
      write_errors();
      offline_recall();
      aborts();
      reset_mid_decode();
      random_jobs(random_count);

      // Later cases go after the random jobs, which keeps their stream as it
      // was for the mutant rows that rely on it.
      drops();
      drain();

      if (releases != submitted) fail($sformatf("%0d releases for %0d jobs", releases, submitted));
      if (reports + recalls != submitted)
        fail($sformatf("%0d reports and %0d recalls for %0d jobs", reports, recalls, submitted));
      if (occupancy < 0) fail("occupancy job did not report");
      $display("drops in the abort sweep: %0d", sweep_drops);
      $display("occupancy N=1024 K=128 L=1: %0d cycles", occupancy);
      $display("occupancy N=1024 K=128 L=%0d: %0d cycles", MAX_L, occupancy_list);
      if (errors == 0) $display("PASS test-unit-engine jobs=%0d", submitted);
      else $error("FAIL test-unit-engine errors=%0d", errors);
      $finish;
    endtask
  endclass

endpackage
