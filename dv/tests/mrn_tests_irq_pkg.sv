// =============================================================================
// mrn_tests_irq_pkg.sv
// Interrupt coalescing, statistics and bus limit tests
// =============================================================================

package mrn_tests_irq_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;

  localparam int AXI_READ_LIMIT  = 16;
  localparam int AXI_WRITE_LIMIT = 8;

  localparam bit [11:0] REG_COAL_BASE  = 12'h040;
  localparam bit [11:0] REG_STAT_CPL   = 12'h800;
  localparam bit [11:0] REG_STAT_BUSY  = 12'hC00;
  localparam bit [11:0] REG_STAT_AXI   = 12'hC40;
  localparam bit [11:0] REG_STAT_CLEAR = 12'hC80;
  localparam bit [31:0] IRQ_ERR_BIT    = 32'h0001_0000;

  localparam int STAT_AXI_RD  = 0;
  localparam int STAT_AXI_WR  = 1;
  localparam int STAT_AXI_CPL = 2;

  // Cover points of the coalescing cases and of the counter classes
  typedef enum int {
    COV_THRESHOLD_ONE,
    COV_THRESHOLD_MANY,
    COV_TIMER_EXPIRY,
    COV_TIMER_WITH_COUNT,
    COV_ACK_ON_SIGNAL,
    COV_ACK_ON_COMPLETION,
    COV_GROUP_MOVE_PENDING,
    COV_RESET_MID_COUNT,
    COV_TWO_GROUPS_ONE_CYCLE
  } irq_case_e;

  typedef enum int {
    COV_CPL_OK,
    COV_CPL_CRC_FAIL,
    COV_CPL_ABORTED,
    COV_CPL_BAD_DESC,
    COV_CPL_AXI_ERR,
    COV_BUSY,
    COV_AXI_RD,
    COV_AXI_WR,
    COV_AXI_CPL,
    COV_ECC_SINGLE,
    COV_ECC_DOUBLE,
    COV_CLEAR_ON_COUNT
  } stat_case_e;

  class mrn_irq_cov;
    int irq_case;
    int stat_case;
    int group;

    covergroup cg_irq;
      cp_case: coverpoint irq_case {
        bins threshold_one        = {COV_THRESHOLD_ONE};
        bins threshold_many       = {COV_THRESHOLD_MANY};
        bins timer_expiry         = {COV_TIMER_EXPIRY};
        bins timer_with_count     = {COV_TIMER_WITH_COUNT};
        bins ack_on_signal        = {COV_ACK_ON_SIGNAL};
        bins ack_on_completion    = {COV_ACK_ON_COMPLETION};
        bins group_move_pending   = {COV_GROUP_MOVE_PENDING};
        bins reset_mid_count      = {COV_RESET_MID_COUNT};
        bins two_groups_one_cycle = {COV_TWO_GROUPS_ONE_CYCLE};
      }
      cp_group: coverpoint group {
        bins g[] = {[0:3]};
      }
    endgroup

    covergroup cg_stat;
      cp_counter: coverpoint stat_case {
        bins cpl_ok         = {COV_CPL_OK};
        bins cpl_crc_fail   = {COV_CPL_CRC_FAIL};
        bins cpl_aborted    = {COV_CPL_ABORTED};
        bins cpl_bad_desc   = {COV_CPL_BAD_DESC};
        bins cpl_axi_err    = {COV_CPL_AXI_ERR};
        bins busy           = {COV_BUSY};
        bins axi_rd         = {COV_AXI_RD};
        bins axi_wr         = {COV_AXI_WR};
        bins axi_cpl        = {COV_AXI_CPL};
        bins ecc_single     = {COV_ECC_SINGLE};
        bins ecc_double     = {COV_ECC_DOUBLE};
        bins clear_on_count = {COV_CLEAR_ON_COUNT};
      }
    endgroup

    function new();
      cg_irq  = new();
      cg_stat = new();
    endfunction

    function void irq(irq_case_e value, int group);
      irq_case   = value;
      this.group = group;
      cg_irq.sample();
    endfunction

    function void stat(int value);
      stat_case = value;
      cg_stat.sample();
    endfunction
  endclass

  typedef struct {
    int unsigned cycle;
    int          group;
    int          q;
    int          status;
  } completion_t;

  typedef struct {
    int unsigned cycle;
    bit [11:0]   addr;
    bit [31:0]   data;
  } apb_event_t;

  // ===========================================================================
  // Interrupt and statistics predictor
  // ===========================================================================
  // Built from the testbench's own view of the ports: record write responses,
  // APB writes and the captured contexts that the scoreboard derives from the
  // commit history. Every cycle it predicts IRQ_STATUS and irq_o.
  class mrn_irq_model extends mrn_tb_listener;
    mrn_tb_env   env;

    // events waiting for their cycle
    completion_t completions[$];
    apb_event_t  writes[$];
    apb_event_t  status_reads_seen[$];
    int unsigned error_cycles[$];

    // coalescing state
    int          pending[4];
    bit          timer_on[4];
    int unsigned expiry[4];
    bit [7:0]    coal_count[4];
    bit [15:0]   coal_timer[4];
    bit [31:0]   status;
    bit [31:0]   enable;
    bit [31:0]   status_held[int unsigned];
    bit          rst_prev;
    bit          started;

    // record tracking
    int          record_next[16];
    bit          stream_stopped[16];

    // checks and what they saw
    bit          check_lines = 1;
    bit          check_error_bit = 1;
    int unsigned line_errors;
    int unsigned signals[4];
    int unsigned threshold_signals[4];
    int unsigned timer_signals[4];
    int unsigned rises[4];
    int unsigned last_rise_cycle[4];
    int unsigned last_b_cycle;
    int unsigned ack_on_signal;
    int unsigned ack_on_completion;
    int unsigned joint_signals;
    int unsigned timer_with_count;
    int unsigned counted;
    int unsigned status_reads;

    // statistics
    completion_t stat_events[$];
    int unsigned cpl_clear_cycle;
    int unsigned axi_errors[3];
    int unsigned busy_sum[2];
    int unsigned busy_open;
    int          busy_engine = -1;
    int          engine_of_tag[int];
    int unsigned stat_reads;
    int unsigned clear_on_count;
    bit          log_busy;

    mrn_irq_cov  cov;
    int          last_group[16];

    function new(mrn_tb_env env);
      this.env = env;
      cov      = new();
      reset_state(0);
    endfunction

    function void reset_state(int unsigned cycle);
      for (int g = 0; g < 4; g++) if (pending[g] > 0) cov.irq(COV_RESET_MID_COUNT, g);
      foreach (last_group[q]) last_group[q] = -1;
      for (int g = 0; g < 4; g++) begin
        pending[g]    = 0;
        timer_on[g]   = 0;
        expiry[g]     = 0;
        coal_count[g] = 0;
        coal_timer[g] = 0;
      end
      status = 0;
      enable = 0;
      foreach (record_next[q]) record_next[q] = 0;
      foreach (stream_stopped[q]) stream_stopped[q] = 0;
      completions.delete();
      writes.delete();
      error_cycles.delete();
      stat_events.delete();
      cpl_clear_cycle = cycle;
      foreach (axi_errors[i]) axi_errors[i] = 0;
      foreach (busy_sum[e]) busy_sum[e] = 0;
      busy_open = 0;
      engine_of_tag.delete();
    endfunction

    function bit [31:0] group_mask();
      return (32'd1 << IRQ_GROUPS) - 1;
    endfunction

    // An entry offered to the error log in cycle c sets IRQ_STATUS[16] at its end.
    function void error_at(int unsigned cycle);
      error_cycles.push_back(cycle);
    endfunction

    // -------------------------------------------------------------------------
    // Records at their write response
    // -------------------------------------------------------------------------
    virtual function void on_b(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                               int unsigned cycle);
      int q;
      if (resp != RESP_OKAY) axi_errors[(id == 0) ? STAT_AXI_CPL : STAT_AXI_WR]++;
      if (id != 0) return;
      q = env.sb.queue_of_cq(addr);
      if (q < 0) return;

      // After a failed burst only the rewrite of its first record completes, so
      // bursts of the queue already issued behind it count for nothing.
      if (resp != RESP_OKAY) begin
        stream_stopped[q] = 1;
        return;
      end
      if ((addr - env.sb.cq_base[q]) / 16 != record_next[q] % env.ring_size(q)) begin
        if (!stream_stopped[q])
          tb_error($sformatf("q%0d record burst at slot %0d, expected index %0d", q,
                             (addr - env.sb.cq_base[q]) / 16, record_next[q]));
        return;
      end
      stream_stopped[q] = 0;
      last_b_cycle      = cycle;
      // The record's status keys its counter. The scoreboard checks that status
      // against the model at the same response.
      for (int k = 0; k < beats; k++) begin
        completion_t entry;
        bit [31:0]   word0 = env.axi.peek32(addr + 16 * k);
        bit [31:0]   cycles = env.axi.peek32(addr + 16 * k + 8);
        int          index = record_next[q];
        int          slot = (addr + 16 * k - env.sb.cq_base[q]) / 16;
        bit [15:0]   ctx = '0;
        bit [15:0]   gen;
        mrn_tb_job   job = null;
        if (slot != index % env.ring_size(q))
          tb_error($sformatf("q%0d record in slot %0d, expected index %0d", q, slot, index));
        if (env.sb.jobs[q].exists(index)) job = env.sb.jobs[q][index];
        if (job != null && job.fetched) env.sb.captured(q, job.capture_cycle, ctx, gen);
        entry.cycle  = cycle + 1;
        entry.group  = ctx[10:9] % IRQ_GROUPS;
        if (last_group[q] >= 0 && last_group[q] != entry.group && pending[last_group[q]] > 0)
          cov.irq(COV_GROUP_MOVE_PENDING, last_group[q]);
        last_group[q] = entry.group;
        entry.q      = q;
        entry.status = word0[18:16];
        completions.push_back(entry);
        stat_events.push_back(entry);
        if (entry.cycle == cpl_clear_cycle) begin
          clear_on_count++;
          cov.stat(COV_CLEAR_ON_COUNT);
        end
        // A decode reported without a payload write belongs to the one engine
        // online, or to no known engine.
        if (log_busy && job != null && op_decode(job.op))
          tb_info($sformatf("BUSY record q%0d index %0d tag %0d status %0d cycles %0d engine %0d at %0d",
                            q, index, job.tag, word0[18:16], cycles,
                            engine_of_tag.exists(job.tag) ? engine_of_tag[job.tag] : busy_engine,
                            cycle));
        if (job != null && op_decode(job.op)) begin
          if (engine_of_tag.exists(job.tag)) busy_sum[engine_of_tag[job.tag]] += cycles;
          else if (NUM_ENGINES == 1) busy_sum[0] += cycles;
          else if (busy_engine >= 0) busy_sum[busy_engine] += cycles;
          else busy_open += cycles;
        end
        record_next[q] = (index + 1) % 128;
        counted++;
      end
    endfunction

    virtual function void on_r_last(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                                    int unsigned cycle);
      if (resp != RESP_OKAY) axi_errors[STAT_AXI_RD]++;
    endfunction

    // Each engine writes payloads on its own ID, which ties a job to its engine.
    virtual function void on_aw(int id, bit [31:0] addr, int beats, int unsigned cycle);
      if (id < 3) return;
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job job = env.sb.all_jobs[i];
        if (op_decode(job.op) && job.out_addr == addr && job.done_count == 0) begin
          engine_of_tag[job.tag] = id - 3;
          return;
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // APB accesses
    // -------------------------------------------------------------------------
    virtual function void on_apb_write(bit [11:0] addr, bit [31:0] data, bit err,
                                       int unsigned cycle);
      apb_event_t entry;
      if (err) return;
      if (addr >= QREG_BASE && addr < QREG_BASE + QREG_STRIDE * NUM_QUEUES &&
          (addr - QREG_BASE) % QREG_STRIDE == Q_RING_SIZE)
        record_next[(addr - QREG_BASE) / QREG_STRIDE] = 0;
      // STAT_CLEAR and IRQ_STATUS act in the cycle after the write completes.
      if (addr == REG_STAT_CLEAR) begin
        if (data[0]) begin
          foreach (stat_events[i])
            if (stat_events[i].cycle == cycle + 1) begin
              clear_on_count++;
              cov.stat(COV_CLEAR_ON_COUNT);
            end
          cpl_clear_cycle = cycle + 1;
          while (stat_events.size() > 0 && stat_events[0].cycle < cycle + 1)
            void'(stat_events.pop_front());
        end
        if (data[1]) begin
          if (log_busy) tb_info($sformatf("BUSY clear at %0d", cycle));
          foreach (busy_sum[e]) busy_sum[e] = 0;
          busy_open = 0;
        end
        if (data[2]) foreach (axi_errors[i]) axi_errors[i] = 0;
      end
      entry.cycle = (addr == REG_IRQ_STATUS) ? cycle + 1 : cycle;
      entry.addr  = addr;
      entry.data  = data;
      writes.push_back(entry);
    endfunction

    // A statistics read returns the value held in its second enable cycle,
    // r - 1, which holds the records counted up to cycle r - 2.
    virtual function void on_apb_read(bit [11:0] addr, bit [31:0] data, int unsigned cycle);
      if (addr == REG_IRQ_STATUS) begin
        apb_event_t entry;
        entry.cycle = cycle;
        entry.addr  = addr;
        entry.data  = data;
        status_reads_seen.push_back(entry);
      end
      if (addr >= REG_STAT_CPL && addr < REG_STAT_CPL + 12'h200) begin
        int q = (addr - REG_STAT_CPL) / 32;
        int s = ((addr - REG_STAT_CPL) % 32) / 4;
        int unsigned expected = 0;
        if (q < NUM_QUEUES && s <= ST_AXI_ERR)
          foreach (stat_events[i])
            if (stat_events[i].q == q && stat_events[i].status == s &&
                stat_events[i].cycle + 2 <= cycle && stat_events[i].cycle >= cpl_clear_cycle)
              expected++;
        stat_reads++;
        if (expected > 0) cov.stat(COV_CPL_OK + s);
        if (data != expected)
          tb_error($sformatf("STAT_CPL q%0d status %0d read in cycle %0d is %0d, predicted %0d",
                             q, s, cycle, data, expected));
      end
    endfunction

    // -------------------------------------------------------------------------
    // One cycle of every group, run at the end of cycle c
    // -------------------------------------------------------------------------
    function void step_cycle(int unsigned c);
      int        arrived[4];
      bit [31:0] ack = '0;
      bit [31:0] signal = '0;
      apb_event_t updates[$];

      foreach (arrived[g]) arrived[g] = 0;
      while (completions.size() > 0 && completions[0].cycle <= c) begin
        completion_t entry = completions.pop_front();
        if (entry.cycle < c) tb_error("interrupt predictor missed a completion cycle");
        arrived[entry.group]++;
      end
      while (writes.size() > 0 && writes[0].cycle <= c) begin
        apb_event_t entry = writes.pop_front();
        if (entry.addr == REG_IRQ_STATUS) ack |= entry.data;
        else updates.push_back(entry);
      end

      for (int g = 0; g < IRQ_GROUPS; g++) begin
        int threshold = (coal_count[g] == 0) ? 1 : coal_count[g];
        if (timer_on[g] && expiry[g] == c) begin
          cov.irq(arrived[g] > 0 ? COV_TIMER_WITH_COUNT : COV_TIMER_EXPIRY, g);
          if (arrived[g] > 0) timer_with_count++;
          signal[g]    = 1;
          pending[g]   = 0;
          timer_on[g]  = 0;
          timer_signals[g]++;
        end else if (arrived[g] > 0) begin
          if (pending[g] + arrived[g] >= threshold) begin
            cov.irq(threshold == 1 ? COV_THRESHOLD_ONE : COV_THRESHOLD_MANY, g);
            signal[g]   = 1;
            pending[g]  = 0;
            timer_on[g] = 0;
            threshold_signals[g]++;
          end else begin
            if (pending[g] == 0 && coal_timer[g] != 0) begin
              timer_on[g] = 1;
              expiry[g]   = c + coal_timer[g];
            end
            pending[g] += arrived[g];
          end
        end
        if (signal[g]) signals[g]++;
        if (ack[g] && signal[g]) begin
          ack_on_signal++;
          cov.irq(COV_ACK_ON_SIGNAL, g);
        end
        if (ack[g] && arrived[g] > 0) begin
          ack_on_completion++;
          cov.irq(COV_ACK_ON_COMPLETION, g);
        end
      end
      if ($countones(signal) > 1) begin
        joint_signals++;
        cov.irq(COV_TWO_GROUPS_ONE_CYCLE, 0);
      end
      while (error_cycles.size() > 0 && error_cycles[0] <= c) begin
        if (error_cycles.pop_front() == c) signal |= IRQ_ERR_BIT;
        else tb_error("interrupt predictor missed an error cycle");
      end
      status = (status & ~(ack & (group_mask() | IRQ_ERR_BIT))) | signal;

      // Register writes take effect in the next cycle.
      foreach (updates[i]) begin
        bit [11:0] addr = updates[i].addr;
        if (addr == REG_IRQ_ENABLE) enable = updates[i].data & (group_mask() | IRQ_ERR_BIT);
        if (addr >= REG_COAL_BASE && addr < REG_COAL_BASE + 8 * IRQ_GROUPS) begin
          int g = (addr - REG_COAL_BASE) / 8;
          if (addr[2]) coal_timer[g] = updates[i].data[15:0];
          else coal_count[g] = updates[i].data[7:0];
        end
      end
    endfunction

    // A read that completes in cycle r returns the value held in cycle r.
    function void check_status_reads(int unsigned t);
      bit [31:0] mask = group_mask() | (check_error_bit ? IRQ_ERR_BIT : 32'h0);
      while (status_reads_seen.size() > 0 && status_reads_seen[0].cycle < t) begin
        apb_event_t entry = status_reads_seen.pop_front();
        status_reads++;
        if (!status_held.exists(entry.cycle)) continue;
        if ((entry.data & mask) != (status_held[entry.cycle] & mask))
          tb_error($sformatf("IRQ_STATUS read in cycle %0d is 0x%05h, predicted 0x%05h",
                             entry.cycle, entry.data & mask, status_held[entry.cycle] & mask));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Cycle loop: at the edge that ends cycle t all events of cycle t - 1 are in.
    // -------------------------------------------------------------------------
    task run();
      bit [31:0] expected_lines = '0;
      forever begin
        int unsigned t;
        bit          rst_now;
        bit [31:0]   seen;
        @(posedge env.apb_vif.clk);
        t       = env.apb_vif.cycle;
        rst_now = (env.apb_vif.rst_n === 1'b1);
        if (started) begin
          if (!rst_prev) reset_state(t - 1);
          else step_cycle(t - 1);
        end
        started = 1;

        // irq_o in cycle t is the AND held in cycle t - 1
        seen = 32'(env.apb_vif.irq) & group_mask();
        if (!rst_now) expected_lines = '0;
        if (check_lines && rst_now && seen !== (expected_lines & group_mask())) begin
          line_errors++;
          if (line_errors <= 10)
            tb_error($sformatf("cycle %0d: irq_o 0x%0h, predicted 0x%0h (IRQ_STATUS 0x%05h)", t,
                               seen, expected_lines & group_mask(), status_held[t - 1]));
        end
        if (check_lines && check_error_bit && rst_now &&
            env.apb_vif.irq_err !== expected_lines[16]) begin
          line_errors++;
          if (line_errors <= 10)
            tb_error($sformatf("cycle %0d: irq_err_o %0b, predicted %0b", t, env.apb_vif.irq_err,
                               expected_lines[16]));
        end
        for (int g = 0; g < IRQ_GROUPS; g++)
          if (rst_now && rst_prev && !expected_lines[g] && (status[g] & enable[g])) begin
            rises[g]++;
            last_rise_cycle[g] = t + 1;
          end

        // state held in cycle t
        status_held[t] = status;
        if (status_held.exists(t - 64)) status_held.delete(t - 64);
        check_status_reads(t);
        expected_lines = rst_now ? (status & enable) : '0;
        rst_prev       = rst_now;
      end
    endtask
  endclass

  // ===========================================================================
  // Outstanding limits at the AXI port
  // ===========================================================================
  class test_axi_limits extends mrn_test;
    int rep_left[16];

    // Queue roles rotate over four kinds so that every client has work. The
    // small build has four queues and gives its last one to the encoder, whose
    // codeword bursts carry most of the write load.
    function int role_of(int q);
      return (NUM_QUEUES <= 4 && q == 3) ? 0 : q % 4;
    endfunction

    function bit [15:0] ctx_of(int q);
      case (role_of(q))
        0:       return enc_ctx(q % 4);
        2:       return dec_ctx(0, 0, 1'b1, 1);
        default: return dec_ctx(0, 0, 1'b0, 1);
      endcase
    endfunction

    function mrn_tb_job job_of(int q, int n);
      mrn_tb_job job;
      case (role_of(q))
        0: case (n % 3)
          0:       job = enc_job(q, OP_ENC_DCI, $urandom_range(140, 60), 8192);
          1:       job = enc_job(q, OP_ENC_UCI, $urandom_range(350, 200), 8192);
          default: job = enc_job(q, OP_ENC_UCI, $urandom_range(1012, 400), 1024);
        endcase
        1: job = dec_job(q, OP_DEC_UCI, $urandom_range(200, 20), 8192, 99.0);
        2: begin
          job = dec_job(q, OP_DEC_UCI, 117, 1024, 99.0);
          job.comb_buf   = q;
          job.comb_first = (n == 0);
          job.comb_last  = (rep_left[q] == 1);
          rep_left[q]--;
        end
        default: job = dec_job(q, OP_DEC_DCI, $urandom_range(140, 12), 8192, 99.0);
      endcase
      return job;
    endfunction

    virtual task body();
      int rounds = (NUM_QUEUES > 4) ? 4 : 10;
      env.axi.latency   = 400;
      env.axi.b_latency = 400;
      env.axi.set_backpressure(2, 10);
      for (int q = 0; q < NUM_QUEUES; q++) begin
        env.setup_queue(q, 4, ctx_of(q));
        rep_left[q] = rounds;
      end
      for (int n = 0; n < rounds; n++)
        for (int q = 0; q < NUM_QUEUES; q++) env.queue_job(job_of(q, n));
      ring_all();
      env.wait_done(400000);

      $display("TB: reads outstanding max %0d (limit %0d), %0d cycles at the limit, mix%s",
               env.axi.rd_outstanding_max, AXI_READ_LIMIT, env.axi.rd_full_cycles,
               env.axi.peak_mix(1'b1));
      $display("TB: writes outstanding max %0d (limit %0d), %0d cycles at the limit, mix%s",
               env.axi.wr_outstanding_max, AXI_WRITE_LIMIT, env.axi.wr_full_cycles,
               env.axi.peak_mix(1'b0));
      if (env.axi.rd_outstanding_max != AXI_READ_LIMIT)
        tb_error($sformatf("reads outstanding reached %0d, never the limit of %0d",
                           env.axi.rd_outstanding_max, AXI_READ_LIMIT));
      if (env.axi.wr_outstanding_max != AXI_WRITE_LIMIT)
        tb_error($sformatf("writes outstanding reached %0d, never the limit of %0d",
                           env.axi.wr_outstanding_max, AXI_WRITE_LIMIT));
    endtask
  endclass

  // ===========================================================================
  // Base of the interrupt and statistics tests
  // ===========================================================================
  class mrn_irq_test extends mrn_test;
    mrn_irq_model model;
    mrn_tb_fanout fanout;

    task attach();
      model  = new(env);
      fanout = new();
      fanout.add(env.sb);
      fanout.add(model);
      env.apb.listener = fanout;
      env.axi.listener = fanout;
      fork
        model.run();
      join_none
      env.clocks(2);
    endtask

    task set_coal(int group, int count, int timer);
      env.apb.write(REG_COAL_BASE + 8 * group, count);
      env.apb.write(REG_COAL_BASE + 8 * group + 4, timer);
    endtask

    task ack(bit [31:0] groups);
      env.apb.write(REG_IRQ_STATUS, groups);
    endtask

    task read_status();
      bit [31:0] value;
      env.apb.read(REG_IRQ_STATUS, value);
    endtask

    // Waits until the predictor has counted the given number of records.
    task wait_counted(int unsigned target, string what, int unsigned limit = 100000);
      int unsigned waited = 0;
      while (model.counted < target && waited < limit) begin
        env.clocks(10);
        waited += 10;
      end
      if (model.counted < target)
        tb_error($sformatf("%s: %0d of %0d records after %0d cycles", what, model.counted, target,
                           limit));
    endtask

    task run_jobs(int q, int count, string what);
      int unsigned target = model.counted + count;
      repeat (count) env.queue_job(enc_job(q, OP_ENC_DCI, 40, 216));
      env.doorbell(q);
      wait_counted(target, what);
      env.clocks(20);
    endtask

    // Reset with the setup phase of an APB access in the first cycle after it.
    task reset_then_access(bit write, bit [11:0] addr, bit [31:0] data,
                           output bit [31:0] rdata);
      bit err;
      // A consume that the poller has started must end before the reset.
      env.poll_on = 0;
      env.clocks(20);
      env.apb_vif.rst_n <= 1'b0;
      env.forget_queues();
      env.clocks(8);
      env.apb_vif.rst_n <= 1'b1;
      env.apb.access(write, addr, data, rdata, err);
    endtask

    function string summary();
      string text = "";
      for (int g = 0; g < IRQ_GROUPS; g++)
        text = {text, $sformatf(" g%0d: %0d signals (%0d threshold, %0d timer), %0d rises;", g,
                                model.signals[g], model.threshold_signals[g],
                                model.timer_signals[g], model.rises[g])};
      return text;
    endfunction
  endclass

  // ===========================================================================
  // Interrupt coalescing
  // ===========================================================================
  class test_irq_coal extends mrn_irq_test;
    int group_b = (IRQ_GROUPS > 1) ? 1 : 0;

    function void expect_signals(int group, int unsigned threshold_before,
                                 int unsigned timer_before, int threshold_more, int timer_more,
                                 string what);
      if (model.threshold_signals[group] - threshold_before != threshold_more ||
          model.timer_signals[group] - timer_before != timer_more)
        tb_error($sformatf("%s: group %0d gave %0d threshold and %0d timer signals, expected %0d and %0d",
                           what, group, model.threshold_signals[group] - threshold_before,
                           model.timer_signals[group] - timer_before, threshold_more,
                           timer_more));
    endfunction

    // One record at threshold 1 leaves the group with nothing unsignalled.
    task flush_group(int group);
      set_coal(group, 1, 0);
      run_jobs(group, 1, "flush");
      ack(32'h1 << group);
    endtask

    task setup_groups();
      for (int q = 0; q < IRQ_GROUPS; q++) env.setup_queue(q, 5, enc_ctx(0, q));
      env.apb.write(REG_IRQ_ENABLE, model.group_mask());
    endtask

    // A record's count cycle and the acknowledge are stepped against each other.
    task ack_sweep();
      int unsigned hits = model.ack_on_completion;
      set_coal(0, 1, 0);
      env.axi.set_backpressure(0, 0);
      env.poll_on = 0;
      for (int delay = 0; delay < 8; delay++) begin
        int unsigned target = model.counted + 1;
        int unsigned waited = 0;
        env.axi.hold_b[0] = 1;
        env.submit(enc_job(0, OP_ENC_DCI, 40, 216));
        while (!(env.axi.b_q[0].size() > 0 && env.axi.b_q[0][0].ready_cycle < env.apb_vif.cycle)
               && waited < 20000) begin
          @(posedge env.apb_vif.clk);
          waited++;
        end
        env.axi.hold_b[0] = 0;
        env.clocks(delay / 2);
        if (delay % 2) ack(32'h1);
        else begin
          ack(32'h1);
          ack(32'h1);
        end
        wait_counted(target, "acknowledge sweep");
        env.clocks(10);
        ack(32'h1);
        env.consume(0);
      end
      env.poll_on = 1;
      env.axi.set_backpressure(2, 20);
      tb_info($sformatf("acknowledge in a completion cycle %0d times, on a signal %0d times",
                        model.ack_on_completion - hits, model.ack_on_signal));
      if (model.ack_on_completion == hits)
        tb_error("no acknowledge met a completion in the same cycle");
    endtask

    // Holds a record until it counts in the expiry cycle of group 0's timer.
    // A record of the other group makes both groups signal in one cycle, and
    // one of group 0 is signalled with the timer.
    function int unsigned sweep_hits(int late_queue);
      return (late_queue == 0) ? model.timer_with_count : model.joint_signals;
    endfunction

    task expiry_sweep(int late_queue, string what);
      int unsigned start_hits = sweep_hits(late_queue);
      set_coal(0, 4, 600);
      set_coal(group_b, 1, 0);
      env.axi.set_backpressure(0, 0);
      env.poll_on = 0;
      for (int lead = 1; lead <= 6 && sweep_hits(late_queue) == start_hits; lead++) begin
        int unsigned target;
        int unsigned expiry;
        run_jobs(0, 1, "timer start");
        expiry = model.expiry[0];
        target = model.counted + 1;
        env.axi.hold_b[0] = 1;
        env.submit(enc_job(late_queue, OP_ENC_DCI, 40, 216));
        while (env.apb_vif.cycle + lead < expiry) @(posedge env.apb_vif.clk);
        env.axi.hold_b[0] = 0;
        wait_counted(target, what);
        env.clocks(700);
        ack(model.group_mask());
        env.consume(0);
        env.consume(late_queue);
      end
      env.poll_on = 1;
      env.axi.set_backpressure(2, 20);
      if (sweep_hits(late_queue) == start_hits) tb_error($sformatf("%s never happened", what));
    endtask

    virtual task body();
      int unsigned th;
      int unsigned tm;
      bit [31:0]   value;
      attach();
      setup_groups();

      // threshold 1, explicit and as reset value 0
      th = model.threshold_signals[0];
      tm = model.timer_signals[0];
      run_jobs(0, 2, "threshold 0");
      ack(32'h1);
      set_coal(0, 1, 0);
      // The predictor is held to the example of a record at threshold 1, whose
      // line rises three cycles after the write response.
      for (int i = 0; i < 3; i++) begin
        run_jobs(0, 1, "threshold 1");
        if (model.last_rise_cycle[0] != model.last_b_cycle + 3)
          tb_error($sformatf("predictor: rise in cycle %0d for a response in cycle %0d",
                             model.last_rise_cycle[0], model.last_b_cycle));
        read_status();
        ack(32'h1);
        read_status();
      end
      expect_signals(0, th, tm, 5, 0, "threshold 1");

      // threshold 8, a burst of 8, then 7 and the timer
      set_coal(0, 8, 0);
      th = model.threshold_signals[0];
      tm = model.timer_signals[0];
      run_jobs(0, 8, "burst of 8");
      expect_signals(0, th, tm, 1, 0, "burst of 8 at threshold 8");
      ack(32'h1);
      set_coal(0, 8, 6000);
      run_jobs(0, 7, "burst of 7");
      if (model.pending[0] != 7) tb_error($sformatf("burst of 7: %0d unsignalled", model.pending[0]));
      env.clocks(6100);
      expect_signals(0, th, tm, 1, 1, "burst of 7 and the timer");
      read_status();
      ack(32'h1);

      // timer with a single completion
      set_coal(0, 4, 300);
      th = model.threshold_signals[0];
      tm = model.timer_signals[0];
      run_jobs(0, 1, "single completion");
      env.clocks(400);
      expect_signals(0, th, tm, 0, 1, "timer with one completion");
      ack(32'h1);

      // two groups interleaved, acknowledged while records arrive
      set_coal(0, 3, 0);
      set_coal(group_b, 2, 700);
      for (int i = 0; i < 12; i++) env.queue_job(enc_job(i % 2 == 0 ? 0 : group_b, OP_ENC_DCI,
                                                        40 + i, 216));
      begin
        int unsigned target = model.counted + 12;
        env.doorbell(0);
        if (group_b != 0) env.doorbell(group_b);
        while (model.counted < target) begin
          env.clocks($urandom_range(60, 5));
          ack((32'h1 << group_b) | 32'h1);
          read_status();
          if (env.apb_vif.cycle > 3_000_000) break;
        end
        wait_counted(target, "two groups");
      end
      env.clocks(800);
      ack(model.group_mask());

      // acknowledge in the cycle of a completion, two groups in one cycle
      ack_sweep();
      if (group_b != 0) expiry_sweep(group_b, "two groups signalling together");
      expiry_sweep(0, "a record in its group's expiry cycle");

      // group change by commit with completions pending
      flush_group(0);
      set_coal(0, 4, 0);
      set_coal(group_b, 1, 0);
      run_jobs(0, 2, "before the group change");
      if (model.pending[0] != 2) tb_error($sformatf("group 0 holds %0d before the commit", model.pending[0]));
      env.commit(0, enc_ctx(0, group_b));
      th = model.threshold_signals[group_b];
      run_jobs(0, 2, "after the group change");
      if (group_b != 0 && model.pending[0] != 2)
        tb_error($sformatf("group 0 holds %0d after the commit, expected 2", model.pending[0]));
      if (group_b != 0 && model.threshold_signals[group_b] - th != 2)
        tb_error("records after the commit did not signal the new group");
      // commit lands while jobs are being fetched
      repeat (4) env.queue_job(enc_job(0, OP_ENC_DCI, 40, 216));
      env.doorbell(0);
      env.clocks($urandom_range(40, 10));
      env.commit(0, enc_ctx(0, 0));
      env.wait_done(50000);
      run_jobs(group_b, 1, "other group afterwards");
      ack(model.group_mask());

      // a lowered threshold waits for the next record, a running timer keeps its value
      flush_group(0);
      set_coal(0, 8, 0);
      run_jobs(0, 5, "below the threshold");
      set_coal(0, 2, 0);
      env.clocks(50);
      if (model.pending[0] != 5) tb_error("lowering the threshold changed the count");
      run_jobs(0, 1, "at the lowered threshold");
      ack(32'h1);
      set_coal(0, 8, 400);
      run_jobs(0, 2, "timer running");
      set_coal(0, 8, 3000);
      th = model.threshold_signals[0];
      tm = model.timer_signals[0];
      env.clocks(500);
      expect_signals(0, th, tm, 0, 1, "timer rewritten while running");
      ack(32'h1);

      // the enable masks the line, not IRQ_STATUS
      env.apb.write(REG_IRQ_ENABLE, 32'h0);
      set_coal(0, 1, 0);
      run_jobs(0, 1, "masked");
      read_status();
      env.apb.write(REG_IRQ_ENABLE, model.group_mask());
      env.clocks(5);
      ack(32'h1);

      // error interrupt of a refused doorbell, offered in the cycle after the write
      env.apb.write(REG_IRQ_ENABLE, model.group_mask() | IRQ_ERR_BIT);
      env.poll_on = 0;
      env.clocks(100);
      begin
        bit err;
        env.apb.write_err(QREG_BASE + Q_SQ_PROD, (env.sq_prod[0] + env.ring_size(0) + 1) % 128, err);
        model.error_at(env.apb.last_cycle + 1);
        if (err) tb_error("refused doorbell asserted PSLVERR");
      end
      env.clocks(3);
      read_status();
      ack(IRQ_ERR_BIT);
      read_status();
      env.clear_log();
      env.apb.qwrite(0, Q_CMD, CMD_CLR_DBREF);
      env.apb.write(REG_IRQ_ENABLE, model.group_mask());
      env.poll_on = 1;

      // reset in mid-count, then a read in the first cycle after it
      set_coal(0, 8, 0);
      run_jobs(0, 3, "before reset");
      repeat (6) env.queue_job(enc_job(0, OP_ENC_UCI, 300, 4000));
      env.doorbell(0);
      env.clocks(300);
      reset_then_access(1'b0, REG_IRQ_STATUS, 0, value);
      if (value != 0) tb_error($sformatf("IRQ_STATUS 0x%05h in the first cycle after reset", value));
      env.apb.write(REG_COMB_BASE, COMB_REGION);
      setup_groups();
      env.poll_on = 1;
      set_coal(0, 2, 500);
      run_jobs(0, 3, "after reset");
      env.clocks(600);
      ack(model.group_mask());

      tb_info($sformatf("predicted:%s %0d IRQ_STATUS reads checked", summary(),
                        model.status_reads));
    endtask
  endclass

  // ===========================================================================
  // Statistics counters
  // ===========================================================================
  class test_stat_counters extends mrn_irq_test;
    int unsigned ecc_single;
    int unsigned ecc_double;
    bit          traffic_done;

    task setup_queues();
      env.setup_queue(0, 5, enc_ctx(0, 0));
      env.setup_queue(1, 5, dec_ctx(0, 0, 1'b0, 1, 0));
      env.setup_queue(2, 5, dec_ctx(0, 0, 1'b0, 1, 0));
      env.setup_queue(3, 5, enc_ctx(0, 0));
    endtask

    // Statistics reads take exactly two wait states.
    task read_stat(bit [11:0] addr, output bit [31:0] value);
      env.apb.read(addr, value);
      if (env.apb.last_wait_states != 2)
        tb_error($sformatf("read of 0x%03h took %0d wait states", addr, env.apb.last_wait_states));
    endtask

    // Every counter once the block is idle. STAT_CPL is checked by the predictor
    // on each read, the other counters here.
    task check_all(string what);
      bit [31:0] value;
      bit [31:0] high;
      env.clocks(50);
      for (int q = 0; q < NUM_QUEUES + ((NUM_QUEUES < 16) ? 1 : 0); q++)
        for (int s = 0; s < 6; s++) read_stat(REG_STAT_CPL + 32 * q + 4 * s, value);
      foreach (model.axi_errors[i]) begin
        read_stat(REG_STAT_AXI + 4 * i, value);
        if (model.axi_errors[i] > 0) model.cov.stat(COV_AXI_RD + i);
        if (value != model.axi_errors[i])
          tb_error($sformatf("%s: AXI error counter at 0x%03h is %0d, expected %0d", what,
                             REG_STAT_AXI + 4 * i, value, model.axi_errors[i]));
      end
      // Cycles of jobs without a known engine may fall to either engine.
      begin
        longint unsigned total = 0;
        for (int e = 0; e < 2; e++) begin
          longint unsigned expected = (e < NUM_ENGINES) ? model.busy_sum[e] : 0;
          longint unsigned open = (e < NUM_ENGINES) ? model.busy_open : 0;
          longint unsigned seen;
          read_stat(REG_STAT_BUSY + 8 * e, value);
          read_stat(REG_STAT_BUSY + 8 * e + 4, high);
          seen = {high[15:0], value};
          if (model.log_busy)
            tb_info($sformatf("BUSY read engine %0d %0d at %0d, records give %0d", e, seen,
                              env.apb_vif.cycle, expected));
          total += seen;
          if (expected > 0) model.cov.stat(COV_BUSY);
          if (seen < expected[47:0] || seen > expected[47:0] + open || high[31:16] != 0)
            tb_error($sformatf("%s: engine %0d busy %0d (high word 0x%08h), records give %0d and %0d of no known engine",
                               what, e, seen, high, expected, open));
        end
        if (total != longint'(model.busy_sum[0]) + model.busy_sum[1] + model.busy_open)
          tb_error($sformatf("%s: busy counters add up to %0d, records give %0d", what, total,
                             longint'(model.busy_sum[0]) + model.busy_sum[1] + model.busy_open));
      end
      env.apb.read(REG_ECC_COUNT, value);
      if (ecc_single > 0) model.cov.stat(COV_ECC_SINGLE);
      if (ecc_double > 0) model.cov.stat(COV_ECC_DOUBLE);
      if (value[15:0] != ecc_single || value[31:16] != ecc_double)
        tb_error($sformatf("%s: ECC_COUNT corrected %0d uncorrectable %0d, expected %0d and %0d",
                           what, value[15:0], value[31:16], ecc_single, ecc_double));
      tb_info($sformatf("%s: %0d records counted, %0d STAT_CPL reads checked", what,
                        model.counted, model.stat_reads));
    endtask

    function mrn_tb_job mix_job(int kind);
      mrn_tb_job job;
      case (kind)
        0: job = enc_job(0, OP_ENC_DCI, $urandom_range(140, 12), 432);
        1: job = dec_job(1, OP_DEC_UCI, $urandom_range(120, 20), $urandom_range(600, 200));
        2: job = dec_job(2, OP_DEC_DCI, $urandom_range(140, 12), 432, 3.0);
        3: job = dec_job(1, OP_DEC_UCI, 100, 200, -3.0);
        4: begin
          job = enc_job(0, OP_ENC_DCI, 40, 216);
          job.op = 5;
        end
        5: begin
          job = enc_job(3, OP_ENC_BCH, 32, 864);
          job.misalign_out = 1;
        end
        6: job = dec_job(1, OP_DEC_UCI, 60, 300);
        7: job = dec_job(2, OP_DEC_DCI, 60, 300);
        8: job = enc_job(3, OP_ENC_DCI, 40, 216);
        default: job = enc_job(0, OP_ENC_DCI, 40, 216);
      endcase
      return job;
    endfunction

    // Kinds 6 to 9 fail on an LLR read, a payload write, an encoder read and a
    // codeword write.
    task submit_mix(int kind);
      mrn_tb_job job = mix_job(kind);
      env.queue_job(job);
      case (kind)
        6: env.axi.add_err_range(job.in_addr, job.in_addr + 3, RESP_SLVERR, 1'b1, 1'b0);
        7: env.axi.add_err_range(job.out_addr, job.out_addr, RESP_DECERR, 1'b0, 1'b1);
        8: env.axi.add_err_range(job.in_addr, job.in_addr, RESP_DECERR, 1'b1, 1'b0);
        9: env.axi.add_err_range(job.out_addr + 16, job.out_addr + 16, RESP_SLVERR, 1'b0, 1'b1);
        default: ;
      endcase
      if (kind >= 6) job.exp_axi_err = 1;
      env.doorbell(job.q);
    endtask

    // Clears between exact reads, and a run of back-to-back clears that meets
    // record counts in the same cycle.
    task clearer();
      while (!traffic_done) begin
        bit [31:0] value;
        env.clocks($urandom_range(300, 50));
        env.apb.write(REG_STAT_CLEAR, 32'h1);
        repeat (3) env.apb.read(REG_STAT_CPL + 32 * $urandom_range(3, 0) + 4 * $urandom_range(4, 0),
                                value);
        repeat (12) env.apb.write(REG_STAT_CLEAR, 32'h1);
        env.apb.read(REG_STAT_CPL + 32 * $urandom_range(3, 0), value);
      end
    endtask

    // A record's count cycle is stepped against STAT_CLEAR writes.
    task clear_sweep();
      int unsigned hits = model.clear_on_count;
      bit [31:0]   value;
      env.axi.set_backpressure(0, 0);
      env.poll_on = 0;
      for (int delay = 0; delay < 8 && model.clear_on_count == hits; delay++) begin
        int unsigned target = model.counted + 1;
        int unsigned waited = 0;
        env.axi.hold_b[0] = 1;
        env.submit(mix_job(0));
        while (!(env.axi.b_q[0].size() > 0 && env.axi.b_q[0][0].ready_cycle < env.apb_vif.cycle)
               && waited < 20000) begin
          @(posedge env.apb_vif.clk);
          waited++;
        end
        env.axi.hold_b[0] = 0;
        env.clocks(delay / 2);
        repeat (2 + delay % 2) env.apb.write(REG_STAT_CLEAR, 32'h1);
        wait_counted(target, "clear sweep");
        env.clocks(10);
        read_stat(REG_STAT_CPL, value);
        env.consume(0);
      end
      env.poll_on = 1;
      env.axi.set_backpressure(2, 20);
      tb_info($sformatf("STAT_CLEAR in a record's count cycle %0d times", model.clear_on_count));
      if (model.clear_on_count == hits) tb_error("no STAT_CLEAR met a record count in one cycle");
    endtask

    task random_mix(int count);
      traffic_done = 0;
      fork
        clearer();
      join_none
      // The clears stop before the last third, whose records stay in the counters.
      for (int n = 0; n < count; n++) begin
        submit_mix(n < 10 ? n : $urandom_range(9, 0));
        env.clocks($urandom_range(150, 0));
        if (n == 2 * count / 3) traffic_done = 1;
      end
      env.wait_done(200000);
    endtask

    task wait_llr_read(mrn_tb_job job);
      bit seen;
      env.wait_ar(1, job.in_addr & ~32'hF, job.in_addr + job.e_len, 20000, seen);
      if (!seen) tb_error($sformatf("%s: no LLR read", job.name()));
    endtask

    // Engine 0's busy count against its records after each step
    task log_busy_step(string what);
      bit [31:0] low;
      bit [31:0] high;
      read_stat(REG_STAT_BUSY, low);
      read_stat(REG_STAT_BUSY + 4, high);
      tb_info($sformatf("BUSY %s: engine 0 reads %0d at %0d, records give %0d", what,
                        {high[15:0], low}, env.apb_vif.cycle, model.busy_sum[0] + model.busy_open));
    endtask

    task payloadless();
      int        rest = (1 << NUM_ENGINES) - 2;
      mrn_tb_job jobs[$];
      mrn_tb_job job;
      bit [31:0] value;
      int unsigned start = env.apb_vif.cycle;
      int          without = 0;
      longint unsigned cycles = 0;
      env.apb.write(REG_ENG_CTRL, rest);
      env.clocks(3000);
      model.busy_engine = 0;

      // skipped after dispatch: an LLR read error and the limits of A
      submit_mix(6);
      job = dec_job(1, OP_DEC_UCI, 8, 300);
      env.submit(job);
      env.wait_done(50000);
      log_busy_step("skipped");

      // recalled while waiting behind a decode, back when the engine is online
      jobs.delete();
      jobs.push_back(dec_job(1, OP_DEC_UCI, 300, 1024, 3.0));
      jobs.push_back(dec_job(1, OP_DEC_UCI, 40, 256, 3.0));
      foreach (jobs[i]) env.submit(jobs[i]);
      wait_llr_read(jobs[1]);
      env.clocks(200);
      env.apb.write(REG_ENG_CTRL, (1 << NUM_ENGINES) - 1);
      env.clocks(4000);
      env.apb.write(REG_ENG_CTRL, rest);
      env.wait_done(50000);
      log_busy_step("recalled");

      // aborted after dispatch, queue 2 paused by the abort and resumed
      jobs.delete();
      for (int n = 0; n < 4; n++) begin
        job = dec_job(2, OP_DEC_DCI, 140, 1024, 3.0);
        jobs.push_back(job);
        env.queue_job(job);
      end
      env.doorbell(2);
      wait_llr_read(jobs[1]);
      env.clocks(50);
      env.apb.qwrite(2, Q_CMD, CMD_ABORT);
      env.apb.read(REG_ENG_STATUS, value);
      tb_info($sformatf("BUSY abort at %0d, ENG_STATUS 0x%03h", env.apb_vif.cycle, value));
      foreach (jobs[i]) begin
        if (jobs[i].done_count != 0) continue;
        if (jobs[i].fetched) jobs[i].abort_ok = 1;
        else jobs[i].must_abort = 1;
      end
      env.wait_done(50000);
      log_busy_step("aborted, records written");
      for (int poll = 0; poll < 8; poll++) begin
        env.apb.qread(2, Q_STATUS, value);
        if (value[0] && !value[2]) break;
        env.clocks(4);
      end
      env.apb.qwrite(2, Q_CMD, CMD_RESUME);
      env.clocks(3000);
      log_busy_step("aborted, engine idle");
      model.busy_engine = -1;
      env.apb.write(REG_ENG_CTRL, 0);
      foreach (env.sb.all_jobs[i]) begin
        mrn_tb_job done = env.sb.all_jobs[i];
        if (done.done_count == 0 || done.done_cycle < start || !op_decode(done.op)) continue;
        if (env.sb.engine_of(done) >= 0) continue;
        without++;
        cycles += done.cycles_seen;
      end
      tb_info($sformatf("%0d decodes reported without a payload, %0d cycles in their records",
                        without, cycles));
    endtask

    virtual task body();
      bit [31:0] value;
      mrn_tb_job job;
      attach();
      model.check_lines     = 0;
      model.check_error_bit = 0;
      model.log_busy        = 1;
      setup_queues();
      env.apb.write(REG_ECC_COUNT, 0);

      // every status but ABORTED, AXI errors on each path, clears under traffic
      env.axi.rd_err_count[0] = 1;
      env.axi.rd_err_resp[0]  = RESP_SLVERR;
      random_mix(40);
      check_all("random mix");
      clear_sweep();
      check_all("clear sweep");

      // single and double context errors
      env.apb.write(REG_ECC_INJECT, 32'h20);
      env.commit(0, enc_ctx(0, 0));
      repeat (2) env.submit(mix_job(0));
      env.wait_done(50000);
      ecc_single += 2;
      env.commit(0, enc_ctx(0, 0));
      env.apb.write(REG_ECC_INJECT, 32'h3);
      env.commit(3, enc_ctx(0, 0));
      job = enc_job(3, OP_ENC_DCI, 40, 216);
      job.exp_bad_rule = 3;
      env.submit(job);
      env.wait_done(50000);
      ecc_double += 1;
      env.commit(3, enc_ctx(0, 0));
      env.apb.qwrite(3, Q_CMD, CMD_RESUME);
      env.submit(mix_job(5));
      env.wait_done(50000);
      check_all("context errors");

      // ABORTED records from jobs held behind a pause
      env.apb.qwrite(3, Q_CMD, CMD_PAUSE);
      env.clocks(100);
      repeat (3) begin
        job = enc_job(3, OP_ENC_DCI, 40, 216);
        job.must_abort = 1;
        env.queue_job(job);
      end
      env.doorbell(3);
      env.clocks(200);
      env.apb.qwrite(3, Q_CMD, CMD_ABORT);
      env.wait_done(50000);
      env.apb.qwrite(3, Q_CMD, CMD_RESUME);
      check_all("abort");

      // a failed record write, then a new ring base and resume
      begin
        bit [31:0] new_base = CQ_REGION + RING_STRIDE * 0 + 32'h8000;
        env.poll_on = 0;
        env.axi.wr_err_count[0] = 1;
        env.axi.wr_err_resp[0]  = RESP_SLVERR;
        repeat (2) env.submit(mix_job(0));
        env.clocks(3000);
        env.apb.qread(0, Q_STATUS, value);
        if (!value[3]) tb_error("CPL_STOPPED not set after a failed record write");
        env.apb.qwrite(0, Q_CQ_BASE, new_base);
        env.sb.cq_base[0] = new_base;
        env.axi.allow_write(new_base, 16 * 32);
        env.axi.fill(new_base, 16 * 32, 8'h00);
        env.apb.qwrite(0, Q_CMD, CMD_RESUME);
        env.poll_on = 1;
        env.wait_done(50000);
        check_all("record write error");
      end

      // engine 0 offline under decode traffic, counters cleared first
      env.apb.write(REG_STAT_CLEAR, 32'h7);
      env.apb.write(REG_ENG_CTRL, 32'h1);
      for (int n = 0; n < 6; n++) submit_mix(1 + n % 2);
      env.clocks(4000);
      env.apb.write(REG_ENG_CTRL, 32'h0);
      env.wait_done(100000);
      check_all("engine offline");

      // Decodes that an engine reports without a payload: skipped, aborted and
      // recalled. Engine 0 alone takes them, so each is tied to it.
      payloadless();
      check_all("reports without a payload");

      // reset in mid-traffic, a counter read in the first cycle after it
      for (int n = 0; n < 8; n++) submit_mix(n % 3);
      env.clocks(400);
      reset_then_access(1'b0, REG_STAT_CPL, 0, value);
      if (value != 0) tb_error($sformatf("STAT_CPL reads %0d in the first cycle after reset", value));
      ecc_single = 0;
      ecc_double = 0;
      env.apb.write(REG_COMB_BASE, COMB_REGION);
      setup_queues();
      env.poll_on = 1;
      check_all("after reset");
      random_mix(16);
      check_all("end");
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_irq_test_select(string name);
    case (name)
      "axi_limits": begin test_axi_limits t = new(); return t; end
      "irq_coal":   begin test_irq_coal   t = new(); return t; end
      "stat_counters": begin test_stat_counters t = new(); return t; end
      default: return null;
    endcase
  endfunction

endpackage
