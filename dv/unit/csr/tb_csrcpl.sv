// =============================================================================
// tb_csrcpl.sv
// Directed test of mrn_csr and mrn_cpl together
// =============================================================================

`timescale 1ns / 1ps

module tb_csrcpl;
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  // verilog_format: off
  localparam logic [11:0] R_ID         = 12'h000;
  localparam logic [11:0] R_ENG_CTRL   = 12'h004;
  localparam logic [11:0] R_ENG_STATUS = 12'h008;
  localparam logic [11:0] R_AGE_LIMIT  = 12'h00C;
  localparam logic [11:0] R_COMB_BASE  = 12'h010;
  localparam logic [11:0] R_COMB_INV   = 12'h014;
  localparam logic [11:0] R_ECC_INJECT = 12'h018;
  localparam logic [11:0] R_ECC_COUNT  = 12'h01C;
  localparam logic [11:0] R_IRQ_STATUS = 12'h020;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] R_LOG_STATUS = 12'h028;
  localparam logic [11:0] R_LOG_INFO   = 12'h02C;
  localparam logic [11:0] R_LOG_ADDR   = 12'h030;
  localparam logic [11:0] R_LOG_POP    = 12'h034;
  localparam logic [11:0] R_VERSION    = 12'h038;
  localparam logic [11:0] R_COAL       = 12'h040;
  // verilog_format: on

  // verilog_format: off
  localparam logic [11:0] Q_SQ_BASE   = 12'h00;
  localparam logic [11:0] Q_CQ_BASE   = 12'h04;
  localparam logic [11:0] Q_RING_SIZE = 12'h08;
  localparam logic [11:0] Q_SQ_PROD   = 12'h0C;
  localparam logic [11:0] Q_SQ_CONS   = 12'h10;
  localparam logic [11:0] Q_CQ_PROD   = 12'h14;
  localparam logic [11:0] Q_CQ_CONS   = 12'h18;
  localparam logic [11:0] Q_SHADOW    = 12'h1C;
  localparam logic [11:0] Q_ACTIVE    = 12'h20;
  localparam logic [11:0] Q_GEN       = 12'h24;
  localparam logic [11:0] Q_CMD       = 12'h28;
  localparam logic [11:0] Q_STATUS    = 12'h2C;
  // verilog_format: on

  function automatic logic [11:0] qreg(int q, logic [11:0] offset);
    return 12'h400 + 12'(q * 'h40) + offset;
  endfunction

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          11:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic [IRQ_GROUPS-1:0] irq;
  logic                  irq_err;

  always #5 clk = ~clk;

  mrn_qctl_if qctl ();
  mrn_cq_if cq ();
  mrn_comb_if comb ();
  mrn_err_if err_csr ();
  mrn_err_if err_sched ();
  mrn_err_if err_dma ();
  mrn_wr_if wr ();
  mrn_cpl_if cpl ();
  mrn_stat_if stat ();

  mrn_csr u_csr (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .psel_i   (psel),
    .penable_i(penable),
    .pwrite_i (pwrite),
    .paddr_i  (paddr),
    .pwdata_i (pwdata),
    .pstrb_i  (4'hF),
    .pprot_i  (3'd0),
    .prdata_o (prdata),
    .pready_o (pready),
    .pslverr_o(pslverr),
    .qctl     (qctl),
    .cq       (cq),
    .comb     (comb),
    .err      (err_csr)
  );

  mrn_cpl u_cpl (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .cpl      (cpl),
    .cq       (cq),
    .wr       (wr),
    .err_csr  (err_csr),
    .err_sched(err_sched),
    .err_dma  (err_dma),
    .stat     (stat),
    .irq_o    (irq),
    .irq_err_o(irq_err)
  );

  // ===========================================================================
  // Scheduler stand-in
  // ===========================================================================
  logic [RIDX_W-1:0] sq_cons[NUM_QUEUES];

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_sched
    always @(posedge clk) begin
      if (!rst_n || qctl.ring_clear[q]) sq_cons[q] <= '0;
    end
    assign qctl.sq_cons[q] = sq_cons[q];
  end

  initial begin
    qctl.cap_valid     = 1'b0;
    qctl.cap_queue     = '0;
    qctl.q_paused      = '0;
    qctl.q_idle        = '1;
    qctl.q_aborting    = '0;
    qctl.q_cpl_stopped = '0;
    qctl.eng_idle      = '1;
    qctl.eng_busy      = '0;
    qctl.upset         = 1'b0;
    err_sched.valid    = 1'b0;
    err_sched.entry    = '0;
    err_dma.valid      = 1'b0;
    err_dma.entry      = '0;
    cpl.valid          = 1'b0;
    cpl.job_id         = '0;
    cpl.joined         = 1'b0;
    cpl.irq_group      = '0;
    cpl.rec            = '0;
  end

  // ===========================================================================
  // Memory stand-in
  // ===========================================================================
  typedef struct {
    logic [31:0]  addr;
    logic [127:0] data;
    int           queue;
    int           index;
    int           group;
    int           status;
  } rec_t;

  typedef struct {
    rec_t        recs[$];
    int unsigned due;
    bit          fail;
  } burst_t;

  int unsigned                seed_backpressure = 1;
  bit                         fail_next_write = 1'b0;
  bit                         fail_once = 1'b0;
  bit                         hold_req = 1'b0;
  bit                         hold_rsp = 1'b0;
  rec_t                       exp_recs               [$];
  burst_t                     req_bursts             [$];
  burst_t                     wait_bursts            [$];
  burst_t                     rsp_bursts             [$];
  int unsigned                beat = 0;
  int unsigned                max_burst = 0;
  int unsigned                bursts_seen = 0;
  int unsigned                cycle = 0;
  int unsigned                errors = 0;
  int unsigned                done_count = 0;
  logic        [JOB_ID_W-1:0] done_ids               [$];
  bit                         done_errs              [$];
  bit                         exp_done_errs          [$];

  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    wr.req_ready <= rst_n && !hold_req && ($urandom % 4 != 0);
    wr.dat_ready <= rst_n && ($urandom % 3 != 0);
  end

  // Requests take their records from the expected list in order, one beat a
  // record, and are answered in order after their last beat.
  always @(posedge clk) begin
    wr.rsp_valid <= 1'b0;
    wr.rsp_err   <= 1'b0;
    if (!rst_n) begin
      req_bursts.delete();
      wait_bursts.delete();
      rsp_bursts.delete();
      beat = 0;
    end else begin
      if (wr.req_valid && wr.req_ready) begin
        burst_t burst;
        int     beats;
        beats = int'(wr.req_beats);
        burst.recs.delete();
        if (beats < 1 || beats > 16 || beats > exp_recs.size() ||
            (int'(wr.req_addr[11:4]) + beats) > 256) begin
          $error("write request at %h of %0d beats, %0d records expected", wr.req_addr, beats,
                 exp_recs.size());
          errors++;
        end else begin
          for (int k = 0; k < beats; k++) begin
            if (exp_recs[0].addr !== wr.req_addr + 32'(16 * k)) begin
              $error("write beat %0d at %h, expected record at %h", k, wr.req_addr + 32'(16 * k),
                     exp_recs[0].addr);
              errors++;
            end
            if (k > 0 && exp_recs[0].queue != burst.recs[0].queue) begin
              $error("burst mixes queues %0d and %0d", burst.recs[0].queue, exp_recs[0].queue);
              errors++;
            end
            burst.recs.push_back(exp_recs.pop_front());
          end
          burst.fail = fail_next_write || fail_once;
          fail_once  = 1'b0;
          req_bursts.push_back(burst);
          bursts_seen++;
          if (beats > max_burst) max_burst = beats;
        end
      end
      if (wr.dat_valid && wr.dat_ready) begin
        if (req_bursts.size() == 0) begin
          $error("write data %h without a request", wr.dat_data);
          errors++;
        end else begin
          if (wr.dat_data !== req_bursts[0].recs[beat].data || wr.dat_strb !== '1 ||
              wr.dat_last !== (beat + 1 == req_bursts[0].recs.size())) begin
            $error("write data %h last %0d, expected %h", wr.dat_data, wr.dat_last,
                   req_bursts[0].recs[beat].data);
            errors++;
          end
          beat++;
          if (beat == req_bursts[0].recs.size()) begin
            burst_t burst;
            burst.recs.delete();
            burst     = req_bursts.pop_front();
            burst.due = cycle + 2 + $urandom % 12;
            wait_bursts.push_back(burst);
            beat = 0;
          end
        end
      end
      if (!hold_rsp && wait_bursts.size() != 0 && cycle >= wait_bursts[0].due) begin
        wr.rsp_valid <= 1'b1;
        wr.rsp_err   <= wait_bursts[0].fail;
        rsp_bursts.push_back(wait_bursts.pop_front());
      end
    end
  end

  // ===========================================================================
  // Interrupt and statistics model
  // ===========================================================================
  // Follows the specification cycle by cycle from the responses it gave, the
  // APB writes and the events it drives, and is compared with the pending
  // bits and lines after every edge.
  logic            [NUM_ENGINES-1:0] eng_report = '0;
  logic            [    CYCLE_W-1:0] eng_cycles          [NUM_ENGINES];
  int unsigned                       m_prod              [ NUM_QUEUES];
  int unsigned                       m_count             [ IRQ_GROUPS];
  int unsigned                       m_timer             [ IRQ_GROUPS];
  bit                                m_running           [ IRQ_GROUPS];
  int unsigned                       m_threshold         [ IRQ_GROUPS];
  int unsigned                       m_timer_value       [ IRQ_GROUPS];
  logic            [ IRQ_GROUPS-1:0] m_pending;
  logic            [ IRQ_GROUPS-1:0] m_enable;
  logic            [ IRQ_GROUPS-1:0] m_irq;
  longint unsigned                   m_stat_cpl          [ NUM_QUEUES] [5];
  longint unsigned                   m_busy              [NUM_ENGINES];
  longint unsigned                   m_busy_hi           [NUM_ENGINES];
  longint unsigned                   m_axi               [          3];
  logic            [NUM_ENGINES-1:0] m_report_q;
  logic            [NUM_ENGINES-1:0] m_report_q2;
  longint unsigned                   m_cycles_q          [NUM_ENGINES];
  longint unsigned                   m_cycles_q2         [NUM_ENGINES];
  bit                                m_busy_clear_q;
  logic            [           31:0] m_snapshot;
  int unsigned                       m_signals = 0;
  int unsigned                       m_ack_meets = 0;
  bit                                m_read_wait;
  logic            [ IRQ_GROUPS-1:0] m_ack_q;
  logic            [            2:0] m_clear_q;
  int unsigned                       m_timer_signals = 0;

  initial for (int e = 0; e < NUM_ENGINES; e++) eng_cycles[e] = '0;

  assign stat.eng_report = eng_report;
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign stat.eng_cycles[e] = eng_cycles[e];
  end

  function automatic longint unsigned sat(longint unsigned value, int bits);
    longint unsigned limit;
    limit = (64'd1 << bits) - 1;
    return (value > limit) ? limit : value;
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int word;
    if (addr[11:10] == 2'b10) begin
      if (addr[9:5] < NUM_QUEUES && addr[4:2] < 5) return 32'(m_stat_cpl[addr[9:5]][addr[4:2]]);
      return 32'h0;
    end
    word = int'(addr[9:2]);
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (word == 2 * e) return m_busy[e][31:0];
      if (word == 2 * e + 1) return 32'(m_busy_hi[e]);
    end
    if (word >= 'h10 && word <= 'h12) return 32'(m_axi[word-'h10]);
    return 32'h0;
  endfunction

  task automatic model_reset();
    for (int q = 0; q < NUM_QUEUES; q++) begin
      m_prod[q] = 0;
      for (int st = 0; st < 5; st++) m_stat_cpl[q][st] = 0;
    end
    for (int g = 0; g < IRQ_GROUPS; g++) begin
      m_count[g]       = 0;
      m_timer[g]       = 0;
      m_running[g]     = 1'b0;
      m_threshold[g]   = 0;
      m_timer_value[g] = 0;
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      m_busy[e]     = 0;
      m_busy_hi[e]  = 0;
      m_cycles_q[e]  = 0;
      m_cycles_q2[e] = 0;
    end
    m_report_q     = '0;
    m_report_q2    = '0;
    m_busy_clear_q = 1'b0;
    m_read_wait    = 1'b0;
    m_ack_q        = '0;
    m_clear_q      = '0;
    for (int c = 0; c < 3; c++) m_axi[c] = 0;
    m_pending = '0;
    m_enable  = '0;
    m_irq     = '0;
  endtask

  always @(posedge clk) begin
    bit                    apb_write;
    bit                    apb_read_sample;
    logic [IRQ_GROUPS-1:0] ack;
    int                    added           [IRQ_GROUPS];
    int                    status_add      [         5];
    int                    add_queue;
    logic [IRQ_GROUPS-1:0] signal;
    logic [           2:0] clear;
    if (!rst_n) begin
      model_reset();
      exp_done_errs.delete();
    end else begin
      apb_write       = psel && penable && pready && pwrite;
      apb_read_sample = psel && penable && !pready && !pwrite && m_read_wait;
      m_read_wait     = psel && penable && !pready && !pwrite && !m_read_wait;

      // acknowledges and clears act one cycle after their write
      ack             = m_ack_q;
      clear           = m_clear_q;
      m_ack_q         = (apb_write && paddr == R_IRQ_STATUS) ? pwdata[IRQ_GROUPS-1:0] : '0;
      m_clear_q       = (apb_write && paddr == 12'hC80) ? pwdata[2:0] : 3'b000;

      // statistics read sample and high word snapshot
      if (apb_read_sample) begin
        m_snapshot = model_read(paddr);
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (paddr == 12'hC00 + 12'(8 * e)) m_busy_hi[e] = m_busy[e] >> 32;
        end
      end

      // completed records
      for (int g = 0; g < IRQ_GROUPS; g++) added[g] = 0;
      for (int st = 0; st < 5; st++) status_add[st] = 0;
      add_queue = -1;
      // Every record of a burst that failed, or that does not start at
      // CQ_PROD, comes back with its done flag set.
      if (wr.rsp_valid && rsp_bursts.size() != 0) begin
        burst_t burst;
        bit     burst_ok;
        burst.recs.delete();
        burst    = rsp_bursts.pop_front();
        burst_ok = !wr.rsp_err && burst.recs[0].index == int'(m_prod[burst.recs[0].queue]);
        foreach (burst.recs[k]) exp_done_errs.push_back(!burst_ok);
        if (burst_ok) begin
          m_prod[burst.recs[0].queue] = (m_prod[burst.recs[0].queue] + burst.recs.size()) % 128;
          add_queue = burst.recs[0].queue;
          foreach (burst.recs[k]) begin
            added[burst.recs[k].group]++;
            status_add[burst.recs[k].status]++;
          end
        end
      end

      // coalescing
      for (int g = 0; g < IRQ_GROUPS; g++) begin
        int threshold;
        threshold = (m_threshold[g] == 0) ? 1 : int'(m_threshold[g]);
        signal[g] = 1'b0;
        if (added[g] != 0 && m_count[g] + added[g] >= threshold) signal[g] = 1'b1;
        if (m_running[g] && m_timer[g] == 1) begin
          signal[g] = 1'b1;
          m_timer_signals++;
        end
        if (signal[g]) begin
          m_count[g]   = 0;
          m_running[g] = 1'b0;
          m_signals++;
        end else begin
          if (m_running[g]) m_timer[g]--;
          if (added[g] != 0 && m_count[g] == 0 && m_timer_value[g] != 0) begin
            m_running[g] = 1'b1;
            m_timer[g]   = m_timer_value[g];
          end
          m_count[g] += added[g];
        end
      end

      // pending bits and lines
      m_irq = m_pending & m_enable;
      for (int g = 0; g < IRQ_GROUPS; g++) begin
        if (signal[g] && ack[g]) m_ack_meets++;
        if (signal[g]) m_pending[g] = 1'b1;
        else if (ack[g]) m_pending[g] = 1'b0;
      end

      // statistics
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int st = 0; st < 5; st++) begin
          if (clear[0]) m_stat_cpl[q][st] = 0;
          if (q == add_queue) m_stat_cpl[q][st] = sat(m_stat_cpl[q][st] + status_add[st], 32);
        end
      end
      // A read shows a report three cycles later and a clear three cycles
      // after its write, and a clear drops the report of the cycle before it.
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (m_report_q2[e]) m_busy[e] = sat(m_busy[e] + m_cycles_q2[e], 48);
        if (m_busy_clear_q) m_busy[e] = 0;
        m_cycles_q2[e] = m_cycles_q[e];
        m_cycles_q[e]  = eng_cycles[e];
      end
      m_report_q2    = m_report_q;
      m_report_q     = eng_report;
      m_busy_clear_q = clear[1];
      for (int c = 0; c < 3; c++) begin
        if (clear[2]) m_axi[c] = 0;
        if (err_dma.valid && err_dma.entry.code == err_code_e'(ERR_AXI_READ + c)) begin
          m_axi[c] = sat(m_axi[c] + 1, 32);
        end
      end

      // register writes for later cycles, an accepted RING_SIZE write clears CQ_PROD
      if (apb_write && paddr[11:10] == 2'b01 && paddr[5:0] == Q_RING_SIZE[5:0] && !pslverr &&
          int'(paddr[9:6]) < NUM_QUEUES) begin
        m_prod[paddr[9:6]] = 0;
      end
      if (apb_write && paddr == R_IRQ_ENABLE) m_enable = pwdata[IRQ_GROUPS-1:0];
      for (int g = 0; g < IRQ_GROUPS; g++) begin
        if (apb_write && paddr == R_COAL + 12'(8 * g)) m_threshold[g] = pwdata[7:0];
        if (apb_write && paddr == R_COAL + 12'(8 * g + 4)) m_timer_value[g] = pwdata[15:0];
      end
    end
  end

  always @(posedge clk) begin
    #2;
    if (rst_n) begin
      if (cq.irq_pending !== m_pending) begin
        $error("cycle %0d: IRQ_STATUS groups %b, model %b", cycle, cq.irq_pending, m_pending);
        errors++;
      end
      if (irq !== m_irq) begin
        $error("cycle %0d: irq_o %b, model %b", cycle, irq, m_irq);
        errors++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && cpl.done) begin
      done_count++;
      done_ids.push_back(cpl.done_job_id);
      done_errs.push_back(cpl.done_err);
      if (exp_done_errs.size() == 0) begin
        $error("cycle %0d: done pulse without an answered record", cycle);
        errors++;
      end else begin
        bit expected;
        expected = exp_done_errs.pop_front();
        if (cpl.done_err !== expected) begin
          $error("cycle %0d: done error flag %b for job %0d, expected %b", cycle, cpl.done_err,
                 cpl.done_job_id, expected);
          errors++;
        end
      end
    end
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================
  logic        [31:0] rd;
  bit                 err_flag;
  int unsigned        wait_states;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable     = 1'b1;
    wait_states = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      wait_states++;
    end
    rd       = prdata;
    err_flag = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr_reg(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data);
  endtask

  task automatic check_write(input string what, input logic [11:0] addr, input logic [31:0] data,
                             input bit exp_err);
    apb(1'b1, addr, data);
    if (err_flag !== exp_err) begin
      $error("%s: PSLVERR %0d, expected %0d", what, err_flag, exp_err);
      errors++;
    end
  endtask

  // statistics read against the model's value in the access's sample cycle
  task automatic check_stat(input string what, input logic [11:0] addr);
    apb(1'b0, addr, '0);
    if (rd !== m_snapshot || err_flag || wait_states != 2) begin
      $error("%s: read %h from %h, model %h, %0d wait states", what, rd, addr, m_snapshot,
             wait_states);
      errors++;
    end
  endtask

  task automatic check_read(input string what, input logic [11:0] addr, input logic [31:0] exp);
    apb(1'b0, addr, '0);
    if (rd !== exp || err_flag || wait_states != 0) begin
      $error("%s: read %h from %h, expected %h, %0d wait states", what, rd, addr, exp,
             wait_states);
      errors++;
    end
  endtask

  // SQ_CONS moves between the setup and the access phase of its read, which
  // must return the value of the access cycle.
  task automatic check_read_moving(input int q);
    logic [RIDX_W-1:0] expected;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = qreg(q, Q_SQ_CONS);
    pwdata  = '0;
    @(negedge clk);
    penable = 1'b1;
    force_fetch(q);
    expected = sq_cons[q];
    #1;
    if (pready !== 1'b1 || prdata !== 32'(expected)) begin
      $error("SQ_CONS moved in the setup cycle: read %h, PREADY %b, expected %h", prdata, pready,
             expected);
      errors++;
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // reset released with the setup phase of a read in the same cycle
  task automatic reset_then_read(input string what, input logic [11:0] addr,
                                 input logic [31:0] exp);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pwdata  = '0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1 || prdata !== exp) begin
      $error("%s: read %h, PREADY %b, expected %h", what, prdata, pready, exp);
      errors++;
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // reset values of the readable registers outside the statistics
  function automatic logic [31:0] reset_value(logic [11:0] addr);
    case (addr)
      R_ID: begin
        return {TRIPLE_STATE, SCRUB_CONTEXT, 6'(JOB_ENTRIES), 8'(PE_PER_PATH), 4'(MAX_L),
                4'(NUM_ENGINES), 8'(NUM_QUEUES)};
      end
      R_AGE_LIMIT: return 32'd2048;
      R_VERSION:   return 32'h0000_0102;
      default:     return 32'h0;
    endcase
  endfunction

  // A read whose setup phase falls in the last reset cycle completes after
  // reset with the expected wait states: none outside the statistics, where
  // the register's reset value is read, and two for a statistics read, which
  // returns the cleared counter.
  task automatic read_across_reset(input string what, input logic [11:0] addr,
                                   input logic [31:0] expected, input int unsigned exp_waits);
    int unsigned waits;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    pwdata  = '0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    waits   = 0;
    #1;
    while (pready !== 1'b1 && waits < 8) begin
      @(negedge clk);
      waits++;
      #1;
    end
    if (pready !== 1'b1 || waits != exp_waits || prdata !== expected) begin
      $error("%s: read %h, PREADY %b after %0d wait states, expected %h after %0d", what, prdata,
             pready, waits, expected, exp_waits);
      errors++;
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // STATUS of queue q for each scheduler report alone and in pairs. Report
  // bits are 0 paused, 1 aborting, 2 completion stream stopped, 3 not idle.
  task automatic check_status_reports(input int q, input bit stop_command,
                                      input logic [7:0] in_flight);
    for (int report = 0; report < 16; report++) begin
      logic [31:0] expected;
      bit          fetch_stopped;
      if ($countones(report) > 2) continue;

      // The scheduler never reports a queue paused while it is aborting, and
      // PAUSED must read 0 then, so that pair is left out.
      if (report[1:0] == 2'b11) continue;

      @(negedge clk);
      qctl.q_paused[q]      = report[0];
      qctl.q_aborting[q]    = report[1];
      qctl.q_cpl_stopped[q] = report[2];
      qctl.q_idle[q]        = !report[3];

      fetch_stopped = stop_command || report[0] || report[1] || report[2];
      expected      = {16'h0, in_flight, 4'h0, report[2], report[1], fetch_stopped, report[0]};
      check_read($sformatf("STATUS with report %b, stop command %0d", 4'(report), stop_command),
                 qreg(q, Q_STATUS), expected);
    end

    @(negedge clk);
    qctl.q_paused[q]      = 1'b0;
    qctl.q_aborting[q]    = 1'b0;
    qctl.q_cpl_stopped[q] = 1'b0;
    qctl.q_idle[q]        = 1'b1;
  endtask

  // ===========================================================================
  // Completion driver
  // ===========================================================================
  int unsigned exp_prod[NUM_QUEUES];

  task automatic post(input int q, input int idx, input int group, input int job, input int tag,
                      input logic [31:0] cq_base, input int log2, input int status = ST_OK);
    cpl_rec_t rec;
    rec_t     expected;
    rec             = '0;
    rec.tag         = 16'(tag);
    rec.status      = 3'(status);
    rec.queue       = 4'(q);
    rec.ring_idx    = 7'(idx);
    rec.gen         = 16'(tag * 3);
    rec.metric      = 16'(tag + 7);
    rec.cycles      = 32'(tag * 100);
    expected.addr   = cq_base + 32'(16 * (idx % (1 << log2)));
    expected.data   = rec;
    expected.queue  = q;
    expected.index  = idx & 127;
    expected.group  = group;
    expected.status = status;
    exp_recs.push_back(expected);
    @(negedge clk);
    cpl.valid     = 1'b1;
    cpl.rec       = rec;
    cpl.job_id    = JOB_ID_W'(job);
    cpl.irq_group = GRP_W'(group);
    #1;
    while (!cpl.ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    cpl.valid = 1'b0;
    cpl.rec   = '0;
  endtask

  task automatic wait_done(input int count);
    int unsigned guard = 0;
    while (done_count < count && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    if (done_count < count) begin
      $error("only %0d of %0d completions done", done_count, count);
      errors++;
    end
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [15:0] next_ctx(int n);
    return 16'((n * 16'h9E37) ^ 16'h5A5A);
  endfunction

  task automatic fetch(input int q, input int n);
    repeat (n) begin
      @(negedge clk);
      force_fetch(q);
    end
  endtask

  task automatic force_fetch(input int q);
    sq_cons[q] = sq_cons[q] + 1'b1;
  endtask

  // A commit takes effect in the cycle after its access. The capture port
  // answers two cycles after the capture cycle.
  logic [15:0] cap_gen_seen;
  ctx_t        cap_ctx_seen;
  logic        cap_dbl_seen;

  // commit with a capture of the same queue in the access cycle (after 0)
  // or in the cycle after it (after 1)
  task automatic commit_and_capture(input int q, input int after);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = qreg(q, Q_CMD);
    pwdata  = 32'h1;
    @(negedge clk);
    penable        = 1'b1;
    qctl.cap_valid = (after == 0);
    qctl.cap_queue = QID_W'(q);
    @(posedge clk);
    #1;
    psel           = 1'b0;
    penable        = 1'b0;
    qctl.cap_valid = (after != 0);
    @(posedge clk);
    #1;
    qctl.cap_valid = 1'b0;
    if (after != 0) @(posedge clk);
    #1;
    cap_gen_seen = qctl.cap_gen;
    cap_ctx_seen = qctl.cap_ctx;
    cap_dbl_seen = qctl.cap_ecc_dbl;
  endtask

  task automatic capture(input int q);
    @(negedge clk);
    qctl.cap_valid = 1'b1;
    qctl.cap_queue = QID_W'(q);
    @(posedge clk);
    #1;
    qctl.cap_valid = 1'b0;
    @(posedge clk);
    #1;
    cap_gen_seen = qctl.cap_gen;
    cap_ctx_seen = qctl.cap_ctx;
    cap_dbl_seen = qctl.cap_ecc_dbl;
  endtask

  // ===========================================================================
  // Random ring traffic
  // ===========================================================================
  // Index rules of the interface specification, plus the refusal of the
  // step of exactly 64 that wraps a 64-entry ring onto itself.
  function automatic bit doorbell_ok(int p, int sq_prod, int cq_cons, int entries);
    int to_cons;
    int to_prod;
    to_cons = (p - cq_cons) & 127;
    to_prod = (p - sq_prod) & 127;
    if (entries == 64 && to_prod == 64 && ((sq_prod - cq_cons) & 127) == 64) return 1'b0;
    return (to_cons <= entries) && (to_prod <= entries);
  endfunction

  function automatic bit cons_ok(int c, int cq_prod, int cq_cons, int entries);
    int to_prod;
    int to_cons;
    to_prod = (cq_prod - c) & 127;
    to_cons = (c - cq_cons) & 127;
    if (entries == 64 && to_cons == 64 && cq_prod == cq_cons) return 1'b0;
    return (to_prod <= entries) && (to_cons <= entries);
  endfunction

  int last_q;
  int posted;
  int m_sq_prod;
  int m_cq_cons;
  int m_cq_prod;
  int job_tag = 16'h5000;
  int doorbells_refused = 0;
  int wraps_refused = 0;
  int cons_refused = 0;

  task automatic ring_random(input int q, input int log2, input int steps);
    int entries;
    int value;
    bit ok;
    // SQ_CONS clears in the second cycle after the RING_SIZE access
    repeat (2) @(negedge clk);
    entries   = 1 << log2;
    m_sq_prod = 0;
    m_cq_cons = 0;
    m_cq_prod = 0;
    for (int step = 0; step < steps; step++) begin
      case ($urandom % 4)
        0: begin
          value = (m_sq_prod + int'($urandom % (entries + 8)) - 3) & 127;
          if ($urandom % 8 == 0) value = ($urandom % 2 == 0) ? m_cq_cons : (m_cq_cons + 64) & 127;
          ok = doorbell_ok(value, m_sq_prod, m_cq_cons, entries);
          if (!ok) doorbells_refused++;
          if (!ok && entries == 64 && ((value - m_sq_prod) & 127) == 64) wraps_refused++;
          check_write("random doorbell", qreg(q, Q_SQ_PROD), 32'(value), 1'b0);
          if (ok) m_sq_prod = value;
          check_read("random SQ_PROD", qreg(q, Q_SQ_PROD), 32'(m_sq_prod));
          check_read("random STATUS", qreg(q, Q_STATUS),
                     32'((((int'(sq_cons[q]) - m_cq_prod) & 127) << 8) | (ok ? 0 : 'h10)));
          if (!ok) begin
            wr_reg(R_LOG_POP, 32'h0);
            wr_reg(qreg(q, Q_CMD), 32'h10);
          end
        end
        1: begin
          if (int'(sq_cons[q]) != m_sq_prod) fetch(q, 1);
        end
        2: begin
          if (int'(sq_cons[q]) != m_cq_prod) begin
            post(q, m_cq_prod, 0, 1, job_tag, 32'h4000_0000, log2);
            job_tag++;
            posted++;
            wait_done(posted);
            m_cq_prod = (m_cq_prod + 1) & 127;
          end
        end
        default: begin
          value = (m_cq_cons + int'($urandom % (entries + 8)) - 3) & 127;
          if ($urandom % 8 == 0) value = (m_cq_prod + 64) & 127;
          ok = cons_ok(value, m_cq_prod, m_cq_cons, entries);
          if (!ok) cons_refused++;
          check_write("random CQ_CONS", qreg(q, Q_CQ_CONS), 32'(value), !ok);
          if (ok) m_cq_cons = value;
          check_read("random CQ_CONS", qreg(q, Q_CQ_CONS), 32'(m_cq_cons));
        end
      endcase
    end
  endtask

  // complete and consume everything so that the ring size may change
  task automatic drain_ring(input int q, input int log2);
    while (int'(sq_cons[q]) != m_sq_prod) fetch(q, 1);
    while (m_cq_prod != m_sq_prod) begin
      post(q, m_cq_prod, 0, 1, job_tag, 32'h4000_0000, log2);
      job_tag++;
      posted++;
      wait_done(posted);
      m_cq_prod = (m_cq_prod + 1) & 127;
    end
    check_write("drain CQ_CONS", qreg(q, Q_CQ_CONS), 32'(m_cq_prod), 1'b0);
  endtask

  // ===========================================================================
  // Scrubber and upset status
  // ===========================================================================
  // verilog_format: off
  localparam logic [11:0] R_SCRUB_PERIOD = 12'h060;
  localparam logic [11:0] R_SCRUB_COUNT  = 12'h064;
  localparam logic [11:0] R_UPSET_STATUS = 12'h068;
  localparam int unsigned SCRUB_P        = 32;
  // verilog_format: on

  typedef struct {
    int unsigned cycle;
    err_entry_t  entry;
  } log_seen_t;

  int unsigned last_write_cycle;
  log_seen_t   csr_entries[$];
  int unsigned upset_seen[$];

  // Cycle numbers: an access completes in the cycle whose closing edge
  // samples PREADY, and that cycle carries the value of cycle before the edge.
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready && pwrite) last_write_cycle = cycle;
    if (rst_n && err_csr.valid) csr_entries.push_back('{cycle, err_csr.entry});
    if (rst_n && cq.upset) upset_seen.push_back(cycle);
  end

  // Returns just after the edge that opens cycle n, so that an access
  // started there completes in cycle n + 1.
  task automatic wait_to(input string what, input int unsigned n);
    @(posedge clk);
    #1;
    if (cycle > n) begin
      $error("%s: cycle %0d already passed, now %0d", what, n, cycle);
      errors++;
    end
    while (cycle < n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // k-th scrubber read after a SCRUB_PERIOD write in cycle w
  function automatic int unsigned scrub_read_cycle(int unsigned w, int unsigned period, int k);
    return w + (k + 1) * period;
  endfunction

  // first read of queue q after a write in cycle w
  function automatic int unsigned scrub_first_read(int unsigned w, int q);
    return scrub_read_cycle(w, SCRUB_P, q);
  endfunction

  // first read of queue q in cycle from or later
  function automatic int unsigned scrub_next_read(int unsigned w, int q, int unsigned from);
    int k;
    k = q;
    while (scrub_read_cycle(w, SCRUB_P, k) < from) k += NUM_QUEUES;
    return scrub_read_cycle(w, SCRUB_P, k);
  endfunction

  // SECDED word of queue q with the given flips, by commit
  task automatic store_ctx(input int q, input logic [15:0] ctx, input logic [21:0] flips);
    wr_reg(qreg(q, Q_SHADOW), 32'(ctx));
    if (flips != '0) wr_reg(R_ECC_INJECT, 32'(flips));
    wr_reg(qreg(q, Q_CMD), 32'h1);
  endtask

  task automatic start_scrub(output int unsigned w);
    wr_reg(R_SCRUB_PERIOD, 32'(SCRUB_P));
    w = last_write_cycle;
  endtask

  task automatic check_entries(input string what, input int unsigned from, input int unsigned to,
                               input int exp_count, input err_code_e exp_code,
                               input int exp_queue, input int unsigned exp_cycle = 0);
    int count;
    count = 0;
    foreach (csr_entries[i]) begin
      if (csr_entries[i].cycle < from || csr_entries[i].cycle > to) continue;
      count++;
      if (csr_entries[i].entry.code !== exp_code ||
          csr_entries[i].entry.queue !== 4'(exp_queue) ||
          (exp_code == ERR_SCRUB && (csr_entries[i].entry.info !== '0 ||
                                     csr_entries[i].entry.addr !== '0)) ||
          (exp_cycle != 0 && csr_entries[i].cycle != exp_cycle)) begin
        $error("%s: entry code %0d queue %0d info %h in cycle %0d, expected code %0d queue %0d%s",
               what, csr_entries[i].entry.code, csr_entries[i].entry.queue,
               csr_entries[i].entry.info, csr_entries[i].cycle, exp_code, exp_queue,
               (exp_cycle != 0) ? $sformatf(" in cycle %0d", exp_cycle) : "");
        errors++;
      end
    end
    if (count != exp_count) begin
      $error("%s: %0d entries from the register block in cycles %0d to %0d, expected %0d", what,
             count, from, to, exp_count);
      errors++;
    end
  endtask

  task automatic scrub_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    csr_entries.delete();
    upset_seen.delete();
  endtask

  task automatic scrub_tests();
    int unsigned w;
    int unsigned r;
    int unsigned pass;
    int          q;

    q    = 1;
    pass = NUM_QUEUES * SCRUB_P;
    scrub_reset();
    check_read("SCRUB_PERIOD reset", R_SCRUB_PERIOD, 32'h0);
    check_read("SCRUB_COUNT reset", R_SCRUB_COUNT, 32'h0);
    check_read("UPSET_STATUS reset", R_UPSET_STATUS, 32'h0);
    wr_reg(R_SCRUB_PERIOD, 32'hABCD_0000 | 32'(SCRUB_P));
    check_read("SCRUB_PERIOD", R_SCRUB_PERIOD, 32'(SCRUB_P));
    wr_reg(R_SCRUB_PERIOD, 32'h0);

    // A stopped scrubber leaves a single error for the capture to correct.
    store_ctx(q, 16'h1234, 22'h000008);
    repeat (3 * NUM_QUEUES * SCRUB_P) @(negedge clk);
    check_read("SCRUB_COUNT at period 0", R_SCRUB_COUNT, 32'h0);
    capture(q);
    if (cap_ctx_seen !== ctx_t'(16'h1234) || cap_dbl_seen !== 1'b0) begin
      $error("period 0: capture %h double %b, expected 1234 and no double", cap_ctx_seen,
             cap_dbl_seen);
      errors++;
    end
    check_read("ECC_COUNT at period 0", R_ECC_COUNT, 32'h0000_0001);
    wr_reg(R_ECC_COUNT, 32'h0);

    // Single error: written back with fresh check bits and counted. An
    // armed ECC_INJECT mask must not touch the write-back.
    wr_reg(R_ECC_INJECT, 32'h0000_0300);
    start_scrub(w);
    r = scrub_first_read(w, q);
    wait_to("single write-back", r + 3);
    check_read("SCRUB_COUNT single", R_SCRUB_COUNT, 32'h0000_0001);
    check_read("ECC_INJECT kept by the write-back", R_ECC_INJECT, 32'h0000_0300);
    check_read("ACTIVE_CTX after write-back", qreg(q, Q_ACTIVE), 32'h1234);
    capture(q);
    check_read("ECC_COUNT after write-back", R_ECC_COUNT, 32'h0);
    if (cap_ctx_seen !== ctx_t'(16'h1234)) begin
      $error("capture after write-back: %h, expected 1234", cap_ctx_seen);
      errors++;
    end
    wait_to("single error fixed once", r + 2 * pass + 3);
    check_read("SCRUB_COUNT after two more passes", R_SCRUB_COUNT, 32'h0000_0001);
    check_entries("single error", 0, cycle, 0, ERR_SCRUB, q);
    wr_reg(R_SCRUB_PERIOD, 32'h0);
    wr_reg(R_ECC_INJECT, 32'h0);
    wr_reg(R_SCRUB_COUNT, 32'h0);
    check_read("SCRUB_COUNT cleared", R_SCRUB_COUNT, 32'h0);

    // Double error: one entry, one count and the error interrupt, then held
    // back by the report flag until a commit of the word.
    store_ctx(q, 16'h5678, 22'h000003);
    csr_entries.delete();
    start_scrub(w);
    r = scrub_first_read(w, q);
    wait_to("double report", r + 2);
    check_read("IRQ_STATUS error from r + 3", R_IRQ_STATUS, 32'h1_0000);
    check_entries("double reported", 0, cycle, 1, ERR_SCRUB, q, r + 2);
    check_read("SCRUB_COUNT double", R_SCRUB_COUNT, 32'h0001_0000);
    check_read("LOG_STATUS double", R_LOG_STATUS, 32'd1);
    check_read("LOG_INFO double", R_LOG_INFO, 32'(ERR_SCRUB) | 32'(q << 4));
    check_read("LOG_ADDR double", R_LOG_ADDR, 32'h0);
    check_read("ECC_COUNT untouched by the scrubber", R_ECC_COUNT, 32'h0);
    wr_reg(R_LOG_POP, 32'h0);
    wr_reg(R_IRQ_STATUS, 32'h1_0000);
    wait_to("double held by the flag", r + 2 * pass + 3);
    check_entries("double held by the flag", 0, cycle, 1, ERR_SCRUB, q);
    check_read("SCRUB_COUNT held by the flag", R_SCRUB_COUNT, 32'h0001_0000);
    check_read("IRQ_STATUS held by the flag", R_IRQ_STATUS, 32'h0);
    capture(q);
    if (cap_dbl_seen !== 1'b1) begin
      $error("capture after the held reports: no double error, the word must be left as it is");
      errors++;
    end
    wr_reg(R_ECC_COUNT, 32'h0);

    // a commit clears the flag, and the new fault is reported again
    store_ctx(q, 16'h5679, 22'h000180);
    r = scrub_next_read(w, q, last_write_cycle + 2);
    csr_entries.delete();
    wait_to("double after a commit", r + 3);
    check_entries("double after a commit", 0, cycle, 1, ERR_SCRUB, q, r + 2);
    check_read("SCRUB_COUNT after a commit", R_SCRUB_COUNT, 32'h0002_0000);
    wr_reg(R_LOG_POP, 32'h0);
    wr_reg(R_IRQ_STATUS, 32'h1_0000);

    // A refused doorbell offered in r + 2 takes the port, and the word is
    // reported at the next read.
    store_ctx(q, 16'h567A, 22'h000300);
    r = scrub_next_read(w, q, last_write_cycle + 2);
    csr_entries.delete();
    wait_to("doorbell in the report cycle", r);
    wr_reg(qreg(0, Q_SQ_PROD), 32'd5);
    if (last_write_cycle != r + 1) begin
      $error("doorbell completed in cycle %0d, expected %0d", last_write_cycle, r + 1);
      errors++;
    end
    wait_to("doorbell pass", r + pass - 1);
    check_entries("doorbell in the report cycle", r, r + pass - 1, 1, ERR_DOORBELL, 0, r + 2);
    check_read("SCRUB_COUNT held by a doorbell", R_SCRUB_COUNT, 32'h0002_0000);
    wait_to("report after the doorbell", r + pass + 3);
    check_entries("report after the doorbell", r + pass, cycle, 1, ERR_SCRUB, q, r + pass + 2);
    check_read("SCRUB_COUNT after the doorbell", R_SCRUB_COUNT, 32'h0003_0000);
    check_read("LOG_STATUS after the doorbell", R_LOG_STATUS, 32'd2);
    check_read("LOG_INFO doorbell first", R_LOG_INFO, 32'h0005_0001);
    wr_reg(R_LOG_POP, 32'h0);
    check_read("LOG_INFO scrub second", R_LOG_INFO, 32'(ERR_SCRUB) | 32'(q << 4));
    wr_reg(R_LOG_POP, 32'h0);
    wr_reg(R_IRQ_STATUS, 32'h1_0000);
    wr_reg(qreg(0, Q_CMD), 32'h10);
    wr_reg(R_SCRUB_PERIOD, 32'h0);

    // Commits that take effect in cycle r + d of a read: d = -1 gives the
    // read the new word, 0 and 1 cancel it, 2 comes after its action.
    for (int kind = 0; kind < 2; kind++) begin
      for (int d = -1; d <= 2; d++) begin
        string       what;
        logic [15:0] old_ctx;
        logic [15:0] new_ctx;
        logic [31:0] gen_before;
        int          acted;
        what    = $sformatf("%s error, commit at r %s %0d", (kind == 0) ? "single" : "double",
                            (d < 0) ? "-" : "+", (d < 0) ? -d : d);
        old_ctx = 16'hA000 + 16'(16 * kind + d + 1);
        new_ctx = 16'hB000 + 16'(16 * kind + d + 1);
        acted   = (d == 2) ? 1 : 0;
        store_ctx(q, old_ctx, (kind == 0) ? 22'h000040 : 22'h000041);
        wr_reg(qreg(q, Q_SHADOW), 32'(new_ctx));
        apb(1'b0, qreg(q, Q_GEN), '0);
        gen_before = rd;
        wr_reg(R_SCRUB_COUNT, 32'h0);
        csr_entries.delete();
        start_scrub(w);
        r = scrub_first_read(w, q);
        wait_to(what, r + d - 2);
        wr_reg(qreg(q, Q_CMD), 32'h1);
        if (last_write_cycle != r + d - 1) begin
          $error("%s: commit completed in cycle %0d, expected %0d", what, last_write_cycle,
                 r + d - 1);
          errors++;
        end
        wait_to(what, r + 4);
        wr_reg(R_SCRUB_PERIOD, 32'h0);
        check_read({what, ": SCRUB_COUNT"}, R_SCRUB_COUNT,
                   (kind == 0) ? 32'(acted) : 32'(acted) << 16);
        check_entries(what, 0, cycle, (kind == 1) ? acted : 0, ERR_SCRUB, q);
        check_read({what, ": ACTIVE_CTX"}, qreg(q, Q_ACTIVE), 32'(new_ctx));
        check_read({what, ": GEN"}, qreg(q, Q_GEN), gen_before + 1);
        wr_reg(R_ECC_COUNT, 32'h0);
        capture(q);
        if (cap_ctx_seen !== ctx_t'(new_ctx) || cap_dbl_seen !== 1'b0 ||
            cap_gen_seen !== 16'(gen_before + 1)) begin
          $error("%s: capture %h gen %h double %b, expected %h gen %h", what, cap_ctx_seen,
                 cap_gen_seen, cap_dbl_seen, new_ctx, 16'(gen_before + 1));
          errors++;
        end
        check_read({what, ": ECC_COUNT"}, R_ECC_COUNT, 32'h0);
        if (kind == 1 && acted != 0) begin
          wr_reg(R_LOG_POP, 32'h0);
          wr_reg(R_IRQ_STATUS, 32'h1_0000);
        end
      end
    end
    check_read("LOG_STATUS after the cancel cases", R_LOG_STATUS, 32'd0);
  endtask

`ifdef MRN_UPSET_COPY
  // One copy of a voted register differs in cycle t. UPSET_STATUS reads 1
  // from t + 3, cq.upset is high in t + 2 alone, and nothing else changes.
  task automatic copy_upset(input string what, input int unsigned which);
    int unsigned t;
    upset_seen.delete();
    wait_to(what, cycle + 2);
    case (which)
      0: u_csr.u_queue.g_queue[1].u_sq_prod.g_triple.g_copy[0].u_copy.flip = 7'h04;
      1: u_csr.u_global.u_age_limit.g_triple.g_copy[2].u_copy.flip = 16'h8000;
      default: u_csr.u_upset.g_triple.g_copy[1].u_copy.flip = 1'b1;
    endcase
    @(posedge clk);
    #1;
    t = cycle;
    case (which)
      0: u_csr.u_queue.g_queue[1].u_sq_prod.g_triple.g_copy[0].u_copy.flip = '0;
      1: u_csr.u_global.u_age_limit.g_triple.g_copy[2].u_copy.flip = '0;
      default: u_csr.u_upset.g_triple.g_copy[1].u_copy.flip = '0;
    endcase
    check_read({what, ": UPSET_STATUS in t + 1"}, R_UPSET_STATUS, 32'h0);
    check_read({what, ": UPSET_STATUS in t + 3"}, R_UPSET_STATUS, 32'h1);
    if (upset_seen.size() != 1 || upset_seen[0] != t + 2) begin
      $error("%s: cq.upset in %0d cycles, first %0d, expected one in cycle %0d", what,
             upset_seen.size(), (upset_seen.size() != 0) ? upset_seen[0] : 0, t + 2);
      errors++;
    end
    wr_reg(R_UPSET_STATUS, 32'h1);
    check_read({what, ": UPSET_STATUS acknowledged"}, R_UPSET_STATUS, 32'h0);
  endtask

  task automatic copy_upset_tests();
    scrub_reset();
    check_write("RING_SIZE for the upsets", qreg(1, Q_RING_SIZE), 32'd3, 1'b0);
    repeat (2) @(negedge clk);
    check_write("doorbell for the upsets", qreg(1, Q_SQ_PROD), 32'd5, 1'b0);
    copy_upset("SQ_PROD copy", 0);
    check_read("SQ_PROD after its upset", qreg(1, Q_SQ_PROD), 32'd5);
    check_read("STATUS after the upset", qreg(1, Q_STATUS), 32'h0);
    copy_upset("AGE_LIMIT copy", 1);
    check_read("AGE_LIMIT after its upset", R_AGE_LIMIT, 32'd2048);
    copy_upset("upset flag copy", 2);
  endtask
`endif

  // qctl.upset stands for the scheduler's registered flag. An upset seen
  // there in cycle u sets UPSET_STATUS at the end of u + 1.
  task automatic upset_tests();
    int unsigned u;
    scrub_reset();
    qctl.upset = 1'b0;
    check_read("UPSET_STATUS clear", R_UPSET_STATUS, 32'h0);

    wait_to("upset", cycle + 2);
    u = cycle;
    qctl.upset = 1'b1;
    @(posedge clk);
    #1;
    qctl.upset = 1'b0;
    check_read("UPSET_STATUS read in u + 2", R_UPSET_STATUS, 32'h1);
    if (upset_seen.size() != 1 || upset_seen[0] != u + 1) begin
      $error("cq.upset in %0d cycles, first %0d, expected one in cycle %0d", upset_seen.size(),
             (upset_seen.size() != 0) ? upset_seen[0] : 0, u + 1);
      errors++;
    end
    wr_reg(R_UPSET_STATUS, 32'h0);
    check_read("UPSET_STATUS kept by a write of 0", R_UPSET_STATUS, 32'h1);
    wr_reg(R_UPSET_STATUS, 32'h1);
    check_read("UPSET_STATUS acknowledged", R_UPSET_STATUS, 32'h0);

    // an upset that sets the bit in w + 1 of an acknowledge keeps it set
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = R_UPSET_STATUS;
    pwdata  = 32'h1;
    @(negedge clk);
    penable    = 1'b1;
    qctl.upset = 1'b1;
    @(posedge clk);
    #1;
    psel       = 1'b0;
    penable    = 1'b0;
    qctl.upset = 1'b0;
    check_read("UPSET_STATUS set in w + 1 of its acknowledge", R_UPSET_STATUS, 32'h1);
    wr_reg(R_UPSET_STATUS, 32'h1);
    check_read("UPSET_STATUS acknowledged again", R_UPSET_STATUS, 32'h0);
  endtask

  // ===========================================================================
  // Injection masks of any weight
  // ===========================================================================
  // Context word code, written apart from the RTL: data bit j at the j-th
  // Hamming position from 3 that is not a power of two, check bits 0 to 4 in
  // word bits 16 to 20 and the overall parity in bit 21.
  function automatic int unsigned ham_position(int unsigned j);
    int unsigned count;
    count = 0;
    for (int unsigned p = 3; p < 32; p++) begin
      if ((p & (p - 1)) == 0) continue;
      if (count == j) return p;
      count++;
    end
    return 0;
  endfunction

  function automatic logic [21:0] ham_encode(logic [15:0] data);
    logic [21:0] word;
    word = {6'h0, data};
    for (int unsigned j = 0; j < 16; j++) begin
      for (int unsigned i = 0; i < 5; i++) begin
        if (((ham_position(j) >> i) & 1) != 0) word[16+i] ^= data[j];
      end
    end
    word[21] = ^word[20:0];
    return word;
  endfunction

  // Outcome 0 clean, 1 corrected, 2 uncorrectable. An uncorrectable word
  // keeps its data bits as stored.
  function automatic logic [15:0] ham_decode(logic [21:0] word, output int outcome);
    logic [4:0]  syndrome;
    logic [15:0] data;
    data     = word[15:0];
    syndrome = word[20:16];
    for (int unsigned j = 0; j < 16; j++) begin
      for (int unsigned i = 0; i < 5; i++) begin
        if (((ham_position(j) >> i) & 1) != 0) syndrome[i] ^= data[j];
      end
    end
    outcome = 2;
    if (!(^word)) begin
      if (syndrome == '0) outcome = 0;
      return data;
    end
    if (syndrome == '0 || $countones(syndrome) == 1) outcome = 1;
    for (int unsigned j = 0; j < 16; j++) begin
      if (32'(syndrome) == ham_position(j)) begin
        data[j] ^= 1'b1;
        outcome = 1;
      end
    end
    return data;
  endfunction

  // Commits ctx with the given flips to queue q, and checks ACTIVE_CTX, a
  // capture and ECC_COUNT against the code above.
  task automatic wide_commit(input int q, input logic [15:0] ctx, input logic [21:0] flips,
                             output logic [15:0] exp_ctx);
    int outcome;
    exp_ctx = ham_decode(ham_encode(ctx) ^ flips, outcome);
    wr_reg(R_ECC_COUNT, 32'h0);
    store_ctx(q, ctx, flips);
    check_read("ECC_INJECT cleared by the commit", R_ECC_INJECT, 32'h0);
    check_read($sformatf("ACTIVE_CTX of %h with flips %h", ctx, flips), qreg(q, Q_ACTIVE),
               32'(exp_ctx));
    capture(q);
    if (cap_ctx_seen !== ctx_t'(exp_ctx) || cap_dbl_seen !== (outcome == 2)) begin
      $error("capture of %h with flips %h: %h double %b, expected %h double %b", ctx, flips,
             cap_ctx_seen, cap_dbl_seen, exp_ctx, outcome == 2);
      errors++;
    end
    check_read($sformatf("ECC_COUNT of %h with flips %h", ctx, flips), R_ECC_COUNT,
               {16'(outcome == 2), 16'(outcome == 1)});
  endtask

  // ECC_INJECT takes any mask of bits 21:0, and a commit flips every set bit.
  task automatic wide_inject_tests();
    logic [21:0] masks[3] = '{22'h000007, 22'h3FFFFF, 22'h010101};
    logic [15:0] exp_ctx;
    int unsigned w;
    int          q;

    q = 1;
    scrub_reset();
    foreach (masks[k]) begin
      wr_reg(R_ECC_INJECT, 32'(masks[k]));
      check_read("ECC_INJECT holds any mask", R_ECC_INJECT, 32'(masks[k]));
    end

    // Three flipped data bits (0x107 for 0x100 and 0x7) give a zero syndrome
    // with odd parity, which the code takes as an error of the parity bit.
    wide_commit(q, 16'h0100, 22'h000007, exp_ctx);
    if (exp_ctx !== 16'h0107) begin
      $error("code written apart gives %h for 0x100 with flips 0x7, expected 0107", exp_ctx);
      errors++;
    end
    wide_commit(q, 16'h00A5, 22'h3FFFFF, exp_ctx);

    // The flips of 0x10101 name data bit 10, so the scrubber writes back a
    // miscorrected word, which reads and captures as clean afterwards.
    wide_commit(q, 16'h0100, 22'h010101, exp_ctx);
    start_scrub(w);
    wait_to("scrub of a miscorrected word", scrub_first_read(w, q) + 2);
    wr_reg(R_SCRUB_PERIOD, 32'h0);
    check_read("SCRUB_COUNT after a miscorrected write-back", R_SCRUB_COUNT, 32'h1);
    wr_reg(R_ECC_COUNT, 32'h0);
    check_read("ACTIVE_CTX after a miscorrected write-back", qreg(q, Q_ACTIVE), 32'(exp_ctx));
    capture(q);
    if (cap_ctx_seen !== ctx_t'(exp_ctx) || cap_dbl_seen) begin
      $error("capture after a miscorrected write-back: %h double %b, expected %h", cap_ctx_seen,
             cap_dbl_seen, exp_ctx);
      errors++;
    end
    check_read("ECC_COUNT after a miscorrected write-back", R_ECC_COUNT, 32'h0);
    check_read("GEN after wide injections", qreg(q, Q_GEN), 32'h3);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    last_q = NUM_QUEUES - 1;
    posted = 0;
    for (int q = 0; q < NUM_QUEUES; q++) exp_prod[q] = 0;

    // reset, PREADY low throughout
    psel = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (pready !== 1'b0) begin
        $error("PREADY high in reset");
        errors++;
      end
    end
    psel  = 1'b0;
    rst_n = 1'b1;

    // first access right after reset, then identification and reset values
    check_read("ID", R_ID, {
               TRIPLE_STATE, SCRUB_CONTEXT, 6'(JOB_ENTRIES), 8'(PE_PER_PATH), 4'(MAX_L),
               4'(NUM_ENGINES), 8'(NUM_QUEUES)});
    check_read("AGE_LIMIT reset", R_AGE_LIMIT, 32'd2048);
    check_read("unused", 12'h3F0, 32'h0);

    // release 1.2, read-only
    check_read("VERSION", R_VERSION, 32'h0000_0102);
    check_write("VERSION write", R_VERSION, 32'hFFFF_FFFF, 1'b0);
    check_read("VERSION after write", R_VERSION, 32'h0000_0102);

    // plain registers
    wr_reg(R_AGE_LIMIT, 32'hFFFF_1234);
    check_read("AGE_LIMIT", R_AGE_LIMIT, 32'h1234);
    wr_reg(R_COMB_BASE, 32'h8765_432F);
    check_read("COMB_BASE", R_COMB_BASE, 32'h8765_4320);
    wr_reg(R_ENG_CTRL, 32'hFFFF_FFFF);
    check_read("ENG_CTRL", R_ENG_CTRL, 32'((1 << NUM_ENGINES) - 1));
    check_read("ENG_STATUS", R_ENG_STATUS, 32'(((1 << NUM_ENGINES) - 1) << 8));
    wr_reg(R_ENG_CTRL, 32'h0);
    wr_reg(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    check_read("IRQ_ENABLE", R_IRQ_ENABLE, 32'h1_0000 | 32'((1 << IRQ_GROUPS) - 1));
    for (int g = 0; g < IRQ_GROUPS; g++) begin
      wr_reg(R_COAL + 12'(8 * g), 32'hFFFF_FF00 | 32'(g + 1));
      wr_reg(R_COAL + 12'(8 * g + 4), 32'hFFFF_0000 | 32'(g + 100));
    end
    for (int g = 0; g < IRQ_GROUPS; g++) begin
      check_read("COAL_COUNT", R_COAL + 12'(8 * g), 32'(g + 1));
      check_read("COAL_TIMER", R_COAL + 12'(8 * g + 4), 32'(g + 100));
    end
    if (NUM_QUEUES < 16) check_read("queue above NQ", qreg(NUM_QUEUES, Q_SHADOW), 32'h0);

    // statistics read takes two wait states and reads 0
    apb(1'b0, 12'h800, '0);
    if (wait_states != 2 || rd !== 32'h0) begin
      $error("statistics read: %0d wait states, data %h", wait_states, rd);
      errors++;
    end

    // rings
    for (int q = 0; q < NUM_QUEUES; q++) begin
      wr_reg(qreg(q, Q_SQ_BASE), 32'h1000_0000 + 32'(q * 'h1000) + 32'h1F);
      wr_reg(qreg(q, Q_CQ_BASE), 32'h2000_03C0 + 32'(q * 'h1000) + 32'hF);
    end
    check_read("SQ_BASE", qreg(1, Q_SQ_BASE), 32'h1000_1000);
    check_read("CQ_BASE", qreg(1, Q_CQ_BASE), 32'h2000_13C0);
    check_write("RING_SIZE", qreg(0, Q_RING_SIZE), 32'd2, 1'b0);
    check_write("RING_SIZE", qreg(last_q, Q_RING_SIZE), 32'd6, 1'b0);
    check_read("RING_SIZE", qreg(0, Q_RING_SIZE), 32'd2);

    // doorbell rule, S = 4
    check_write("doorbell 4", qreg(0, Q_SQ_PROD), 32'd4, 1'b0);
    check_read("SQ_PROD", qreg(0, Q_SQ_PROD), 32'd4);
    check_write("doorbell 5", qreg(0, Q_SQ_PROD), 32'd5, 1'b0);
    check_read("SQ_PROD kept", qreg(0, Q_SQ_PROD), 32'd4);
    check_read("DB_REFUSED", qreg(0, Q_STATUS), 32'h10);
    check_read("LOG_STATUS", R_LOG_STATUS, 32'd1);
    check_read("LOG_INFO", R_LOG_INFO, 32'h0005_0001);
    check_read("IRQ_STATUS err", R_IRQ_STATUS, 32'h1_0000);
    if (irq_err !== 1'b1) begin
      $error("error interrupt not raised");
      errors++;
    end
    wr_reg(R_LOG_POP, 32'h0);
    wr_reg(R_IRQ_STATUS, 32'h1_0000);
    check_read("LOG_STATUS after pop", R_LOG_STATUS, 32'd0);
    check_read("IRQ_STATUS cleared", R_IRQ_STATUS, 32'h0);
    wr_reg(qreg(0, Q_CMD), 32'h10);
    check_read("DB_REFUSED cleared", qreg(0, Q_STATUS), 32'h0);

    // base and size refused while jobs are outstanding
    check_write("SQ_BASE busy", qreg(0, Q_SQ_BASE), 32'h3000_0000, 1'b1);
    check_write("RING_SIZE busy", qreg(0, Q_RING_SIZE), 32'd3, 1'b1);
    check_read("SQ_BASE kept", qreg(0, Q_SQ_BASE), 32'h1000_0000);
    check_write("CQ_BASE busy", qreg(0, Q_CQ_BASE), 32'h2000_0040, 1'b0);

    // fetch and complete four jobs of queue 0, ring slots wrap at S = 4
    check_read_moving(0);
    fetch(0, 3);
    check_read("in flight", qreg(0, Q_STATUS), 32'h0400);
    check_read("SQ_CONS", qreg(0, Q_SQ_CONS), 32'd4);
    for (int i = 0; i < 4; i++) begin
      post(0, i, 1 % IRQ_GROUPS, i, 16'h100 + i, 32'h2000_0040, 2);
      posted++;
      wait_done(posted);
    end
    check_read("CQ_PROD", qreg(0, Q_CQ_PROD), 32'd4);
    check_read("IRQ_STATUS group", R_IRQ_STATUS, 32'(1 << (1 % IRQ_GROUPS)));
    if (irq !== IRQ_GROUPS'(1 << (1 % IRQ_GROUPS))) begin
      $error("group interrupt %b", irq);
      errors++;
    end
    wr_reg(R_IRQ_STATUS, 32'hFFFF_FFFF);
    check_read("IRQ_STATUS clear", R_IRQ_STATUS, 32'h0);

    // consumer rule
    check_write("CQ_CONS past CQ_PROD", qreg(0, Q_CQ_CONS), 32'd5, 1'b1);
    check_write("CQ_CONS", qreg(0, Q_CQ_CONS), 32'd3, 1'b0);
    check_write("doorbell 7", qreg(0, Q_SQ_PROD), 32'd7, 1'b0);
    check_write("doorbell 8 refused", qreg(0, Q_SQ_PROD), 32'd8, 1'b0);
    check_read("SQ_PROD 7", qreg(0, Q_SQ_PROD), 32'd7);
    wr_reg(R_LOG_POP, 32'h0);
    wr_reg(qreg(0, Q_CMD), 32'h10);

    // failed record write keeps CQ_PROD, the retry lands at the same slot
    fetch(0, 3);
    fail_next_write = 1'b1;
    post(0, 4, 0, 5, 16'h200, 32'h2000_0040, 2);
    posted++;
    wait_done(posted);
    fail_next_write = 1'b0;
    if (done_errs[$] !== 1'b1 || done_ids[$] !== JOB_ID_W'(5)) begin
      $error("failed write not reported");
      errors++;
    end
    check_read("CQ_PROD held", qreg(0, Q_CQ_PROD), 32'd4);
    wr_reg(qreg(0, Q_CQ_BASE), 32'h2800_0000);
    for (int i = 4; i < 7; i++) begin
      post(0, i, 0, i, 16'h200 + i, 32'h2800_0000, 2);
      posted++;
      wait_done(posted);
    end
    check_read("CQ_PROD after retry", qreg(0, Q_CQ_PROD), 32'd7);

    // full 64-entry ring: a jump of 64 back onto CQ_CONS is refused
    check_write("doorbell 64", qreg(last_q, Q_SQ_PROD), 32'd64, 1'b0);
    check_write("doorbell wrap", qreg(last_q, Q_SQ_PROD), 32'd0, 1'b0);
    check_read("SQ_PROD 64", qreg(last_q, Q_SQ_PROD), 32'd64);
    check_read("DB_REFUSED wrap", qreg(last_q, Q_STATUS), 32'h10);
    check_read("LOG_INFO wrap", R_LOG_INFO, {16'h0, 8'h0, 4'(last_q), 4'(ERR_DOORBELL)});
    wr_reg(R_LOG_POP, 32'h0);

    // records of two queues overlap, one at a time within each queue
    check_write("RING_SIZE 2", qreg(2, Q_RING_SIZE), 32'd3, 1'b0);

    // a doorbell of an aborting queue is refused and logged, without PSLVERR
    qctl.q_aborting[2] = 1'b1;
    check_write("doorbell aborting", qreg(2, Q_SQ_PROD), 32'd1, 1'b0);
    qctl.q_aborting[2] = 1'b0;
    check_read("SQ_PROD aborting", qreg(2, Q_SQ_PROD), 32'd0);
    check_read("DB_REFUSED aborting", qreg(2, Q_STATUS), 32'h10);
    check_read("LOG_INFO aborting", R_LOG_INFO, {16'h1, 8'h0, 4'd2, 4'(ERR_DOORBELL)});
    wr_reg(R_LOG_POP, 32'h0);
    wr_reg(qreg(2, Q_CMD), 32'h10);
    check_write("doorbell 2", qreg(2, Q_SQ_PROD), 32'd6, 1'b0);
    fetch(last_q, 6);
    fetch(2, 6);
    for (int i = 0; i < 6; i++) begin
      post(last_q, i, IRQ_GROUPS - 1, 2, 16'h300 + i, 32'h2000_03C0 + 32'(last_q * 'h1000), 6);
      post(2, i, 0, 3, 16'h380 + i, 32'h2000_23C0, 3);
      posted += 2;
      wait_done(posted);
    end
    check_read("CQ_PROD last", qreg(last_q, Q_CQ_PROD), 32'd6);
    check_read("CQ_PROD 2", qreg(2, Q_CQ_PROD), 32'd6);
    wr_reg(qreg(2, Q_CQ_CONS), 32'd6);

    // ring size change once idle clears the indexes
    wr_reg(qreg(0, Q_CQ_CONS), 32'd7);
    check_write("RING_SIZE idle", qreg(0, Q_RING_SIZE), 32'd1, 1'b0);
    check_read("SQ_PROD cleared", qreg(0, Q_SQ_PROD), 32'd0);
    check_read("CQ_PROD cleared", qreg(0, Q_CQ_PROD), 32'd0);
    check_read("CQ_CONS cleared", qreg(0, Q_CQ_CONS), 32'd0);

    // commits and captures
    for (int n = 1; n <= 3; n++) begin
      wr_reg(qreg(1, Q_SHADOW), 32'(next_ctx(n)));
      wr_reg(qreg(1, Q_CMD), 32'h1);
      check_read("GEN", qreg(1, Q_GEN), 32'(n));
      check_read("ACTIVE_CTX", qreg(1, Q_ACTIVE), 32'(next_ctx(n)));
    end
    wr_reg(qreg(1, Q_SHADOW), 32'(next_ctx(9)));
    commit_and_capture(1, 0);
    if (cap_gen_seen !== 16'd3 || cap_ctx_seen !== ctx_t'(next_ctx(3)) || cap_dbl_seen) begin
      $error("capture in the commit access cycle: gen %0d ctx %h", cap_gen_seen, cap_ctx_seen);
      errors++;
    end
    wr_reg(qreg(1, Q_SHADOW), 32'(next_ctx(10)));
    commit_and_capture(1, 1);
    if (cap_gen_seen !== 16'd5 || cap_ctx_seen !== ctx_t'(next_ctx(10)) || cap_dbl_seen) begin
      $error("capture in the commit effect cycle: gen %0d ctx %h", cap_gen_seen, cap_ctx_seen);
      errors++;
    end
    capture(2);
    if (cap_gen_seen !== 16'd0 || cap_ctx_seen !== '0) begin
      $error("other queue capture changed");
      errors++;
    end

    // every single-bit error is corrected and counted
    for (int b = 0; b < CTX_WORD_W; b++) begin
      wr_reg(qreg(1, Q_SHADOW), 32'(next_ctx(b + 20)));
      wr_reg(R_ECC_INJECT, 32'(1 << b));
      wr_reg(qreg(1, Q_CMD), 32'h1);
      check_read("ECC_INJECT cleared", R_ECC_INJECT, 32'h0);
      check_read("ACTIVE_CTX corrected", qreg(1, Q_ACTIVE), 32'(next_ctx(b + 20)));
      capture(1);
      if (cap_ctx_seen !== ctx_t'(next_ctx(b + 20)) || cap_dbl_seen) begin
        $error("single error at bit %0d not corrected", b);
        errors++;
      end
    end
    check_read("ECC_COUNT single", R_ECC_COUNT, 32'(CTX_WORD_W));

    // double-bit errors are flagged, also in the cycle the commit takes effect
    for (int b = 0; b < CTX_WORD_W - 1; b++) begin
      wr_reg(R_ECC_INJECT, 32'(3 << b));
      wr_reg(qreg(1, Q_CMD), 32'h1);
      capture(1);
      if (!cap_dbl_seen) begin
        $error("double error at bits %0d and %0d not flagged", b, b + 1);
        errors++;
      end
    end
    wr_reg(R_ECC_INJECT, 32'h0020_0001);
    commit_and_capture(1, 1);
    if (!cap_dbl_seen) begin
      $error("double error not flagged in the commit effect cycle");
      errors++;
    end
    check_read("ECC_COUNT double", R_ECC_COUNT, {16'(CTX_WORD_W), 16'(CTX_WORD_W)});
    wr_reg(R_ECC_COUNT, 32'h0);
    check_read("ECC_COUNT clear", R_ECC_COUNT, 32'h0);
    check_read("GEN total", qreg(1, Q_GEN), 32'(5 + 2 * CTX_WORD_W));

    // error log, three sources in one cycle and overflow
    @(negedge clk);
    err_sched.valid      = 1'b1;
    err_sched.entry      = '0;
    err_sched.entry.code = ERR_BAD_DESC;
    err_sched.entry.info = 16'h1111;
    err_dma.valid        = 1'b1;
    err_dma.entry        = '0;
    err_dma.entry.code   = ERR_AXI_READ;
    err_dma.entry.addr   = 32'hDEAD_BEE0;
    repeat (5) @(negedge clk);
    err_sched.valid = 1'b0;
    err_dma.valid   = 1'b0;
    check_read("LOG_STATUS full", R_LOG_STATUS, 32'h108);
    check_read("LOG_INFO sched", R_LOG_INFO, 32'h1111_0006);
    wr_reg(R_LOG_POP, 32'h0);
    check_read("LOG_INFO dma", R_LOG_INFO, 32'h0000_0003);
    check_read("LOG_ADDR dma", R_LOG_ADDR, 32'hDEAD_BEE0);
    wr_reg(R_LOG_STATUS, 32'h100);
    check_read("LOG_STATUS overflow cleared", R_LOG_STATUS, 32'h7);

    // bursts, coalescing and statistics on a 64-entry ring across a 4 KB page
    begin
      int bq;
      int bg;
      bit stop_acks;
      int tag;
      bq        = 1;
      bg        = 1 % IRQ_GROUPS;
      stop_acks = 1'b0;
      tag       = 16'h6000;
      wr_reg(R_COAL + 12'(8 * bg), 32'd5);
      wr_reg(R_COAL + 12'(8 * bg + 4), 32'd40);
      wr_reg(R_COAL, 32'd3);
      wr_reg(R_COAL + 12'd4, 32'd0);
      wr_reg(qreg(bq, Q_CQ_BASE), 32'h3000_0F80);
      check_write("RING_SIZE burst", qreg(bq, Q_RING_SIZE), 32'd6, 1'b0);
      check_write("doorbell burst", qreg(bq, Q_SQ_PROD), 32'd64, 1'b0);
      fetch(bq, 64);
      max_burst = 0;
      fork
        begin
          while (!stop_acks) begin
            repeat (1 + $urandom % 24) @(negedge clk);
            if (!stop_acks) wr_reg(R_IRQ_STATUS, $urandom);
          end
        end
      join_none
      for (int i = 0; i < 64; i++) begin
        if (i == 24) fail_once = 1'b1;
        post(bq, i, (i >= 40 && i < 44) ? 0 : bg, i % JOB_ENTRIES, tag, 32'h3000_0F80, 6,
             $urandom % 5);
        tag++;
        posted++;
      end
      wait_done(posted);

      // rewrite from the first record that did not complete
      while (m_prod[bq] != 64) begin
        for (int i = int'(m_prod[bq]); i < 64; i++) begin
          post(bq, i, bg, i % JOB_ENTRIES, tag, 32'h3000_0F80, 6, ST_ABORTED);
          tag++;
          posted++;
        end
        wait_done(posted);
      end
      repeat (60) @(negedge clk);
      stop_acks = 1'b1;
      repeat (30) @(negedge clk);
      check_read("CQ_PROD burst", qreg(bq, Q_CQ_PROD), 32'd64);
      if (max_burst < 2) begin
        $error("records of one queue were not written in bursts");
        errors++;
      end
      for (int st = 0; st < 8; st++) check_stat("STAT_CPL", 12'h800 + 12'(32 * bq + 4 * st));
      check_write("CQ_CONS burst", qreg(bq, Q_CQ_CONS), 32'd64, 1'b0);

      // eight entries, the second round wraps the ring end
      check_write("RING_SIZE 8", qreg(bq, Q_RING_SIZE), 32'd3, 1'b0);
      check_write("doorbell 4", qreg(bq, Q_SQ_PROD), 32'd4, 1'b0);
      fetch(bq, 4);
      for (int i = 0; i < 4; i++) begin
        post(bq, i, bg, i, tag, 32'h3000_0F80, 3, ST_CRC_FAIL);
        tag++;
        posted++;
      end
      wait_done(posted);
      check_write("CQ_CONS 4", qreg(bq, Q_CQ_CONS), 32'd4, 1'b0);
      check_write("doorbell 12", qreg(bq, Q_SQ_PROD), 32'd12, 1'b0);
      fetch(bq, 8);
      for (int i = 4; i < 12; i++) begin
        post(bq, i, bg, i % JOB_ENTRIES, tag, 32'h3000_0F80, 3, ST_OK);
        tag++;
        posted++;
      end
      wait_done(posted);
      check_read("CQ_PROD wrapped", qreg(bq, Q_CQ_PROD), 32'd12);
      check_write("CQ_CONS 12", qreg(bq, Q_CQ_CONS), 32'd12, 1'b0);
      $display(
        "bursts: %0d, longest %0d records, %0d signals, %0d by timer, %0d met an acknowledge",
        bursts_seen, max_burst, m_signals, m_timer_signals, m_ack_meets);
    end

    // records two cycles apart keep one run open while the write channel is
    // held, after the first one has left alone
    check_write("RING_SIZE gaps", qreg(0, Q_RING_SIZE), 32'd6, 1'b0);
    check_write("doorbell gaps", qreg(0, Q_SQ_PROD), 32'd6, 1'b0);
    fetch(0, 6);
    max_burst = 0;
    hold_req  = 1'b1;
    for (int i = 0; i < 6; i++) begin
      post(0, i, 0, i, 16'h680 + i, 32'h2800_0000, 6);
      posted++;
      repeat (2) @(negedge clk);
    end
    repeat (4) @(negedge clk);
    hold_req = 1'b0;
    wait_done(posted);
    if (max_burst != 5) begin
      $error("records with gaps behind a held request: longest burst %0d, expected 5", max_burst);
      errors++;
    end
    check_write("CQ_CONS gaps", qreg(0, Q_CQ_CONS), 32'd6, 1'b0);

    // records one cycle apart form one burst with the write channel free
    check_write("doorbell short gaps", qreg(0, Q_SQ_PROD), 32'd12, 1'b0);
    fetch(0, 6);
    max_burst   = 0;
    bursts_seen = 0;
    for (int i = 6; i < 12; i++) begin
      post(0, i, 0, i % JOB_ENTRIES, 16'h690 + i, 32'h2800_0000, 6);
      posted++;
      @(negedge clk);
    end
    wait_done(posted);
    if (max_burst != 6 || bursts_seen != 1) begin
      $error("records one cycle apart: %0d bursts, longest %0d, expected one of 6", bursts_seen,
             max_burst);
      errors++;
    end
    check_write("CQ_CONS short gaps", qreg(0, Q_CQ_CONS), 32'd12, 1'b0);

    // timer and threshold of group 0 on queue 2
    repeat (50) @(negedge clk);
    wr_reg(R_IRQ_STATUS, 32'hFFFF_FFFF);
    wr_reg(R_COAL, 32'd4);
    wr_reg(R_COAL + 12'd4, 32'd300);
    check_write("doorbell timer", qreg(2, Q_SQ_PROD), 32'd9, 1'b0);
    fetch(2, 3);
    for (int i = 6; i < 9; i++) begin
      post(2, i, 0, i % JOB_ENTRIES, 16'h700 + i, 32'h2000_23C0, 3);
      posted++;
      wait_done(posted);
    end
    check_read("below threshold", R_IRQ_STATUS, 32'h0);
    repeat (300) @(negedge clk);
    check_read("timer expired", R_IRQ_STATUS, 32'h1);
    wr_reg(R_IRQ_STATUS, 32'h1);
    wr_reg(R_COAL + 12'd4, 32'd0);
    wr_reg(qreg(2, Q_CQ_CONS), 32'd9);
    check_write("doorbell no timer", qreg(2, Q_SQ_PROD), 32'd13, 1'b0);
    fetch(2, 4);
    for (int i = 9; i < 11; i++) begin
      post(2, i, 0, i % JOB_ENTRIES, 16'h700 + i, 32'h2000_23C0, 3);
      posted++;
      wait_done(posted);
    end
    repeat (100) @(negedge clk);
    check_read("held without timer", R_IRQ_STATUS, 32'h0);
    for (int i = 11; i < 13; i++) begin
      post(2, i, 0, i % JOB_ENTRIES, 16'h700 + i, 32'h2000_23C0, 3);
      posted++;
    end
    wait_done(posted);
    repeat (4) @(negedge clk);
    check_read("threshold reached", R_IRQ_STATUS, 32'h1);
    wr_reg(qreg(2, Q_CQ_CONS), 32'd13);
    wr_reg(R_COAL, 32'd0);
    wr_reg(R_IRQ_STATUS, 32'hFFFF_FFFF);

    // busy cycles, AXI errors and clears that meet events
    begin
      bit stop_events;
      stop_events = 1'b0;
      fork
        begin
          while (!stop_events) begin
            @(negedge clk);
            eng_report = NUM_ENGINES'($urandom);
            for (int e = 0; e < NUM_ENGINES; e++) eng_cycles[e] = $urandom;
            err_dma.valid = ($urandom % 3 == 0);
            err_dma.entry = '0;
            err_dma.entry.code = err_code_e'(ERR_AXI_READ + $urandom % 3);
          end
          eng_report    = '0;
          err_dma.valid = 1'b0;
        end
      join_none
      for (int round = 0; round < 50; round++) begin
        case ($urandom % 4)
          0: wr_reg(12'hC80, $urandom % 8);
          1: check_stat("STAT_BUSY_LO", 12'hC00 + 12'(8 * ($urandom % NUM_ENGINES)));
          2: check_stat("STAT_AXI", 12'hC40 + 12'(4 * ($urandom % 3)));
          default: begin
            // a write to STAT_BUSY_LO is ignored and captures no high word
            int e;
            e = int'($urandom % NUM_ENGINES);
            wr_reg(12'hC00 + 12'(8 * e), $urandom);
            check_stat("STAT_BUSY_HI after a write", 12'hC04 + 12'(8 * e));
          end
        endcase
      end
      repeat (40) @(negedge clk);
      stop_events = 1'b1;
      repeat (3) @(negedge clk);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        check_stat("STAT_BUSY_LO", 12'hC00 + 12'(8 * e));
        check_stat("STAT_BUSY_HI", 12'hC04 + 12'(8 * e));
      end
      for (int c = 0; c < 3; c++) check_stat("STAT_AXI", 12'hC40 + 12'(4 * c));
      if ((m_busy[0] >> 32) == 0) begin
        $error("busy counter stayed below 2^32, high word not exercised");
        errors++;
      end
      check_stat("unused statistics word", 12'hC4C);
      check_stat("queue above NQ", 12'h800 + 12'(32 * NUM_QUEUES));
      wr_reg(12'hC80, 32'h7);
      check_stat("STAT_CPL cleared", 12'h800 + 12'(32 * 1 + 4 * ST_OK));
      check_stat("STAT_AXI cleared", 12'hC40);
      wr_reg(R_LOG_STATUS, 32'h100);
      while (cq.log_count != 0) wr_reg(R_LOG_POP, 32'h0);
      wr_reg(R_IRQ_STATUS, 32'h1_0000);
    end

    // pause and abort pulses
    wr_reg(qreg(2, Q_CMD), 32'h2);
    check_read("FETCH_STOPPED", qreg(2, Q_STATUS), 32'h2);
    wr_reg(qreg(2, Q_CMD), 32'h4);
    check_read("resumed", qreg(2, Q_STATUS), 32'h0);

    // STATUS for every scheduler report, with no stop command, after a pause
    // and after an abort
    check_write("doorbell status", qreg(2, Q_SQ_PROD), 32'd15, 1'b0);
    fetch(2, 2);
    check_status_reports(2, 1'b0, 8'd2);
    wr_reg(qreg(2, Q_CMD), 32'h2);
    check_status_reports(2, 1'b1, 8'd2);
    wr_reg(qreg(2, Q_CMD), 32'h4);
    wr_reg(qreg(2, Q_CMD), 32'h8);
    check_status_reports(2, 1'b1, 8'd2);
    wr_reg(qreg(2, Q_CMD), 32'h4);
    check_read("resumed with jobs in flight", qreg(2, Q_STATUS), 32'h0200);

    // reset in mid-traffic, then an access and a doorbell in the first cycle
    fetch(last_q, 2);
    exp_recs.delete();
    post(last_q, 6, 0, 1, 16'h400, 32'h2000_03C0 + 32'(last_q * 'h1000), 6);
    @(negedge clk);
    rst_n = 1'b0;
    exp_recs.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    check_write("RING_SIZE after reset", qreg(0, Q_RING_SIZE), 32'd3, 1'b0);
    check_write("doorbell after reset", qreg(0, Q_SQ_PROD), 32'd2, 1'b0);
    check_read("SQ_PROD after reset", qreg(0, Q_SQ_PROD), 32'd2);
    check_read("GEN after reset", qreg(1, Q_GEN), 32'd0);
    check_read("LOG_STATUS after reset", R_LOG_STATUS, 32'd0);

    // A one-cycle reset while the capture stages read a word with a double
    // error: nothing is counted after it.
    wr_reg(R_ECC_INJECT, 32'h3);
    wr_reg(qreg(1, Q_CMD), 32'h1);
    qctl.cap_queue = QID_W'(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check_read("ECC_COUNT after a one-cycle reset", R_ECC_COUNT, 32'h0);

    // a read with its setup phase in the first cycle after reset
    wr_reg(R_AGE_LIMIT, 32'h55);
    reset_then_read("AGE_LIMIT in the first cycle", R_AGE_LIMIT, 32'd2048);

    // reads with their setup phase in the last reset cycle
    wr_reg(R_AGE_LIMIT, 32'h77);
    read_across_reset("AGE_LIMIT set up in reset", R_AGE_LIMIT, reset_value(R_AGE_LIMIT), 0);
    read_across_reset("VERSION set up in reset", R_VERSION, reset_value(R_VERSION), 0);
    read_across_reset("STAT_AXI set up in reset", 12'hC40, 32'h0, 2);

    // random ring traffic against the index rules
    wr_reg(qreg(last_q, Q_CQ_BASE), 32'h4000_0000);
    for (int round = 0; round < 3; round++) begin
      int log2;
      log2 = (round == 0) ? 6 : 1 + $urandom % 6;
      check_write("RING_SIZE random", qreg(last_q, Q_RING_SIZE), 32'(log2), 1'b0);
      ring_random(last_q, log2, 150);
      drain_ring(last_q, log2);
    end

    $display("random rings: %0d doorbells refused (%0d at a step of 64), %0d CQ_CONS refused",
             doorbells_refused, wraps_refused, cons_refused);

    // A failed burst of two records and a good one of another queue are
    // answered in consecutive cycles. The second response must leave the
    // failed flags of the first burst alone until their done pulses.
    check_write("RING_SIZE back to back", qreg(last_q, Q_RING_SIZE), 32'd6, 1'b0);
    check_write("RING_SIZE back to back", qreg(0, Q_RING_SIZE), 32'd3, 1'b0);
    check_write("doorbell back to back", qreg(0, Q_SQ_PROD), 32'd1, 1'b0);
    wr_reg(qreg(0, Q_CQ_BASE), 32'h4800_0000);
    fetch(0, 1);
    hold_rsp  = 1'b1;
    fail_once = 1'b1;
    post(last_q, 0, 0, 1, 16'h500, 32'h4000_0000, 6);
    post(last_q, 1, 0, 2, 16'h501, 32'h4000_0000, 6);
    post(0, 0, 0, 3, 16'h502, 32'h4800_0000, 3);
    posted += 3;
    while (wait_bursts.size() < 2 || cycle < wait_bursts[1].due) @(negedge clk);
    hold_rsp = 1'b0;
    wait_done(posted);

    scrub_tests();
    upset_tests();
    wide_inject_tests();
`ifdef MRN_UPSET_COPY
    copy_upset_tests();
`endif
    repeat (10) @(negedge clk);
    if (errors == 0) $display("csr tb: done");
    else $error("tb_csrcpl: %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $error("tb_csrcpl: timeout");
    $finish;
  end

endmodule
