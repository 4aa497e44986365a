// =============================================================================
// tb_rrec.sv
// Unit testbench of rate recovery and the lock table
// =============================================================================

module tb_rrec;
  timeunit 1ns;
  timeprecision 1ps;

  import mrn_pkg::*;
  import mrn_cfg_pkg::*;

  `include "mrn_model_dpi.svh"

  localparam int LANES     = LLR_PER_WORD;
  localparam int LAT_MIN   = 100;
  localparam int REGION    = 16384;
  localparam int BUF_WORDS = MAX_N / LANES;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #6.25 clk_i = !clk_i;

  // ===========================================================================
  // DUT
  // ===========================================================================
  mrn_code_if job ();
  mrn_rd_if   rd ();
  mrn_wr_if   wr ();
  mrn_llr_if  llr [NUM_ENGINES] ();
  mrn_rpt_if  rpt ();
  mrn_lock_if lock ();
  mrn_comb_if comb ();
  mrn_ctl_if  ctl ();

  mrn_rrec dut (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .job     (job),
    .llr_rd  (rd),
    .comb_wr (wr),
    .llr     (llr),
    .rpt     (rpt),
    .lock    (lock),
    .comb    (comb),
    .ctl     (ctl)
  );

  localparam int unsigned COMB_BASE = 32'h0800_0000;

  assign comb.base = COMB_BASE;

  int unsigned cycle;

  always @(posedge clk_i) cycle <= cycle + 1;

  // ===========================================================================
  // Test job
  // ===========================================================================
  class rrec_job;
    int          op;
    int          a_len;
    int          e_len;
    int          shift;
    int          engine;
    int          ibuf;
    int          job_id;
    int          queue;
    int unsigned in_addr;
    bit          bad;
    bit          rd_err;
    bit          aborted;
    bit          combine;
    bit          comb_first;
    bit          comb_last;
    int          comb_buf;
    bit          comb_rd_err;
    bit          comb_wr_err;
    int          n_log;
    int          rm_mode;
    byte         llr      [0:8191];
    byte         expected [0:1023];
    int unsigned t_push;

    // draw a legal (op, A, E) from the model's limits
    function void draw(int e_max, int uci_pct);
      int k;
      do begin
        op = ($urandom_range(99) < uci_pct) ? OP_DEC_UCI : OP_DEC_DCI;
        if (op == OP_DEC_UCI) a_len = ($urandom_range(3) == 0) ? $urandom_range(19, 12)
                                                               : $urandom_range(1012, 12);
        else a_len = $urandom_range(140, 12);
        k = a_len + ((op == OP_DEC_DCI) ? 24 : (a_len < 20) ? 6 : 11);
        case ($urandom_range(3))
          0: e_len = $urandom_range(k + 40, k);
          1: e_len = $urandom_range(e_max < 1100 ? e_max : 1100, k);
          default: e_len = $urandom_range(e_max, k);
        endcase
      end while (mrn_model_code_check(op, a_len, e_len) != 1);
    endfunction

    function void fill(int mode);
      for (int i = 0; i < e_len; i++) begin
        case (mode)
          0: llr[i] = byte'($urandom_range(255));
          1: llr[i] = ($urandom_range(1)) ? 8'sd127 : -8'sd128;
          default: llr[i] = byte'($signed($urandom_range(40)) - 20);
        endcase
      end
    endfunction

    function void predict();
      byte unsigned frozen [0:1023];
      byte unsigned pc     [0:1023];
      byte unsigned node   [0:2047];
      int           crc_col [0:1024];
      int           ilv    [0:163];
      int           k_len;
      int           n_pc;
      int           n_pc_wm;
      mrn_model_construct(op, a_len, e_len, 0, PE_PER_PATH, n_log, k_len, rm_mode, n_pc,
                          n_pc_wm, frozen, pc, node, crc_col, ilv);
      mrn_model_rate_recover(op, a_len, e_len, shift, llr, expected);
    endfunction
  endclass

  // ===========================================================================
  // Byte-stream read model
  // ===========================================================================
  class rrec_mem;
    virtual mrn_rd_if vif;
    byte unsigned     data [int unsigned];
    int unsigned      err_lo [$];
    int unsigned      err_hi [$];
    int unsigned      req_addr [$];
    int unsigned      req_len [$];
    int unsigned      req_time [$];
    int               ready_pct = 70;
    int               valid_pct = 80;
    int               lat_extra = 20;
    bit               serial    = 0;
    int unsigned      requests;

    function new(virtual mrn_rd_if vif);
      this.vif = vif;
    endfunction

    function void reset();
      req_addr.delete();
      req_len.delete();
      req_time.delete();
    endfunction

    function bit in_error(int unsigned addr);
      foreach (err_lo[i]) if (addr >= err_lo[i] && addr < err_hi[i]) return 1;
      return 0;
    endfunction

    task run_req();
      forever begin
        @(posedge clk_i);
        if (!rst_ni) begin
          vif.req_ready <= 1'b0;
          continue;
        end
        if (vif.req_valid && vif.req_ready) begin
          req_addr.push_back(vif.req_addr);
          req_len.push_back(int'(vif.req_len));
          req_time.push_back(cycle + LAT_MIN + $urandom_range(lat_extra));
          requests++;
        end
        // A serial port takes a request only once every earlier one has
        // streamed, stricter than the read splitter's rule for one client.
        vif.req_ready <= ($urandom_range(99) < ready_pct) && !(serial && req_addr.size() != 0);
      end
    endtask

    task run_data();
      vif.dat_valid <= 1'b0;
      forever begin
        @(posedge clk_i);
        if (!rst_ni || req_addr.size() == 0 || cycle < req_time[0]) begin
          vif.dat_valid <= 1'b0;
          continue;
        end
        stream(req_addr[0], req_len[0]);
        if (rst_ni && req_addr.size() != 0) begin
          void'(req_addr.pop_front());
          void'(req_len.pop_front());
          void'(req_time.pop_front());
        end
      end
    endtask

    task stream(int unsigned addr, int unsigned len);
      int unsigned sent = 0;
      while (sent < len) begin
        int unsigned count = (len - sent > LANES) ? LANES : len - sent;
        logic [AXI_DATA_W-1:0] beat = '0;
        bit err = 0;
        while ($urandom_range(99) >= valid_pct) begin
          vif.dat_valid <= 1'b0;
          @(posedge clk_i);
          if (!rst_ni) return;
        end
        for (int i = 0; i < int'(count); i++) begin
          beat[8*i+:8] = data.exists(addr + sent + i) ? data[addr+sent+i] : 8'h00;
          err |= in_error(addr + sent + i);
        end
        vif.dat_valid <= 1'b1;
        vif.dat_data  <= beat;
        vif.dat_bytes <= 5'(count);
        vif.dat_last  <= (sent + count == len);
        vif.dat_err   <= err;
        do begin
          @(posedge clk_i);
          if (!rst_ni) begin
            vif.dat_valid <= 1'b0;
            return;
          end
        end while (!vif.dat_ready);
        sent += count;
      end
      vif.dat_valid <= 1'b0;
    endtask
  endclass

  // ===========================================================================
  // Write model of the combining write-back
  // ===========================================================================
  class rrec_wmem;
    virtual mrn_wr_if vif;
    rrec_mem          mem;
    int unsigned      err_addr [$];
    int unsigned      req_addr [$];
    int               req_beats [$];
    int unsigned      rsp_time [$];
    bit               rsp_err [$];
    int               beat;
    int               ready_pct = 70;
    int               errors;
    int unsigned      bursts;

    function new(virtual mrn_wr_if vif, rrec_mem mem);
      this.vif = vif;
      this.mem = mem;
    endfunction

    function void reset();
      req_addr.delete();
      req_beats.delete();
      rsp_time.delete();
      rsp_err.delete();
      beat = 0;
    endfunction

    task run();
      vif.req_ready <= 1'b0;
      vif.dat_ready <= 1'b0;
      vif.rsp_valid <= 1'b0;
      vif.rsp_err   <= 1'b0;
      forever begin
        @(posedge clk_i);
        if (!rst_ni) begin
          reset();
          vif.req_ready <= 1'b0;
          vif.dat_ready <= 1'b0;
          vif.rsp_valid <= 1'b0;
          continue;
        end
        if (vif.req_valid && vif.req_ready) begin
          req_addr.push_back(vif.req_addr);
          req_beats.push_back(int'(vif.req_beats));
          if (vif.req_addr[3:0] != 4'h0) begin
            errors++;
            $error("rrec: write-back address %h not 16-byte aligned", vif.req_addr);
          end
        end
        if (vif.dat_valid && vif.dat_ready) begin
          if (req_addr.size() == 0) begin
            errors++;
            $error("rrec: write-back data before its request");
          end else begin
            for (int i = 0; i < LANES; i++) begin
              if (vif.dat_strb[i]) mem.data[req_addr[0]+16*beat+i] = vif.dat_data[8*i+:8];
            end
            if (vif.dat_last != (beat == req_beats[0] - 1)) begin
              errors++;
              $error("rrec: write-back last on beat %0d of %0d", beat, req_beats[0]);
            end
            beat++;
            if (beat == req_beats[0]) begin
              int unsigned due;
              due = cycle + $urandom_range(120, 5);
              if (rsp_time.size() != 0 && due < rsp_time[$]) due = rsp_time[$];
              rsp_time.push_back(due);
              rsp_err.push_back(req_addr[0] inside {err_addr});
              void'(req_addr.pop_front());
              void'(req_beats.pop_front());
              beat = 0;
              bursts++;
            end
          end
        end
        vif.rsp_valid <= 1'b0;
        if (rsp_time.size() != 0 && cycle >= rsp_time[0]) begin
          vif.rsp_valid <= 1'b1;
          vif.rsp_err   <= rsp_err[0];
          void'(rsp_time.pop_front());
          void'(rsp_err.pop_front());
        end
        vif.req_ready <= ($urandom_range(99) < ready_pct);
        vif.dat_ready <= ($urandom_range(99) < ready_pct);
      end
    endtask
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  class rrec_scoreboard;
    rrec_job     pending [$];
    byte         image [NUM_ENGINES][2][BUF_WORDS*LANES];
    int          writes [NUM_ENGINES][2][BUF_WORDS];
    int unsigned reported [$];
    int          checked;
    int          errors;
    int unsigned last_done;
    int unsigned first_push;

    function void push(rrec_job j);
      if (pending.size() == 0) first_push = cycle;
      pending.push_back(j);
    endfunction

    function void fail(string text);
      errors++;
      $error("rrec: %s", text);
    endfunction

    function void clear();
      pending.delete();
      reported.delete();
      foreach (writes[e, b, w]) writes[e][b][w] = 0;
    endfunction

    function void on_write(int e, int b, int addr, logic [LANES*LLR_CH_W-1:0] data);
      if (addr >= BUF_WORDS) begin
        fail($sformatf("engine %0d write address %0d out of range", e, addr));
        return;
      end
      writes[e][b][addr]++;
      for (int i = 0; i < LANES; i++) image[e][b][addr*LANES+i] = byte'($signed(data[6*i+:6]));
    endfunction

    function void on_report(int job_id, int status);
      reported.push_back((job_id << 8) | status);
    endfunction

    function void on_done(int e, int b, bit err);
      rrec_job j;
      int n;
      if (pending.size() == 0) begin
        fail($sformatf("done on engine %0d with no job expected", e));
        return;
      end
      j = pending.pop_front();
      last_done = cycle;
      n = 1 << j.n_log;
      if (j.engine != e || j.ibuf != b) begin
        fail($sformatf("job %0d done on engine %0d buffer %0d, expected %0d/%0d", j.job_id, e, b,
                       j.engine, j.ibuf));
      end
      if (j.bad || j.rd_err || j.aborted || j.combine) begin
        int status;
        status = j.bad ? ST_BAD_DESC : j.aborted ? ST_ABORTED
               : (j.rd_err || j.comb_rd_err || j.comb_wr_err) ? ST_AXI_ERR : ST_OK;
        if (reported.size() == 0 || reported[0] != ((j.job_id << 8) | status)) begin
          fail($sformatf("job %0d has no report with status %0d before done", j.job_id, status));
        end else begin
          void'(reported.pop_front());
        end
      end
      if (j.bad || j.rd_err || j.aborted || j.comb_rd_err) begin
        if (!err) fail($sformatf("job %0d done without err", j.job_id));
      end else begin
        if (err) fail($sformatf("job %0d done with err", j.job_id));
        for (int w = 0; w < n / LANES; w++) begin
          if (writes[e][b][w] != 1) begin
            fail($sformatf("job %0d word %0d written %0d times", j.job_id, w, writes[e][b][w]));
          end
        end
        for (int w = n / LANES; w < BUF_WORDS; w++) begin
          if (writes[e][b][w] != 0) fail($sformatf("job %0d word %0d beyond N written", j.job_id, w));
        end
        for (int i = 0; i < n; i++) begin
          if (image[e][b][i] !== j.expected[i]) begin
            fail($sformatf("job %0d op %0d A %0d E %0d N %0d mode %0d shift %0d: LLR %0d is %0d, model %0d",
                           j.job_id, j.op, j.a_len, j.e_len, n, j.rm_mode, j.shift, i,
                           image[e][b][i], j.expected[i]));
            break;
          end
        end
        checked++;
      end
      for (int w = 0; w < BUF_WORDS; w++) writes[e][b][w] = 0;
    endfunction
  endclass

  // ===========================================================================
  // Job driver
  // ===========================================================================
  class rrec_driver;
    virtual mrn_code_if vif;
    rrec_mem            mem;
    rrec_scoreboard     sb;
    int unsigned        next_region;
    int                 next_id;
    int                 idle_pct = 30;

    function new(virtual mrn_code_if vif, rrec_mem mem, rrec_scoreboard sb);
      this.vif = vif;
      this.mem = mem;
      this.sb  = sb;
    endfunction

    function void place(rrec_job j);
      j.in_addr = 32'h0010_0000 + next_region * REGION + $urandom_range(15);
      next_region = (next_region + 1) % 64;
      for (int i = mem.err_lo.size() - 1; i >= 0; i--) begin
        if (mem.err_lo[i] >= j.in_addr - 16 && mem.err_lo[i] < j.in_addr + REGION - 16) begin
          mem.err_lo.delete(i);
          mem.err_hi.delete(i);
        end
      end
      for (int i = 0; i < j.e_len; i++) mem.data[j.in_addr+i] = j.llr[i];
      if (j.rd_err) begin
        int unsigned at;
        at = j.in_addr + $urandom_range(j.e_len - 1);
        mem.err_lo.push_back(at);
        mem.err_hi.push_back(at + 1);
      end
    endfunction

    task send(rrec_job j);
      job_t  fields;
      code_t code;
      fields            = '0;
      code              = '0;
      j.job_id          = next_id % JOB_ENTRIES;
      j.queue           = $urandom_range(NUM_QUEUES - 1);
      next_id++;
      fields.job_id     = JOB_ID_W'(j.job_id);
      fields.queue      = QID_W'(j.queue);
      fields.op         = 4'(j.op);
      fields.a_len      = ALEN_W'(j.a_len);
      fields.e_len      = ELEN_W'(j.e_len);
      fields.in_addr    = j.in_addr;
      fields.ctx.llr_shift = 3'(j.shift);
      fields.ctx.is_decode = 1'b1;
      fields.engine     = ENG_W'(j.engine);
      fields.ibuf       = j.ibuf[0];
      fields.ctx.comb_en = j.combine;
      fields.comb_buf   = CBUF_W'(j.comb_buf);
      fields.comb_first = j.comb_first;
      fields.comb_last  = j.comb_last;
      code.bad          = j.bad;
      code.n_log        = NLOG_W'(j.n_log);
      code.e_len        = ELEN_W'(j.e_len);
      code.rm_mode      = rm_mode_e'(j.rm_mode);
      code.ch_ilv       = (j.op == OP_DEC_UCI);
      code.in_ilv       = (j.op == OP_DEC_DCI);
      while ($urandom_range(99) < idle_pct) @(posedge clk_i);
      vif.valid <= 1'b1;
      vif.job   <= fields;
      vif.code  <= code;
      do @(posedge clk_i); while (!(vif.valid && vif.ready) && rst_ni);
      vif.valid <= 1'b0;
      j.t_push = cycle;
      if (rst_ni) sb.push(j);
    endtask

    function rrec_job make(int e_max, int uci_pct, int fill_mode);
      rrec_job j = new();
      j.draw(e_max, uci_pct);
      j.shift  = $urandom_range(3) == 0 ? $urandom_range(7) : $urandom_range(1);
      j.engine = $urandom_range(NUM_ENGINES - 1);
      j.ibuf   = $urandom_range(1);
      j.fill(fill_mode);
      j.predict();
      return j;
    endfunction
  endclass

  // ===========================================================================
  // Lock table reference and driver
  // ===========================================================================
  class lock_model;
    bit          owned  [NUM_COMB_BUFS];
    bit          cvalid [NUM_COMB_BUFS];
    bit          pend   [NUM_COMB_BUFS];
    int          seq_op [NUM_COMB_BUFS];
    int          seq_a  [NUM_COMB_BUFS];
    int          seq_e  [NUM_COMB_BUFS];
    int          grants;
    int          bads;
    int          refusals;
    int          releases;
    int          aborts;
    int          abort_at_release;
    int          errors;

    function void reset();
      foreach (owned[i]) begin
        owned[i]  = 0;
        cvalid[i] = 0;
        pend[i]   = 0;
      end
    endfunction
  endclass

  lock_model lm = new();
  bit        lock_exp_valid;
  bit        lock_exp_grant;
  bit        lock_exp_bad;
  int        held_buf [$];

  // reference of the specification's buffer rules, sampled every cycle
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      lm.reset();
      lock_exp_valid <= 1'b0;
      held_buf.delete();
    end else begin
      bit grant;
      bit bad;
      bit abort_hit;
      int b;
      int a;

      if (lock_exp_valid) begin
        if (!lock.acq_done || lock.acq_granted !== lock_exp_grant || lock.acq_bad !== lock_exp_bad) begin
          lm.errors++;
          $error("lock: acquire answer done %0b granted %0b bad %0b, expected 1 %0b %0b",
                 lock.acq_done, lock.acq_granted, lock.acq_bad, lock_exp_grant, lock_exp_bad);
        end
      end else if (lock.acq_done) begin
        lm.errors++;
        $error("lock: acq_done without an acquire");
      end

      grant = 0;
      bad   = 0;
      b     = int'(lock.acq_buf);
      if (lock.acq_valid) begin
        if (b >= NUM_COMB_BUFS) begin
          bad = 1;
        end else if (!lm.owned[b]) begin
          if (lock.acq_first || !lm.cvalid[b]) begin
            grant = 1;
          end else if (lm.seq_op[b] == int'(lock.acq_op) && lm.seq_a[b] == int'(lock.acq_a_len)
                       && lm.seq_e[b] == int'(lock.acq_e_len)) begin
            grant = 1;
          end else begin
            bad = 1;
          end
        end
      end
      lock_exp_valid <= lock.acq_valid;
      lock_exp_grant <= grant;
      lock_exp_bad   <= bad;

      // invalidate, ignored on a buffer owned in this cycle or taken in it
      if (comb.inv_valid && int'(comb.inv_buf) < NUM_COMB_BUFS) begin
        int v;
        v = int'(comb.inv_buf);
        if (!lm.owned[v] && !(grant && v == b)) lm.cvalid[v] = 0;
      end

      // An abort invalidate waits on an owned buffer for the owner's release,
      // and one that meets that release is applied by it.
      a         = int'(lock.inv_buf);
      abort_hit = lock.inv_valid && a < NUM_COMB_BUFS && lock.rel_valid && a == int'(lock.rel_buf);
      if (lock.inv_valid && a < NUM_COMB_BUFS) begin
        lm.aborts++;
        if (abort_hit) lm.abort_at_release++;
        else if (lm.owned[a] || (grant && a == b)) lm.pend[a] = 1;
        else lm.cvalid[a] = 0;
      end

      // release, same-cycle answer
      if (lock.rel_valid) begin
        int  r;
        bit  after;
        r     = int'(lock.rel_buf);
        after = (lm.pend[r] || abort_hit) ? 1'b0 :
                lock.rel_flip ? !lock.rel_last : lock.rel_first ? 1'b0 : lm.cvalid[r];
        if (!lm.owned[r]) begin
          lm.errors++;
          $error("lock: testbench released free buffer %0d", r);
        end
        if (lock.rel_valid_after !== after) begin
          lm.errors++;
          $error("lock: release of %0d gives valid_after %0b, expected %0b", r,
                 lock.rel_valid_after, after);
        end
        lm.owned[r]  = 0;
        lm.cvalid[r] = after;
        lm.pend[r]   = 0;
        lm.releases++;
      end

      if (grant) begin
        lm.owned[b] = 1;
        if (lock.acq_first || !lm.cvalid[b]) begin
          lm.seq_op[b] = int'(lock.acq_op);
          lm.seq_a[b]  = int'(lock.acq_a_len);
          lm.seq_e[b]  = int'(lock.acq_e_len);
        end
        lm.grants++;
      end
      if (bad) lm.bads++;
      if (lock.acq_valid && !grant && !bad) lm.refusals++;
    end
  end

  // random acquire, release and invalidate traffic on a few buffers
  task automatic lock_traffic(int cycles, int bufs);
    for (int t = 0; t < cycles; t++) begin
      int b = $urandom_range(bufs - 1);
      @(negedge clk_i);
      lock.acq_valid  <= 1'b0;
      lock.rel_valid  <= 1'b0;
      lock.inv_valid  <= 1'b0;
      comb.inv_valid  <= 1'b0;
      if ($urandom_range(2) == 0) begin
        lock.acq_valid  <= 1'b1;
        lock.acq_buf    <= CBUF_W'(($urandom_range(20) == 0) ? NUM_COMB_BUFS + b : b);
        lock.acq_job_id <= JOB_ID_W'($urandom);
        lock.acq_op     <= $urandom_range(1) ? OP_DEC_UCI : OP_DEC_DCI;
        lock.acq_a_len  <= ALEN_W'($urandom_range(1) ? 40 : 117);
        lock.acq_e_len  <= ELEN_W'($urandom_range(1) ? 512 : 1024);
        lock.acq_first  <= ($urandom_range(3) == 0);
      end
      if ($urandom_range(3) == 0) begin
        int r = $urandom_range(bufs - 1);
        if (lm.owned[r]) begin
          lock.rel_valid <= 1'b1;
          lock.rel_buf   <= CBUF_W'(r);
          lock.rel_flip  <= $urandom_range(1);
          lock.rel_last  <= ($urandom_range(3) == 0);
          lock.rel_first <= ($urandom_range(3) == 0);
          if ($urandom_range(3) == 0) begin
            lock.inv_valid <= 1'b1;
            lock.inv_buf   <= CBUF_W'(r);
          end
        end
      end
      if ($urandom_range(5) == 0) begin
        comb.inv_valid <= 1'b1;
        comb.inv_buf   <= CBUF_W'($urandom_range(bufs - 1));
      end
      if ($urandom_range(7) == 0) begin
        lock.inv_valid <= 1'b1;
        lock.inv_buf   <= CBUF_W'($urandom_range(bufs - 1));
      end
    end
    @(negedge clk_i);
    lock.acq_valid <= 1'b0;
    lock.rel_valid <= 1'b0;
    lock.inv_valid <= 1'b0;
    comb.inv_valid <= 1'b0;
    @(posedge clk_i);
    @(posedge clk_i);
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================
  rrec_mem        mem;
  rrec_wmem       wmem;
  rrec_scoreboard sb;
  rrec_driver     drv;
  int             rpt_ready_pct = 60;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_mon
    always @(posedge clk_i) begin
      if (rst_ni && sb != null) begin
        if (llr[e].valid) sb.on_write(e, int'(llr[e].buf_sel), int'(llr[e].addr), llr[e].data);
        if (llr[e].done) sb.on_done(e, int'(llr[e].buf_sel), llr[e].err);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && sb != null && rpt.valid && rpt.ready) sb.on_report(int'(rpt.job_id), int'(rpt.status));
    rpt.ready <= rst_ni && ($urandom_range(99) < rpt_ready_pct);
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================
  task automatic wait_idle(int limit);
    int t = 0;
    while (sb.pending.size() != 0 && t < limit) begin
      @(posedge clk_i);
      t++;
    end
    if (sb.pending.size() != 0) sb.fail($sformatf("%0d jobs not done after %0d cycles", sb.pending.size(), limit));
  endtask

  task automatic run_jobs(int count, int e_max, int uci_pct, int err_pct);
    for (int i = 0; i < count; i++) begin
      rrec_job j = drv.make(e_max, uci_pct, $urandom_range(2));
      j.bad    = ($urandom_range(99) < err_pct / 2);
      j.rd_err = !j.bad && ($urandom_range(99) < err_pct);
      drv.place(j);
      drv.send(j);
    end
    wait_idle(400000);
  endtask

  task automatic run_fixed(int op, int a_len, int e_len, int count, int fill_mode, output real per_job);
    int unsigned t0;
    mem.valid_pct = 100;
    mem.ready_pct = 100;
    mem.lat_extra = 0;
    drv.idle_pct  = 0;
    t0 = cycle;
    for (int i = 0; i < count; i++) begin
      rrec_job j = new();
      j.op     = op;
      j.a_len  = a_len;
      j.e_len  = e_len;
      j.shift  = 1;
      j.engine = i % NUM_ENGINES;
      j.ibuf   = (i / NUM_ENGINES) % 2;
      j.fill(fill_mode);
      j.predict();
      drv.place(j);
      drv.send(j);
    end
    wait_idle(200000);
    per_job = real'(sb.last_done - t0) / count;
    mem.valid_pct = 80;
    mem.ready_pct = 70;
    mem.lat_extra = 20;
    drv.idle_pct  = 30;
  endtask

  // Combining sequences on a few buffers, with the scheduler's lock calls
  bit          tb_slot   [NUM_COMB_BUFS];
  bit          tb_cvalid [NUM_COMB_BUFS];
  int          comb_jobs;
  int          comb_errors;
  int unsigned comb_cycles;

  task automatic lock_call_acquire(rrec_job j, output bit granted);
    @(negedge clk_i);
    lock.acq_valid  <= 1'b1;
    lock.acq_buf    <= CBUF_W'(j.comb_buf);
    lock.acq_job_id <= JOB_ID_W'(j.job_id);
    lock.acq_op     <= 4'(j.op);
    lock.acq_a_len  <= ALEN_W'(j.a_len);
    lock.acq_e_len  <= ELEN_W'(j.e_len);
    lock.acq_first  <= j.comb_first;
    @(negedge clk_i);
    lock.acq_valid <= 1'b0;
    granted = lock.acq_done && lock.acq_granted;
  endtask

  task automatic lock_call_release(rrec_job j, bit flip);
    @(negedge clk_i);
    lock.rel_valid <= 1'b1;
    lock.rel_buf   <= CBUF_W'(j.comb_buf);
    lock.rel_flip  <= flip;
    lock.rel_last  <= j.comb_last;
    lock.rel_first <= j.comb_first;
    @(negedge clk_i);
    lock.rel_valid <= 1'b0;
    if (flip) begin
      tb_slot[j.comb_buf]   = !tb_slot[j.comb_buf];
      tb_cvalid[j.comb_buf] = !j.comb_last;
    end else if (j.comb_first) begin
      tb_cvalid[j.comb_buf] = 0;
    end
  endtask

  // Each step runs one job of every sequence, back to back on distinct buffers.
  task automatic run_comb(int sequences, int ways, int err_pct);
    for (int s = 0; s < sequences; s++) begin
      rrec_job     proto [];
      rrec_job     step [];
      int          length;
      int          base;
      proto  = new[ways];
      step   = new[ways];
      length = $urandom_range(4, 2);
      base   = $urandom_range(NUM_COMB_BUFS - 1);
      foreach (proto[w]) proto[w] = drv.make((s + w) % 2 ? 8192 : 1100, 50, 0);
      for (int k = 0; k < length; k++) begin
        foreach (step[w]) begin
          rrec_job     j;
          bit          granted;
          int unsigned rd_at;
          int          n;
          int          b;
          b            = (base + w) % NUM_COMB_BUFS;
          j            = new();
          j.op         = proto[w].op;
          j.a_len      = proto[w].a_len;
          j.e_len      = proto[w].e_len;
          j.shift      = $urandom_range(2);
          j.engine     = $urandom_range(NUM_ENGINES - 1);
          j.ibuf       = $urandom_range(1);
          j.combine    = 1;
          j.comb_buf   = b;
          j.comb_first = (k == 0) || ($urandom_range(9) == 0);
          j.comb_last  = (k == length - 1) && $urandom_range(1);
          j.job_id     = (drv.next_id + w) % JOB_ENTRIES;
          j.fill($urandom_range(2));
          j.predict();
          n     = 1 << j.n_log;
          rd_at = COMB_BASE + 2048 * b + 1024 * tb_slot[b];
          if (!j.comb_first && tb_cvalid[b]) begin
            for (int i = 0; i < n; i++) begin
              int sum;
              sum = int'($signed(mem.data.exists(rd_at + i) ? mem.data[rd_at+i] : 8'h00))
                    + int'(j.expected[i]);
              j.expected[i] = byte'((sum > 31) ? 31 : (sum < -32) ? -32 : sum);
            end
            if ($urandom_range(99) < err_pct) begin
              j.comb_rd_err = 1;
              mem.err_lo.push_back(rd_at + $urandom_range(n - 1));
              mem.err_hi.push_back(mem.err_lo[$] + 1);
            end else if ($urandom_range(99) < err_pct) begin
              // the LLR read fails, so the slot data must still be drained
              j.rd_err = 1;
            end
          end
          if (!j.comb_last && !j.comb_rd_err && !j.rd_err && $urandom_range(99) < err_pct) begin
            j.comb_wr_err = 1;
            wmem.err_addr.push_back(COMB_BASE + 2048 * b + 1024 * !tb_slot[b]);
          end
          lock_call_acquire(j, granted);
          if (!granted) sb.fail($sformatf("combining job on buffer %0d not granted", b));
          step[w] = j;
        end

        foreach (step[w]) begin
          drv.place(step[w]);
          drv.send(step[w]);
        end
        wait_idle(50000);
        comb_cycles = sb.last_done - step[ways-1].t_push;

        foreach (step[w]) begin
          rrec_job     j;
          int unsigned wr_at;
          j     = step[w];
          wr_at = COMB_BASE + 2048 * j.comb_buf + 1024 * !tb_slot[j.comb_buf];
          comb_jobs++;
          if (j.comb_rd_err || j.comb_wr_err || j.rd_err) comb_errors++;
          if (!j.comb_last && !j.comb_rd_err && !j.rd_err) begin
            for (int i = 0; i < (1 << j.n_log); i++) begin
              if (byte'(mem.data[wr_at+i]) !== j.expected[i]) begin
                sb.fail($sformatf("buffer %0d slot byte %0d is %0d, expected %0d", j.comb_buf, i,
                                  byte'(mem.data[wr_at+i]), j.expected[i]));
                break;
              end
            end
          end
          lock_call_release(j, !(j.comb_rd_err || j.comb_wr_err || j.rd_err));
        end
        mem.err_lo.delete();
        mem.err_hi.delete();
        wmem.err_addr.delete();
      end
    end
  endtask

  // Repetitions on buffer b: the second one's release meets an abort
  // invalidate of b in its cycle and must report b invalid, and the third
  // one, which starts the contents again, must leave b valid.
  task automatic lock_abort_at_release(int b);
    rrec_job j;
    bit      granted;
    bit      after;

    j            = new();
    j.op         = OP_DEC_UCI;
    j.a_len      = 40;
    j.e_len      = 512;
    j.comb_buf   = b;
    j.comb_first = 1;
    j.comb_last  = 0;
    j.job_id     = 1;
    lock_call_acquire(j, granted);
    lock_call_release(j, 1'b1);

    j.comb_first = 0;
    lock_call_acquire(j, granted);
    if (!granted) begin
      lm.errors++;
      $error("lock: repetition on buffer %0d not granted", b);
    end
    @(negedge clk_i);
    lock.rel_valid <= 1'b1;
    lock.rel_buf   <= CBUF_W'(b);
    lock.rel_flip  <= 1'b1;
    lock.rel_last  <= 1'b0;
    lock.rel_first <= 1'b0;
    lock.inv_valid <= 1'b1;
    lock.inv_buf   <= CBUF_W'(b);
    @(posedge clk_i);
    after = lock.rel_valid_after;
    @(negedge clk_i);
    lock.rel_valid <= 1'b0;
    lock.inv_valid <= 1'b0;
    if (after !== 1'b0) begin
      lm.errors++;
      $error("lock: release meeting an abort invalidate of buffer %0d reports it valid", b);
    end

    j.job_id = 2;
    lock_call_acquire(j, granted);
    if (!granted) begin
      lm.errors++;
      $error("lock: next owner of buffer %0d not granted", b);
    end
    @(negedge clk_i);
    lock.rel_valid <= 1'b1;
    lock.rel_buf   <= CBUF_W'(b);
    lock.rel_flip  <= 1'b1;
    lock.rel_last  <= 1'b0;
    lock.rel_first <= 1'b0;
    @(posedge clk_i);
    after = lock.rel_valid_after;
    @(negedge clk_i);
    lock.rel_valid <= 1'b0;
    if (after !== 1'b1) begin
      lm.errors++;
      $error("lock: next owner's release of buffer %0d reports it invalid", b);
    end
  endtask

  // Buffer b is made valid, then requests name b plus the build's buffer
  // count, which only a build with fewer buffers than the index can carry.
  task automatic lock_out_of_range(int b);
    rrec_job j;
    bit      granted;
    bit      after;

    j            = new();
    j.op         = OP_DEC_DCI;
    j.a_len      = 40;
    j.e_len      = 512;
    j.comb_buf   = b;
    j.comb_first = 1;
    j.comb_last  = 0;
    j.job_id     = 3;
    lock_call_acquire(j, granted);
    lock_call_release(j, 1'b1);

    j.comb_buf = b + NUM_COMB_BUFS;
    lock_call_acquire(j, granted);
    if (granted) begin
      lm.errors++;
      $error("lock: buffer %0d outside the build granted", b + NUM_COMB_BUFS);
    end
    @(negedge clk_i);
    lock.inv_valid <= 1'b1;
    lock.inv_buf   <= CBUF_W'(b + NUM_COMB_BUFS);
    comb.inv_valid <= 1'b1;
    comb.inv_buf   <= CBUF_W'(b + NUM_COMB_BUFS);
    @(negedge clk_i);
    lock.inv_valid <= 1'b0;
    comb.inv_valid <= 1'b0;
    lock.rel_buf   <= CBUF_W'(b);
    @(posedge clk_i);
    after = lock.rel_valid_after;
    if (after !== 1'b1) begin
      lm.errors++;
      $error("lock: requests outside the build cleared buffer %0d", b);
    end
  endtask

  task automatic pulse_reset(int cycles);
    rst_ni <= 1'b0;
    repeat (cycles) @(posedge clk_i);
    sb.clear();
    mem.reset();
    wmem.reset();
    foreach (tb_slot[i]) begin
      tb_slot[i]   = 0;
      tb_cvalid[i] = 0;
    end
    rst_ni <= 1'b1;
  endtask

  initial begin
    int   seed_jobs;
    real  per_job;

    mem  = new(rd);
    wmem = new(wr, mem);
    sb   = new();
    drv = new(job, mem, sb);
    job.valid      <= 1'b0;
    rd.req_ready   <= 1'b0;
    rd.dat_valid   <= 1'b0;
    lock.acq_valid <= 1'b0;
    lock.rel_valid <= 1'b0;
    lock.inv_valid <= 1'b0;
    comb.inv_valid <= 1'b0;
    ctl.abort_q    <= '0;
    if (!$value$plusargs("jobs=%d", seed_jobs)) seed_jobs = 120;

    fork
      mem.run_req();
      mem.run_data();
      wmem.run();
    join_none

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    // a job offered in the first cycle after reset
    begin
      automatic rrec_job j = drv.make(1024, 50, 0);
      drv.place(j);
      drv.idle_pct = 0;
      drv.send(j);
      drv.idle_pct = 30;
      wait_idle(20000);
    end

    // directed corners: smallest N, heavy repetition with saturation, the
    // largest UCI triangle, puncturing and shortening
    begin
      automatic int op_list [8] = '{OP_DEC_UCI, OP_DEC_UCI, OP_DEC_DCI, OP_DEC_DCI, OP_DEC_UCI, OP_DEC_DCI,
                          OP_DEC_UCI, OP_DEC_DCI};
      automatic int a_list  [8] = '{12, 12, 12, 40, 117, 140, 1012, 40};
      automatic int e_list  [8] = '{8192, 21, 8192, 216, 1024, 164, 1040, 108};
      for (int i = 0; i < 8; i++) begin
        automatic rrec_job j = new();
        if (mrn_model_code_check(op_list[i], a_list[i], e_list[i]) != 1) begin
          $display("rrec: directed case op %0d A %0d E %0d outside the limits, skipped",
                   op_list[i], a_list[i], e_list[i]);
          continue;
        end
        j.op     = op_list[i];
        j.a_len  = a_list[i];
        j.e_len  = e_list[i];
        j.shift  = 0;
        j.engine = i % NUM_ENGINES;
        j.ibuf   = i % 2;
        j.fill(i < 3 ? 1 : 0);
        j.predict();
        drv.place(j);
        drv.send(j);
      end
      wait_idle(100000);
    end

    // random traffic with read errors and bad code parameters
    run_jobs(seed_jobs, 8192, 50, 10);

    // reset in mid-traffic, then a job in the first cycle after it
    fork
      run_jobs(6, 2048, 50, 0);
      begin
        repeat (400) @(posedge clk_i);
        pulse_reset(3);
      end
    join_any
    disable fork;
    fork
      mem.run_req();
      mem.run_data();
      wmem.run();
    join_none
    job.valid <= 1'b0;
    sb.clear();
    begin
      automatic rrec_job j = drv.make(1024, 50, 0);
      drv.place(j);
      drv.idle_pct = 0;
      drv.send(j);
      drv.idle_pct = 30;
      wait_idle(20000);
    end
    run_jobs(10, 1024, 50, 0);

    // abort of a queue: jobs of that queue end with err and ABORTED
    begin
      automatic rrec_job j = drv.make(1024, 50, 0);
      drv.place(j);
      drv.send(j);
      ctl.abort_q <= '1;
      j.aborted = 1;
      wait_idle(20000);
      ctl.abort_q <= '0;
      @(posedge clk_i);
    end

    // throughput at the architecture's measuring points
    run_fixed(OP_DEC_UCI, 117, 1024, 1, 0, per_job);
    $display("MEASURE rrec single job UCI E=1024: %0.1f cycles", per_job);
    run_fixed(OP_DEC_UCI, 117, 1024, 16, 0, per_job);
    $display("MEASURE rrec back-to-back UCI E=1024: %0.1f cycles per job", per_job);
    run_fixed(OP_DEC_DCI, 40, 1024, 16, 0, per_job);
    $display("MEASURE rrec back-to-back DCI E=1024: %0.1f cycles per job", per_job);
    run_fixed(OP_DEC_UCI, 117, 8192, 1, 0, per_job);
    $display("MEASURE rrec single job UCI E=8192: %0.1f cycles", per_job);
    run_fixed(OP_DEC_UCI, 117, 8192, 6, 0, per_job);
    $display("MEASURE rrec back-to-back UCI E=8192: %0.1f cycles per job", per_job);

    // combining sequences, clean and then with slot read and write-back errors
    run_comb(6, 1, 0);
    run_comb(6, 2, 25);
    run_comb(4, 3, 25);

    // slot reads behind a port that holds each request until the last
    // one has streamed
    mem.serial = 1;
    run_comb(4, 2, 25);
    mem.serial = 0;

    // one combining job that reads its slot and writes back, at E = 1,024
    mem.valid_pct  = 100;
    mem.ready_pct  = 100;
    mem.lat_extra  = 0;
    wmem.ready_pct = 100;
    begin
      rrec_job j;
      bit      granted;
      for (int k = 0; k < 2; k++) begin
        j            = new();
        j.op         = OP_DEC_UCI;
        j.a_len      = 117;
        j.e_len      = 1024;
        j.shift      = 1;
        j.combine    = 1;
        j.comb_buf   = 1;
        j.comb_first = (k == 0);
        j.job_id     = drv.next_id % JOB_ENTRIES;
        j.fill(0);
        j.predict();
        if (k == 1) begin
          for (int i = 0; i < 1024; i++) begin
            int sum;
            sum = int'($signed(mem.data[COMB_BASE+2048+1024*tb_slot[1]+i])) + int'(j.expected[i]);
            j.expected[i] = byte'((sum > 31) ? 31 : (sum < -32) ? -32 : sum);
          end
        end
        lock_call_acquire(j, granted);
        drv.place(j);
        drv.idle_pct = 0;
        drv.send(j);
        wait_idle(50000);
        comb_cycles = sb.last_done - j.t_push;
        lock_call_release(j, 1'b1);
      end
      $display("MEASURE rrec combining UCI E=1024 with slot read and write-back: %0d cycles",
               comb_cycles);
    end
    mem.valid_pct  = 80;
    mem.ready_pct  = 70;
    mem.lat_extra  = 20;
    wmem.ready_pct = 70;
    drv.idle_pct   = 30;

    // lock table
    lock_abort_at_release(5);
    if (NUM_COMB_BUFS + 4 < 2 ** CBUF_W) lock_out_of_range(4);
    lock_traffic(4000, 6);
    lock_traffic(2000, NUM_COMB_BUFS);

    $display("rrec: %0d combining jobs had an injected read or write-back error", comb_errors);
    $display("rrec: %0d jobs checked, %0d combining, %0d write-backs, %0d lock grants, %0d bad, %0d refused, %0d releases",
             sb.checked, comb_jobs, wmem.bursts, lm.grants, lm.bads, lm.refusals, lm.releases);
    $display("rrec: %0d abort invalidates, %0d of them in the cycle of the owner's release",
             lm.aborts, lm.abort_at_release);
    if (sb.errors != 0 || lm.errors != 0 || wmem.errors != 0 || sb.checked < 20 || comb_jobs < 20
        || lm.grants < 100 || lm.bads == 0 || lm.abort_at_release < 10) begin
      $error("FAIL tb_rrec: %0d job errors, %0d lock errors, %0d write errors", sb.errors,
             lm.errors, wmem.errors);
    end else begin
      $display("PASS tb_rrec");
    end
    $finish;
  end

  initial begin
    #50ms;
    $error("FAIL tb_rrec: time-out");
    $finish;
  end

endmodule
