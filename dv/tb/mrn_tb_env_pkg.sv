// =============================================================================
// mrn_tb_env_pkg.sv
// Top-level scoreboard, coverage and environment
// =============================================================================

package mrn_tb_env_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;

`include "mrn_model_dpi.svh"

  // ===========================================================================
  // Memory layout
  // ===========================================================================
  localparam bit [31:0] SQ_REGION   = 32'h1000_0000;
  localparam bit [31:0] CQ_REGION   = 32'h1100_0000;
  localparam bit [31:0] DATA_REGION = 32'h2000_0000;
  localparam bit [31:0] COMB_REGION = 32'h4000_0000;
  localparam bit [31:0] RING_STRIDE = 32'h0001_0000;

  // ===========================================================================
  // Commit and capture timing
  // ===========================================================================
  // A job captures in cycle t + CAPTURE_DELAY, t being its descriptor's last R
  // beat, and a commit whose APB access completes in cycle w takes effect in
  // cycle w + COMMIT_DELAY. A commit that takes effect in the capture cycle or
  // earlier is captured, so the last access captured completes in cycle
  // t + COMMIT_BOUNDARY.
  localparam int CAPTURE_DELAY   = 2;
  localparam int COMMIT_DELAY    = 1;
  localparam int COMMIT_BOUNDARY = CAPTURE_DELAY - COMMIT_DELAY;

  function automatic bit commit_captured(int unsigned commit_cycle, int unsigned last_beat);
    return longint'(commit_cycle) + COMMIT_DELAY <= longint'(last_beat) + CAPTURE_DELAY;
  endfunction

  // ===========================================================================
  // Coverage of the test plan
  // ===========================================================================
  class mrn_tb_cov;
    int op;
    int status;
    int rm_mode;
    int list_log2;
    int queue;
    int bad_rule;
    int err_kind;
    bit record_failed[int];

    covergroup cg_job;
      cp_op: coverpoint op {
        bins enc_dci = {OP_ENC_DCI};
        bins enc_bch = {OP_ENC_BCH};
        bins enc_uci = {OP_ENC_UCI};
        bins dec_uci = {OP_DEC_UCI};
        bins dec_dci = {OP_DEC_DCI};
        bins invalid = default;
      }
      cp_status: coverpoint status {
        bins ok       = {ST_OK};
        bins crc_fail = {ST_CRC_FAIL};
        bins aborted  = {ST_ABORTED};
        bins bad_desc = {ST_BAD_DESC};
        bins axi_err  = {ST_AXI_ERR};
      }
      cp_rm: coverpoint rm_mode {
        bins repeat_mode = {RM_REPEAT};
        bins puncture    = {RM_PUNCT};
        bins shorten     = {RM_SHORTEN};
      }
      cp_list: coverpoint list_log2 {
        bins l1 = {0};
        bins l2 = {1};
        bins l4 = {2};
        bins l8 = {3};
      }
      cp_queue: coverpoint queue {
        bins q[] = {[0:15]};
      }
      // The coverage file names the bins of an array by their index, so the
      // array starts at 0 (no rule) to make rule[n] the bin of rule n.
      cp_bad: coverpoint bad_rule {
        bins rule[] = {[0:8]};
      }
      cp_err: coverpoint err_kind {
        bins desc_read = {1};
        bins data_read = {2};
        bins data_write = {3};
        bins cpl_write = {4};
      }
      x_op_rm: cross cp_op, cp_rm;
      x_op_status: cross cp_op, cp_status;
    endgroup

    function new();
      cg_job = new();
    endfunction

    function void sample_job(mrn_tb_job job, int status, int list_log2);
      this.op        = job.op;
      this.status    = status;
      this.rm_mode   = op_valid(job.op) && limits_ok(job.op, job.a_len, job.e_len) ?
                       rm_mode_of(job.op, job.a_len, job.e_len) : -1;
      this.list_log2 = op_decode(job.op) ? list_log2 : -1;
      this.queue     = job.q;
      this.bad_rule  = job.exp_bad_rule;
      this.err_kind  = job.desc_err ? 1 : (job.exp_axi_err ? (op_decode(job.op) ? 2 : 3) : 0);
      if (record_failed.exists(128 * job.q + job.idx)) err_kind = 4;
      cg_job.sample();
    endfunction

    // record writes with an error response
    function void record_write_failed(int q, int idx);
      record_failed[128 * q + idx] = 1;
    endfunction
  endclass

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  typedef struct {
    int unsigned cycle;
    bit [15:0]   ctx;
    bit [15:0]   gen;
  } commit_t;

  typedef struct {
    int q;
    int idx;
    int count;
  } fetch_t;

  typedef struct {
    int          q;
    int          first;
    int          beats;
    bit          stale;
    int unsigned cycle;
  } record_burst_t;

  typedef struct {
    int          q;
    int unsigned cycle;
    int          beats;
    bit [31:0]   addr;
  } bus_event_t;

  typedef struct {
    bit        valid;
    int        slot;
    int        op;
    int        a_len;
    int        e_len;
    byte       data[0:1023];
  } comb_state_t;

  class mrn_tb_sb extends mrn_tb_listener;
    mrn_tb_axi_mem memory;
    mrn_tb_cov     cov;

    // queue state
    bit [31:0]   sq_base[16];
    bit [31:0]   cq_base[16];
    int          ring_log2[16];
    mrn_tb_job   jobs[16][int];
    int          fetch_next[16];
    int          cpl_next[16];
    int unsigned cpl_b_cycle[16][$];
    int          aw_next[16];
    record_burst_t bursts[16][$];
    bit [15:0]   shadow[16];
    bit          aborting[16];
    commit_t     commits[16][$];
    fetch_t      desc_fifo[$];
    mrn_tb_job   all_jobs[$];
    bit [31:0]   comb_base;
    comb_state_t comb[64];

    // bus activity for tests that act on a transaction
    int unsigned ar_count[16];
    int unsigned ar_cycle[16];
    bit [31:0]   ar_addr[16];
    int unsigned r_last_cycle[16];
    int unsigned aw_count[16];
    int unsigned aw_cycle[16];
    bit [31:0]   aw_addr[16];
    int unsigned reads_at[bit [31:0]];
    int          payload_engine[bit [31:0]];

    // record bursts, descriptor reads and aborts of each queue
    bus_event_t  record_aws[$];
    bus_event_t  desc_reads[$];
    bus_event_t  desc_last_beats[$];
    int unsigned abort_cycle[16];
    int unsigned split_err_reads;

    // record write attempts and descriptor reads of each job, by ring position
    int          record_queue[$];
    bit [127:0]  record_data[$][$];
    int          tries[int];
    int unsigned first_try_cycle[int];
    bit [127:0]  first_try[int];
    bit [31:0]   record_addr[int];
    int          reads[int];
    int unsigned first_read[int];
    int unsigned last_read[int];
    bit          read_merged[int];
    bit          clear_raised[int];

    // completion streams stopped by a failed record burst
    bit          stopped[16];
    int unsigned stop_cycle[16];
    int          stop_index[16];
    bit          reread_check[16];
    int unsigned resume_cycle[16];
    int          rewinds[16];
    int          late_bursts[16];

    // counters
    int unsigned records;
    int unsigned records_by_status[8];
    int unsigned decodes_ok;
    int unsigned encodes_ok;
    int unsigned gens_checked[16];
    int unsigned first_record_cycle[16];

    function new(mrn_tb_axi_mem memory);
      this.memory = memory;
      cov = new();
      reset();
    endfunction

    // -------------------------------------------------------------------------
    // Reset drops every pending job, because nothing survives a reset of the block.
    // -------------------------------------------------------------------------
    function void reset();
      foreach (all_jobs[i]) if (all_jobs[i].done_count == 0) all_jobs[i].no_record = 1;
      for (int q = 0; q < 16; q++) begin
        jobs[q].delete();
        sq_base[q]   = '0;
        cq_base[q]   = '0;
        ring_log2[q] = 0;
        fetch_next[q] = 0;
        cpl_next[q]  = 0;
        cpl_b_cycle[q].delete();
        aw_next[q]   = 0;
        bursts[q].delete();
        shadow[q]    = '0;
        aborting[q]  = 0;
        commits[q].delete();
        stopped[q]   = 0;
        reread_check[q] = 0;
        resume_cycle[q] = 0;
      end
      desc_fifo.delete();
      record_queue.delete();
      record_data.delete();
      tries.delete();
      first_try_cycle.delete();
      first_try.delete();
      record_addr.delete();
      reads.delete();
      first_read.delete();
      last_read.delete();
      read_merged.delete();
      clear_raised.delete();
      reads_at.delete();
      payload_engine.delete();
      comb_base = '0;
      foreach (comb[b]) comb[b].valid = 0;
    endfunction

    function void set_ring(int q, bit [31:0] sq, bit [31:0] cq, int log2_size);
      sq_base[q]   = sq;
      cq_base[q]   = cq;
      ring_log2[q] = log2_size;
      fetch_next[q] = 0;
      cpl_next[q]   = 0;
      aw_next[q]    = 0;
      bursts[q].delete();
      stopped[q]      = 0;
      reread_check[q] = 0;
    endfunction

    function void add_job(mrn_tb_job job);
      int key = key_of(job.q, job.idx);
      jobs[job.q][job.idx] = job;
      all_jobs.push_back(job);
      tries.delete(key);
      first_try_cycle.delete(key);
      first_try.delete(key);
      record_addr.delete(key);
      reads.delete(key);
      first_read.delete(key);
      last_read.delete(key);
      read_merged.delete(key);
      clear_raised.delete(key);
    endfunction

    // -------------------------------------------------------------------------
    // Reads and record writes of one job
    // -------------------------------------------------------------------------
    function int key_of(int q, int idx);
      return 128 * q + idx;
    endfunction

    function bit owns_key(mrn_tb_job job);
      return jobs[job.q].exists(job.idx) && jobs[job.q][job.idx] == job;
    endfunction

    function int read_count(mrn_tb_job job);
      int key = key_of(job.q, job.idx);
      return (owns_key(job) && reads.exists(key)) ? reads[key] : 0;
    endfunction

    function int unsigned first_read_cycle(mrn_tb_job job);
      int key = key_of(job.q, job.idx);
      return (owns_key(job) && first_read.exists(key)) ? first_read[key] : 0;
    endfunction

    function int write_tries(mrn_tb_job job);
      int key = key_of(job.q, job.idx);
      return (owns_key(job) && tries.exists(key)) ? tries[key] : 0;
    endfunction

    // Data of the first burst that carried the job's record, whatever its response
    function bit first_write(mrn_tb_job job, output bit [127:0] data);
      int key = key_of(job.q, job.idx);
      data = '0;
      if (!owns_key(job) || !first_try.exists(key)) return 0;
      data = first_try[key];
      return 1;
    endfunction

    // Word w of the job's completed record
    function bit [31:0] record_word(mrn_tb_job job, int w);
      int key = key_of(job.q, job.idx);
      if (!owns_key(job) || !record_addr.exists(key)) return '0;
      return memory.peek32(record_addr[key] + 4 * w);
    endfunction

    // -------------------------------------------------------------------------
    // Context and generation history from the APB writes
    // -------------------------------------------------------------------------
    virtual function void on_apb_write(bit [11:0] addr, bit [31:0] data, bit err,
                                       int unsigned cycle);
      int q;
      bit [11:0] offset;
      if (addr == REG_COMB_BASE) comb_base = {data[31:4], 4'h0};
      if (addr < QREG_BASE || addr >= QREG_BASE + QREG_STRIDE * 16) return;
      q      = (addr - QREG_BASE) / QREG_STRIDE;
      offset = (addr - QREG_BASE) % QREG_STRIDE;
      if (q >= NUM_QUEUES) return;
      if (offset == Q_SHADOW_CTX) shadow[q] = data[15:0];
      if (offset == Q_CQ_BASE && !err) cq_base[q] = {data[31:4], 4'h0};
      if (offset == Q_CMD && data[2]) resume_cycle[q] = cycle;
      if (offset == Q_CMD && data[3]) begin
        aborting[q]    = 1;
        abort_cycle[q] = cycle;
      end
      if (offset == Q_CMD && data[2] && !has_pending(q)) aborting[q] = 0;
      if (offset == Q_CMD && data[0]) begin
        commit_t entry;
        entry.cycle = cycle;
        entry.ctx   = shadow[q];
        entry.gen   = (commits[q].size() > 0) ? commits[q][$].gen + 16'd1 : 16'd1;
        commits[q].push_back(entry);
      end
    endfunction

    // A resume during an abort restarts a stopped completion stream, and the abort goes on.
    function bit has_pending(int q);
      for (int idx = 0; idx < 128; idx++)
        if (jobs[q].exists(idx) && jobs[q][idx].done_count == 0 && !jobs[q][idx].no_record)
          return 1;
      return 0;
    endfunction

    // Context and generation of a job whose descriptor's last R beat came in last_beat
    function void captured(int q, int unsigned last_beat, output bit [15:0] ctx,
                           output bit [15:0] gen);
      ctx = '0;
      gen = '0;
      for (int i = 0; i < commits[q].size(); i++) begin
        if (!commit_captured(commits[q][i].cycle, last_beat)) break;
        ctx = commits[q][i].ctx;
        gen = commits[q][i].gen;
      end
    endfunction

    function bit [15:0] current_gen(int q);
      return (commits[q].size() > 0) ? commits[q][$].gen : 16'd0;
    endfunction

    // -------------------------------------------------------------------------
    // Descriptor fetch and capture
    // -------------------------------------------------------------------------
    function int queue_of_sq(bit [31:0] addr);
      for (int q = 0; q < NUM_QUEUES; q++)
        if (ring_log2[q] > 0 && addr >= sq_base[q] && addr < sq_base[q] + 32 * (1 << ring_log2[q]))
          return q;
      return -1;
    endfunction

    // An abort reads up to four descriptors at once for their tags.
    virtual function void on_ar(int id, bit [31:0] addr, int beats, int unsigned cycle);
      fetch_t fetch;
      int     slot;
      int     count;
      ar_count[id]++;
      ar_cycle[id] = cycle;
      ar_addr[id]  = addr;
      reads_at[addr] = reads_at.exists(addr) ? reads_at[addr] + 1 : 1;
      if (id != 0) return;
      fetch.q     = queue_of_sq(addr);
      fetch.count = 1;
      if (fetch.q < 0) begin
        tb_error($sformatf("descriptor read at 0x%08h is in no submission ring", addr));
        fetch.idx = -1;
        desc_fifo.push_back(fetch);
        return;
      end
      slot  = (addr - sq_base[fetch.q]) / 32;
      count = beats / 2;
      if (addr[4:0] != 0 || beats % 2 != 0 || count > (aborting[fetch.q] ? 4 : 1))
        tb_error($sformatf("q%0d descriptor read 0x%08h of %0d beats", fetch.q, addr, beats));
      if (count < 1) count = 1;
      if (slot + count > (1 << ring_log2[fetch.q]))
        tb_error($sformatf("q%0d descriptor read of %0d from slot %0d passes the ring end",
                           fetch.q, count, slot));

      // first read after the resume of a stream stopped during an abort
      if (reread_check[fetch.q] && resume_cycle[fetch.q] > stop_cycle[fetch.q] &&
          cycle > resume_cycle[fetch.q]) begin
        int target;
        reread_check[fetch.q] = 0;
        if (reread_from(fetch.q, slot, target)) begin
          if (target != fetch_next[fetch.q]) rewinds[fetch.q]++;
          fetch_next[fetch.q] = target;
        end else
          tb_error($sformatf("q%0d read slot %0d after its resume, expected the first tag job from index %0d without a completed record",
                             fetch.q, slot, stop_index[fetch.q]));
      end
      if (slot != fetch_next[fetch.q] % (1 << ring_log2[fetch.q]))
        tb_error($sformatf("q%0d fetched slot %0d, expected index %0d", fetch.q, slot,
                           fetch_next[fetch.q]));
      fetch.count = count;
      begin
        bus_event_t read;
        read.q     = fetch.q;
        read.cycle = cycle;
        read.beats = beats;
        read.addr  = addr;
        desc_reads.push_back(read);
      end
      for (int k = 0; k < count; k++) begin
        int key;
        fetch.idx = fetch_next[fetch.q];
        key       = key_of(fetch.q, fetch.idx);
        if (!jobs[fetch.q].exists(fetch.idx))
          tb_error($sformatf("q%0d fetched index %0d that was never submitted", fetch.q,
                             fetch.idx));
        reads[key] = reads.exists(key) ? reads[key] + 1 : 1;
        if (!first_read.exists(key)) first_read[key] = cycle;
        last_read[key]   = cycle;
        read_merged[key] = (count > 1);
        fetch_next[fetch.q] = (fetch_next[fetch.q] + 1) % 128;
        desc_fifo.push_back(fetch);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Tag reads set back after a failed record write
    // -------------------------------------------------------------------------
    // A descriptor read after the abort's APB write is a tag read. A fetch that
    // was already on its way can still reach the bus after the write, so a
    // single-descriptor read within FETCH_LAG cycles of it may be either.
    localparam int FETCH_LAG = 32;
    localparam int READ_TABLE  = 0;
    localparam int READ_EITHER = 1;
    localparam int READ_TAG    = 2;

    function int read_kind(int q, int idx);
      int key = key_of(q, idx);
      if (!last_read.exists(key) || last_read[key] <= abort_cycle[q]) return READ_TABLE;
      if (read_merged[key] || last_read[key] > abort_cycle[q] + FETCH_LAG) return READ_TAG;
      return READ_EITHER;
    endfunction

    // After the resume the reads start again at the first tag job whose record
    // did not complete, or go on where they stopped when no tag job is owed.
    function bit reread_from(int q, int slot, output int target);
      int size = 1 << ring_log2[q];
      int span = (fetch_next[q] - stop_index[q] + 128) % 128;
      for (int d = 0; d < span; d++) begin
        int idx  = (stop_index[q] + d) % 128;
        int kind = read_kind(q, idx);
        if (kind != READ_TABLE && idx % size == slot) begin
          target = idx;
          return 1;
        end
        if (kind == READ_TAG) return 0;
      end
      target = fetch_next[q];
      return slot == fetch_next[q] % size;
    endfunction

    // Each job of a merged tag read captures at the second beat of its own
    // descriptor. Only a descriptor with an errored beat of its own loses its tag.
    virtual function void on_r_last(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                                    int unsigned cycle);
      fetch_t      fetch;
      mrn_tb_job   job;
      int          count;
      int unsigned own_beat;
      r_last_cycle[id] = cycle;
      if (id != 0) return;
      if (desc_fifo.size() == 0) begin
        tb_error("descriptor read data without a request");
        return;
      end
      count = desc_fifo[0].count;
      begin
        int errored = 0;
        for (int k = 0; k < count && desc_fifo.size() > 0; k++) begin
          bit err = (resp != RESP_OKAY);
          if (memory.beat_resps.size() == beats && beats == 2 * count)
            err = memory.beat_resps[2*k] != RESP_OKAY || memory.beat_resps[2*k + 1] != RESP_OKAY;
          errored += err;
          fetch = desc_fifo.pop_front();
          begin
            bus_event_t last_beat;
            last_beat.q     = fetch.q;
            last_beat.cycle = (memory.beat_cycles.size() == beats && beats == 2 * count) ?
                              memory.beat_cycles[2*k + 1] : cycle;
            last_beat.beats = 2;
            last_beat.addr  = (fetch.q < 0 || fetch.idx < 0) ? '0 :
                              sq_base[fetch.q] + 32 * (fetch.idx % (1 << ring_log2[fetch.q]));
            desc_last_beats.push_back(last_beat);
            own_beat = last_beat.cycle;
          end
          if (fetch.idx < 0 || !jobs[fetch.q].exists(fetch.idx)) continue;
          job = jobs[fetch.q][fetch.idx];
          job.fetched       = 1;
          job.capture_cycle = own_beat;
          job.desc_err      = err;
        end
        if (errored > 0 && errored < count) split_err_reads++;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Record bursts and their order against data writes
    // -------------------------------------------------------------------------
    function int queue_of_cq(bit [31:0] addr);
      for (int q = 0; q < NUM_QUEUES; q++)
        if (ring_log2[q] > 0 && addr >= cq_base[q] && addr < cq_base[q] + 16 * (1 << ring_log2[q]))
          return q;
      return -1;
    endfunction

    virtual function void on_aw(int id, bit [31:0] addr, int beats, int unsigned cycle);
      int            q;
      int            slot;
      int            size;
      record_burst_t burst;
      aw_count[id]++;
      aw_cycle[id] = cycle;
      aw_addr[id]  = addr;
      if (id >= 3) payload_engine[addr] = id - 3;
      if (id != 0) return;
      q = queue_of_cq(addr);
      record_queue.push_back(q);
      if (q < 0) begin
        tb_error($sformatf("record write at 0x%08h is in no completion ring", addr));
        return;
      end
      begin
        bus_event_t write;
        write.q     = q;
        write.cycle = cycle;
        write.beats = beats;
        write.addr  = addr;
        record_aws.push_back(write);
      end
      size = 1 << ring_log2[q];
      slot = (addr - cq_base[q]) / 16;

      // A stopped stream may still issue bursts that follow the failed one, and
      // its rewrite starts at the failed record once the queue is resumed.
      if (stopped[q] && !(slot == aw_next[q] % size &&
                          (aw_next[q] - cpl_next[q] + 128) % 128 < size)) begin
        if (slot != cpl_next[q] % size) begin
          tb_error($sformatf("q%0d record burst at slot %0d while stopped, expected index %0d or the rewrite from %0d",
                             q, slot, aw_next[q], cpl_next[q]));
          return;
        end
        if (resume_cycle[q] <= stop_cycle[q] || cycle <= resume_cycle[q])
          tb_error($sformatf("q%0d rewrites index %0d before a resume", q, cpl_next[q]));
        if (aborting[q] && bursts[q].size() > 0)
          tb_error($sformatf("q%0d rewrites index %0d with %0d record bursts still unanswered", q,
                             cpl_next[q], bursts[q].size()));
        stopped[q] = 0;
        aw_next[q] = cpl_next[q];
      end else if (slot != aw_next[q] % size) begin
        tb_error($sformatf("q%0d record burst starts at slot %0d, expected index %0d", q, slot,
                           aw_next[q]));
        return;
      end
      if (slot + beats > size)
        tb_error($sformatf("q%0d record burst of %0d from slot %0d passes the ring end", q, beats,
                           slot));
      burst.q     = q;
      burst.first = aw_next[q];
      burst.beats = beats;
      burst.stale = stopped[q];
      burst.cycle = cycle;
      bursts[q].push_back(burst);
      if (stopped[q]) late_bursts[q]++;
      for (int k = 0; k < beats; k++) begin
        int        idx = (aw_next[q] + k) % 128;
        int        key = key_of(q, idx);
        mrn_tb_job job;
        if (!jobs[q].exists(idx)) begin
          tb_error($sformatf("q%0d record burst covers index %0d that was never submitted", q,
                             idx));
          continue;
        end
        tries[key] = tries.exists(key) ? tries[key] + 1 : 1;
        job = jobs[q][idx];
        foreach (memory.wr_open[i]) begin
          bit [31:0] lo = memory.wr_open[i].addr;
          bit [31:0] hi = lo + 16 * memory.wr_open[i].beats - 1;
          if (memory.wr_open[i].id != 0 && lo <= job.out_addr + job.out_bytes() - 1 &&
              hi >= job.out_addr)
            tb_error($sformatf("%s: record written before its data write has its response",
                               job.name()));
        end
      end
      aw_next[q] = (aw_next[q] + beats) % 128;
    endfunction

    // -------------------------------------------------------------------------
    // Record check at the burst's write response
    // -------------------------------------------------------------------------
    // A failed burst stops the queue's stream at its first record. Bursts of
    // that queue issued behind it complete nothing, whatever their response,
    // and the records are written again from the failed one after the resume.
    // The queue of each response comes from its AW in order, because CQ_BASE
    // may have moved since the burst was issued.
    virtual function void on_b(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                               int unsigned cycle);
      int            q;
      record_burst_t burst;
      bit [127:0]    data[$];
      if (id != 0) return;
      if (record_queue.size() == 0) begin
        tb_error("record write response without its address");
        return;
      end
      q = record_queue.pop_front();
      if (record_data.size() > 0) data = record_data.pop_front();
      else tb_error($sformatf("record write response at 0x%08h before its data", addr));
      if (q < 0) return;
      if (bursts[q].size() == 0) begin
        tb_error($sformatf("q%0d record write response without a burst", q));
        return;
      end
      burst = bursts[q].pop_front();
      note_first_tries(q, burst, data);

      if (!burst.stale && resp != RESP_OKAY) begin
        cov.record_write_failed(q, cpl_next[q]);
        for (int i = 0; i < bursts[q].size(); i++) bursts[q][i].stale = 1;
        stopped[q]      = 1;
        stop_cycle[q]   = cycle;
        stop_index[q]   = cpl_next[q];
        reread_check[q] = aborting[q];
      end
      if (burst.stale || resp != RESP_OKAY) begin
        raise_clears(q, burst, data);
        return;
      end

      if (burst.first != cpl_next[q])
        tb_error($sformatf("q%0d record burst from index %0d completes with index %0d owed", q,
                           burst.first, cpl_next[q]));
      for (int k = 0; k < burst.beats; k++) begin
        if (!jobs[q].exists(cpl_next[q])) break;
        check_record(jobs[q][cpl_next[q]], addr + 16 * k, burst.cycle);
        cpl_next[q] = (cpl_next[q] + 1) % 128;
        cpl_b_cycle[q].push_back(cycle);
      end
    endfunction

    function void note_first_tries(int q, record_burst_t burst, bit [127:0] data[$]);
      for (int k = 0; k < burst.beats && k < data.size(); k++) begin
        int key = key_of(q, (burst.first + k) % 128);
        if (first_try.exists(key)) continue;
        first_try[key]       = data[k];
        first_try_cycle[key] = burst.cycle;
      end
    endfunction

    // The record of an aborted COMB_FIRST job raises its buffer's clear at its
    // first hand-off, also when that write fails. A job of the queue ahead of
    // it that is still owed may own the buffer, and its release applies the
    // clear when its own record completes.
    function void raise_clears(int q, record_burst_t burst, bit [127:0] data[$]);
      for (int k = 0; k < burst.beats && k < data.size(); k++) begin
        int        idx = (burst.first + k) % 128;
        int        key = key_of(q, idx);
        mrn_tb_job job;
        bit [31:0] word0 = data[k][31:0];
        if (!jobs[q].exists(idx) || clear_raised.exists(key)) continue;
        job = jobs[q][idx];
        if (word0[18:16] != ST_ABORTED || !abort_clears(job)) continue;
        clear_raised[key] = 1;
        if (!owner_ahead(job)) comb[job.comb_buf].valid = 0;
      end
    endfunction

    function bit abort_clears(mrn_tb_job job);
      bit [15:0] ctx;
      bit [15:0] gen;
      if (!op_decode(job.op) || !job.fetched || job.desc_err || !job.comb_first ||
          job.comb_buf >= NUM_COMB_BUFS)
        return 0;
      captured(job.q, job.capture_cycle, ctx, gen);
      return ctx[6];
    endfunction

    function bit owner_ahead(mrn_tb_job job);
      for (int d = 0; d < (job.idx - cpl_next[job.q] + 128) % 128; d++) begin
        int idx = (cpl_next[job.q] + d) % 128;
        if (jobs[job.q].exists(idx) && jobs[job.q][idx].done_count == 0 &&
            op_decode(jobs[job.q][idx].op) && jobs[job.q][idx].comb_buf == job.comb_buf)
          return 1;
      end
      return 0;
    endfunction

    function bit [15:0] list_ok(bit [15:0] ctx);
      return (1 << ctx[2:1]) <= MAX_L;
    endfunction

    function int bad_rule(mrn_tb_job job);
      bit [15:0] ctx = job.cap_ctx;
      if (!op_valid(job.op)) return 1;
      if (op_decode(job.op) != ctx[0]) return 2;
      if (job.exp_bad_rule == 3) return 3;
      if (job.out_addr[3:0] != 0) return 4;
      if (op_decode(job.op) && !list_ok(ctx)) return 5;
      if (op_decode(job.op) && ctx[6] && job.comb_buf >= NUM_COMB_BUFS) return 6;
      if (!limits_ok(job.op, job.a_len, job.e_len)) return 7;
      if (op_decode(job.op) && ctx[6] && !job.comb_first && comb[job.comb_buf].valid &&
          (comb[job.comb_buf].op != job.op || comb[job.comb_buf].a_len != job.a_len ||
           comb[job.comb_buf].e_len != job.e_len))
        return 8;
      return 0;
    endfunction

    // An aborted COMB_FIRST job of the same buffer later in the queue clears the
    // buffer at the release of the job that owned it at the abort.
    function bit aborted_first_behind(mrn_tb_job job);
      for (int idx = 0; idx < 128; idx++) begin
        mrn_tb_job later;
        if (!jobs[job.q].exists(idx)) continue;
        later = jobs[job.q][idx];
        if (later != job && later.done_count == 0 && !later.no_record && later.comb_first &&
            later.comb_buf == job.comb_buf && (later.must_abort || later.abort_ok) &&
            !clear_raised.exists(key_of(later.q, later.idx)))
          return 1;
      end
      return 0;
    endfunction

    function void check_bytes(mrn_tb_job job, string what, bit [31:0] addr,
                              input byte unsigned expected[0:1023], int bytes);
      int bad = 0;
      for (int i = 0; i < bytes; i++) begin
        bit [7:0] seen = memory.peek(addr + i);
        if (seen != expected[i]) begin
          if (bad < 4)
            tb_error($sformatf("%s: %s byte %0d expected 0x%02h seen 0x%02h", job.name(), what,
                               i, expected[i], seen));
          bad++;
        end
      end
      if (bad > 4) tb_error($sformatf("%s: %s has %0d wrong bytes", job.name(), what, bad));
    endfunction

    function void check_record(mrn_tb_job job, bit [31:0] addr, int unsigned aw_cycle);
      int           key = key_of(job.q, job.idx);
      bit           kept;
      bit [127:0]   first;
      bit           abort_seen;
      bit           exp_valid;
      bit [31:0]    word[4];
      int           status;
      int           exp_status;
      int           exp_metric = 0;
      int           rule;
      bit [15:0]    exp_tag = job.tag;
      byte unsigned expected[0:1023];
      byte          comb_in[0:1023];
      byte          comb_out[0:1023];
      int           comb_mode = 0;
      bit           comb_job;
      int           list_log2;

      // A commit that completes after the last R beat can still be captured, so the
      // prediction is made only now.
      if (job.fetched) captured(job.q, job.capture_cycle, job.cap_ctx, job.cap_gen);
      for (int w = 0; w < 4; w++) word[w] = memory.peek32(addr + 4 * w);
      status = word[0][18:16];
      job.done_count++;
      job.status_seen = status;
      job.cycles_seen = word[2];
      job.metric_seen = word[1][31:16];
      job.done_cycle  = memory.vif.cycle;
      records++;
      records_by_status[status]++;
      if (first_record_cycle[job.q] == 0) first_record_cycle[job.q] = memory.vif.cycle;

      record_addr[key] = addr;
      if (job.done_count > 1) tb_error($sformatf("%s: second record", job.name()));
      if (job.no_record) tb_error($sformatf("%s: record for a job dropped by reset", job.name()));
      if (!job.fetched && !(status == ST_ABORTED))
        tb_error($sformatf("%s: record without a descriptor fetch", job.name()));

      // A record written again keeps the fields of its first hand-off, unless
      // its descriptor was read again for its tag after that write.
      kept = first_try.exists(key) && first_try_cycle[key] != aw_cycle &&
             !(last_read.exists(key) && last_read[key] > first_try_cycle[key]);
      first = kept ? first_try[key] : '0;
      if (kept && (word[0][19:16] != first[19:16] || word[1] != first[63:32] ||
                   word[2] != first[95:64]))
        tb_error($sformatf("%s: rewritten record 0x%08h_%08h_%08h differs from its first hand-off 0x%08h_%08h_%08h",
                           job.name(), word[2], word[1], word[0], first[95:64], first[63:32],
                           first[31:0]));

      // expected status
      list_log2  = job.cap_ctx[2:1];
      rule       = job.desc_err ? 0 : bad_rule(job);
      abort_seen = job.must_abort || (job.abort_ok && status == ST_ABORTED);
      if (kept && first[18:16] != ST_ABORTED) abort_seen = 0;
      if (job.desc_err) exp_tag = '0;
      if (abort_seen) exp_status = ST_ABORTED;
      else if (job.desc_err) begin
        exp_status = ST_AXI_ERR;
        exp_tag    = '0;
      end else if (rule != 0) exp_status = ST_BAD_DESC;
      else if (job.exp_axi_err) exp_status = ST_AXI_ERR;
      else if (!op_decode(job.op)) begin
        exp_status = ST_OK;
        mrn_model_encode(job.op, job.a_len, job.e_len, job.enc_rnti, job.payload, expected);
        check_bytes(job, "codeword", job.out_addr, expected, job.out_bytes());
      end else begin
        if (job.cap_ctx[6]) begin
          comb_state_t state = comb[job.comb_buf];
          comb_mode = (job.comb_first || !state.valid) ? 1 : 2;
          comb_in   = state.data;
        end
        exp_status = mrn_model_decode(job.op, job.a_len, job.e_len, job.rnti, list_log2,
                                      PE_PER_PATH, job.cap_ctx[5:3], job.llr, comb_mode,
                                      comb_in, comb_out, exp_metric, expected);
        check_bytes(job, "payload", job.out_addr, expected, job.out_bytes());
      end
      if (exp_status == ST_BAD_DESC) job.exp_bad_rule = rule;
      if (exp_status == ST_ABORTED && !op_decode(job.op)) exp_metric = 0;

      // combining state and write-back
      comb_job = op_decode(job.op) && job.fetched && !job.desc_err && job.cap_ctx[6] &&
                 job.comb_buf < NUM_COMB_BUFS;
      if (comb_mode != 0 && exp_status inside {ST_OK, ST_CRC_FAIL}) begin
        int n_len = 1 << n_log_of(job.op, job.a_len, job.e_len);
        int slot  = comb[job.comb_buf].slot;
        if (!job.comb_last) begin
          bit [31:0] other = comb_base + 2048 * job.comb_buf + 1024 * (1 - slot);
          byte unsigned wb[0:1023];
          foreach (wb[i]) wb[i] = comb_out[i];
          check_bytes(job, "combining write-back", other, wb, n_len);
        end
        comb[job.comb_buf].slot  = 1 - slot;
        comb[job.comb_buf].valid = !job.comb_last;
        comb[job.comb_buf].op    = job.op;
        comb[job.comb_buf].a_len = job.a_len;
        comb[job.comb_buf].e_len = job.e_len;
        comb[job.comb_buf].data  = comb_out;
      end else if (comb_job && job.comb_first && exp_status == ST_AXI_ERR) begin
        comb[job.comb_buf].valid = 0;
      end else if (comb_job && job.comb_first && exp_status == ST_BAD_DESC &&
                   rule inside {4, 5, 7}) begin
        comb[job.comb_buf].valid = 0;
      end else if (comb_job && job.comb_first && exp_status == ST_ABORTED) begin
        if (!clear_raised.exists(key)) comb[job.comb_buf].valid = 0;
        clear_raised[key] = 1;
      end
      if (comb_job && exp_status == ST_ABORTED && aborted_first_behind(job))
        comb[job.comb_buf].valid = 0;

      // COMB_VALID is the buffer's contents-valid bit after the job, and 0 for an
      // aborted COMB_FIRST job, whose clear may have been raised at an earlier
      // hand-off. A COMB_FIRST job refused under rule 4, 5 or 7 names a valid
      // buffer and clears it. Other BAD_DESC jobs but rule 8 are left out,
      // because they may never have looked at their buffer.
      exp_valid = comb_job ? comb[job.comb_buf].valid : 1'b0;
      if (comb_job && job.comb_first && exp_status == ST_ABORTED) exp_valid = 0;
      if (comb_job && status == exp_status &&
          (exp_status != ST_BAD_DESC || rule == 8 || (job.comb_first && rule inside {4, 5, 7})) &&
          word[0][19] != exp_valid)
        tb_error($sformatf("%s: COMB_VALID %0d, buffer %0d contents-valid is %0d", job.name(),
                           word[0][19], job.comb_buf, exp_valid));

      // fields
      if (status != exp_status)
        tb_error($sformatf("%s: status expected %0d seen %0d", job.name(), exp_status, status));
      if (word[0][15:0] != exp_tag)
        tb_error($sformatf("%s: tag expected 0x%04h seen 0x%04h", job.name(), exp_tag,
                           word[0][15:0]));
      if (word[0][23:20] != job.q[3:0])
        tb_error($sformatf("%s: queue field %0d", job.name(), word[0][23:20]));
      if (word[0][30:24] != job.idx[6:0])
        tb_error($sformatf("%s: index field %0d", job.name(), word[0][30:24]));
      if (status == exp_status && job.fetched) gens_checked[job.q]++;
      if (status == exp_status && job.fetched && word[1][15:0] != job.cap_gen)
        tb_error($sformatf("%s: generation expected %0d seen %0d (capture cycle %0d)",
                           job.name(), job.cap_gen, word[1][15:0], job.capture_cycle));
      if (status == exp_status && status inside {ST_OK, ST_CRC_FAIL} &&
          word[1][31:16] != exp_metric[15:0])
        tb_error($sformatf("%s: metric expected %0d seen %0d", job.name(), exp_metric,
                           word[1][31:16]));
      if (status inside {ST_OK, ST_CRC_FAIL} && (word[2] == 0 || word[2] > 200000))
        tb_error($sformatf("%s: implausible cycle count %0d", job.name(), word[2]));
      if (word[3] != 0) tb_error($sformatf("%s: record word 3 is 0x%08h", job.name(), word[3]));

      // untouched output after BAD_DESC
      if (status == ST_BAD_DESC && exp_status == ST_BAD_DESC) begin
        for (int i = 0; i < job.out_bytes(); i++)
          if (memory.peek(job.out_addr + i) != 8'hEE) begin
            tb_error($sformatf("%s: BAD_DESC job wrote its output", job.name()));
            break;
          end
      end

      if (status == ST_OK && !op_decode(job.op)) encodes_ok++;
      if (status inside {ST_OK, ST_CRC_FAIL} && op_decode(job.op)) decodes_ok++;
      cov.sample_job(job, status, list_log2);
    endfunction

    // -------------------------------------------------------------------------
    // CQ_PROD read at cycle c may count records with a response before c
    // -------------------------------------------------------------------------
    function void check_cq_prod(int q, bit [6:0] cq_prod, bit [6:0] cq_cons, int unsigned cycle);
      int written = 0;
      int shown   = (cq_prod - cq_cons) % 128;
      int pending = (cpl_next[q] - cq_cons) % 128;
      for (int i = 0; i < cpl_b_cycle[q].size(); i++) if (cpl_b_cycle[q][i] >= cycle) written++;
      if (shown > pending - written)
        tb_error($sformatf("q%0d CQ_PROD %0d passes a slot without a written record (next %0d)",
                           q, cq_prod, cpl_next[q]));
    endfunction

    function void trim_b_cycles(int unsigned cycle);
      for (int q = 0; q < 16; q++)
        while (cpl_b_cycle[q].size() > 0 && cpl_b_cycle[q][0] + 8 < cycle)
          void'(cpl_b_cycle[q].pop_front());
    endfunction

    function int engine_of(mrn_tb_job job);
      return payload_engine.exists(job.out_addr) ? payload_engine[job.out_addr] : -1;
    endfunction

    function int reads_of(bit [31:0] addr);
      return reads_at.exists(addr) ? reads_at[addr] : 0;
    endfunction

    // -------------------------------------------------------------------------
    // Record data from the W channel
    // -------------------------------------------------------------------------
    // The memory keeps nothing of a write with an error response, so the data of
    // every record burst is taken from the W channel, paired with AW in order.
    // A reset drops the bursts of both sides, as it drops them on the bus.
    task watch_record_data();
      int         aw_ids[$];
      bit [127:0] beats[$];
      bit [127:0] written[$][$];
      forever begin
        @(posedge memory.vif.clk);
        if (memory.vif.rst_n !== 1'b1) begin
          aw_ids.delete();
          beats.delete();
          written.delete();
          record_queue.delete();
          record_data.delete();
          continue;
        end
        if (memory.vif.awvalid === 1'b1 && memory.vif.awready === 1'b1)
          aw_ids.push_back(memory.vif.awid);
        if (memory.vif.wvalid === 1'b1 && memory.vif.wready === 1'b1) begin
          beats.push_back(memory.vif.wdata);
          if (memory.vif.wlast === 1'b1) begin
            written.push_back(beats);
            beats.delete();
          end
        end
        while (aw_ids.size() > 0 && written.size() > 0) begin
          int         id = aw_ids.pop_front();
          bit [127:0] data[$];
          data = written.pop_front();
          if (id == 0) record_data.push_back(data);
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // End of test
    // -------------------------------------------------------------------------
    function int pending();
      int count = 0;
      foreach (all_jobs[i]) if (all_jobs[i].done_count == 0 && !all_jobs[i].no_record) count++;
      return count;
    endfunction

    function void final_check();
      int missing = 0;
      foreach (all_jobs[i]) begin
        if (all_jobs[i].done_count == 0 && !all_jobs[i].no_record) begin
          if (missing < 5)
            tb_error($sformatf("%s: no record (%s)", all_jobs[i].name(), all_jobs[i].fetched ?
                               $sformatf("descriptor read at cycle %0d", all_jobs[i].capture_cycle) :
                               "descriptor never read"));
          missing++;
        end
      end
      if (missing > 0) tb_error($sformatf("%0d accepted jobs without a record", missing));
    endfunction
  endclass

  // ===========================================================================
  // Environment and firmware helpers
  // ===========================================================================
  class mrn_tb_env;
    virtual mrn_tb_apb_if apb_vif;
    virtual mrn_tb_axi_if axi_vif;
    mrn_tb_apb     apb;
    mrn_tb_axi_mem axi;
    mrn_tb_sb      sb;
    mrn_tb_jobgen  gen;

    bit [31:0] data_next = DATA_REGION;
    int        sq_prod[16];
    int        cq_cons[16];
    bit        queue_on[16];
    bit        poll_on;
    int        poll_gap = 40;
    int unsigned resets;

    function new(virtual mrn_tb_apb_if apb_vif, virtual mrn_tb_axi_if axi_vif);
      this.apb_vif = apb_vif;
      this.axi_vif = axi_vif;
      apb = new(apb_vif);
      axi = new(axi_vif);
      sb  = new(axi);
      gen = new();
      apb.listener = sb;
      axi.listener = sb;
      axi.check_windows = 1;
    endfunction

    task start();
      apb.idle();
      axi.run();
      fork
        poller();
        sb.watch_record_data();
      join_none
    endtask

    task clocks(int count);
      repeat (count) @(posedge apb_vif.clk);
    endtask

    function void forget_queues();
      resets++;
      foreach (queue_on[q]) begin
        queue_on[q] = 0;
        sq_prod[q]  = 0;
        cq_cons[q]  = 0;
      end
      sb.reset();
    endfunction

    // -------------------------------------------------------------------------
    // Queue setup
    // -------------------------------------------------------------------------
    task setup_queue(int q, int log2_size, bit [15:0] ctx);
      bit [31:0] sq = SQ_REGION + RING_STRIDE * q;
      bit [31:0] cq = CQ_REGION + RING_STRIDE * q;
      apb.qwrite(q, Q_SQ_BASE, sq);
      apb.qwrite(q, Q_CQ_BASE, cq);
      apb.qwrite(q, Q_RING_SIZE, log2_size);
      sb.set_ring(q, sq, cq, log2_size);
      axi.allow_write(cq, 16 * (1 << log2_size));
      axi.fill(cq, 16 * (1 << log2_size), 8'h00);
      sq_prod[q]  = 0;
      cq_cons[q]  = 0;
      queue_on[q] = 1;
      commit(q, ctx);
    endtask

    task commit(int q, bit [15:0] ctx);
      apb.qwrite(q, Q_SHADOW_CTX, ctx);
      apb.qwrite(q, Q_CMD, CMD_COMMIT);
    endtask

    // -------------------------------------------------------------------------
    // Buffers and submission
    // -------------------------------------------------------------------------
    function bit [31:0] alloc(int bytes);
      bit [31:0] addr = data_next;
      data_next = data_next + ((bytes + 64 + 15) & ~32'd15);
      return addr;
    endfunction

    localparam bit [7:0] OUT_FILL = 8'hEE;

    function void place_job(mrn_tb_job job);
      int        offset = (job.in_offset >= 0) ? job.in_offset : $urandom_range(15, 0);
      bit [31:0] buffer = alloc(job.in_bytes() + 16);
      job.in_addr  = buffer + offset;
      job.out_addr = alloc(job.out_bytes() + 16);
      if (job.misalign_out) job.out_addr += 4;
      for (int i = 0; i < job.in_bytes(); i++)
        axi.poke(job.in_addr + i, op_decode(job.op) ? job.llr[i] : job.payload[i]);
      axi.fill(job.out_addr, ((job.out_bytes() + 15) & ~15) + 16, OUT_FILL);
      axi.allow_write(job.out_addr, job.out_bytes());
    endfunction

    // output buffer still holds the fill of place_job
    function bit output_untouched(mrn_tb_job job);
      for (int i = 0; i < job.out_bytes(); i++)
        if (axi.peek(job.out_addr + i) != OUT_FILL) return 1'b0;
      return 1'b1;
    endfunction

    function int ring_size(int q);
      return 1 << sb.ring_log2[q];
    endfunction

    // Waits for a free slot and writes the descriptor without ringing the doorbell.
    task queue_job(mrn_tb_job job);
      bit [7:0]  bytes[32];
      int        slot;
      int unsigned waited = 0;
      while ((sq_prod[job.q] - cq_cons[job.q] + 128) % 128 >= ring_size(job.q)) begin
        clocks(10);
        waited += 10;
        if (waited > 400000) begin
          tb_error($sformatf("q%0d ring stays full", job.q));
          return;
        end
      end
      job.idx = sq_prod[job.q];
      place_job(job);
      job.descriptor(bytes);
      slot = job.idx % ring_size(job.q);
      for (int i = 0; i < 32; i++) axi.poke(sb.sq_base[job.q] + 32 * slot + i, bytes[i]);
      sb.add_job(job);
      sq_prod[job.q] = (sq_prod[job.q] + 1) % 128;
    endtask

    task doorbell(int q);
      apb.qwrite(q, Q_SQ_PROD, sq_prod[q]);
    endtask

    task submit(mrn_tb_job job);
      queue_job(job);
      doorbell(job.q);
    endtask

    // -------------------------------------------------------------------------
    // Decode inputs from the model's encoder
    // -------------------------------------------------------------------------
    function void make_llrs(mrn_tb_job job, real es_n0_db = 99.0, int magnitude = 20,
                            real scale = 2.0, int zeros = 0);
      byte unsigned codeword[0:1023];
      int enc_op = (job.op == OP_DEC_DCI) ? OP_ENC_DCI : OP_ENC_UCI;
      if (!limits_ok(job.op, job.a_len, job.e_len)) begin
        foreach (job.llr[i]) job.llr[i] = byte'($urandom);
        return;
      end
      mrn_model_encode(enc_op, job.a_len, job.e_len, job.enc_rnti, job.payload, codeword);
      foreach (job.llr[i]) job.llr[i] = 0;
      if (es_n0_db >= 90.0) mrn_tb_llr_src::noiseless(codeword, job.e_len, magnitude, job.llr);
      else mrn_tb_llr_src::awgn(codeword, job.e_len, es_n0_db, scale, job.llr);
      if (zeros > 0) mrn_tb_llr_src::plant_zeros(job.e_len, zeros, job.llr);
    endfunction

    // -------------------------------------------------------------------------
    // Completion consumer
    // -------------------------------------------------------------------------
    // A reset during the CQ_PROD read drops the access, because the value and the
    // scoreboard's ring state no longer belong together.
    task consume(int q);
      bit [31:0] value;
      int unsigned cycle;
      int unsigned resets_before = resets;
      apb.qread(q, Q_CQ_PROD, value);
      cycle = apb.last_cycle;
      clocks(1);
      if (!poll_on || resets != resets_before || apb_vif.rst_n !== 1'b1) return;
      sb.check_cq_prod(q, value[6:0], cq_cons[q][6:0], cycle);
      if (value[6:0] != cq_cons[q][6:0]) begin
        apb.qwrite(q, Q_CQ_CONS, value[6:0]);
        cq_cons[q] = value[6:0];
      end
    endtask

    task poller();
      forever begin
        clocks(poll_gap);
        if (!poll_on || apb_vif.rst_n !== 1'b1) continue;
        for (int q = 0; q < NUM_QUEUES; q++) if (queue_on[q] && poll_on) consume(q);
        sb.trim_b_cycles(apb_vif.cycle);
      end
    endtask

    task wait_done(int unsigned max_cycles);
      int unsigned waited = 0;
      while (sb.pending() > 0 && waited < max_cycles) begin
        clocks(50);
        waited += 50;
      end
      if (sb.pending() > 0)
        tb_error($sformatf("%0d jobs still without a record after %0d cycles", sb.pending(),
                           max_cycles));
      clocks(4 * poll_gap + 100);
    endtask

    // -------------------------------------------------------------------------
    // Engines and bus events
    // -------------------------------------------------------------------------
    task engines_offline(int mask);
      apb.write(REG_ENG_CTRL, mask);
    endtask

    function int all_engines();
      return (1 << NUM_ENGINES) - 1;
    endfunction

    // Waits for a read on the ID whose address lies in [lo, hi], counted from now.
    task wait_ar(int id, bit [31:0] lo, bit [31:0] hi, int unsigned max_cycles, output bit seen);
      int unsigned count = sb.ar_count[id];
      int unsigned waited = 0;
      seen = 0;
      while (waited < max_cycles) begin
        @(posedge apb_vif.clk);
        waited++;
        if (sb.ar_count[id] != count) begin
          count = sb.ar_count[id];
          if (sb.ar_addr[id] >= lo && sb.ar_addr[id] <= hi) begin
            seen = 1;
            return;
          end
        end
      end
    endtask

    task wait_aw(int id, bit [31:0] lo, bit [31:0] hi, int unsigned max_cycles, output bit seen);
      int unsigned count = sb.aw_count[id];
      int unsigned waited = 0;
      seen = 0;
      while (waited < max_cycles) begin
        @(posedge apb_vif.clk);
        waited++;
        if (sb.aw_count[id] != count) begin
          count = sb.aw_count[id];
          if (sb.aw_addr[id] >= lo && sb.aw_addr[id] <= hi) begin
            seen = 1;
            return;
          end
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Error log
    // -------------------------------------------------------------------------
    task pop_log(output int code, output int q, output int info, output bit [31:0] addr,
                 output int held);
      bit [31:0] value;
      apb.read(REG_LOG_STATUS, value);
      held = value[3:0];
      code = 0;
      q    = 0;
      info = 0;
      addr = '0;
      if (held == 0) return;
      apb.read(REG_LOG_INFO, value);
      code = value[3:0];
      q    = value[7:4];
      info = value[31:16];
      apb.read(REG_LOG_ADDR, addr);
      apb.write(REG_LOG_POP, 32'h1);
    endtask

    task expect_log(int exp_code, string what);
      int        code;
      int        q;
      int        info;
      bit [31:0] addr;
      int        held;
      bit        found = 0;
      for (int i = 0; i < 8; i++) begin
        pop_log(code, q, info, addr, held);
        if (held == 0) break;
        if (code == exp_code) begin
          found = 1;
          break;
        end
      end
      if (!found) tb_error($sformatf("%s: no error log entry with code %0d", what, exp_code));
    endtask

    task clear_log();
      int        code;
      int        q;
      int        info;
      bit [31:0] addr;
      int        held;
      for (int i = 0; i < 9; i++) begin
        pop_log(code, q, info, addr, held);
        if (held == 0) break;
      end
      apb.write(REG_LOG_STATUS, 32'h100);
    endtask
  endclass

endpackage
