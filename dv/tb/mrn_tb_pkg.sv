// =============================================================================
// mrn_tb_pkg.sv
// Testbench bus agents, stimulus sources and job generator
// =============================================================================

package mrn_tb_pkg;

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam bit [11:0] REG_ID         = 12'h000;
  localparam bit [11:0] REG_ENG_CTRL   = 12'h004;
  localparam bit [11:0] REG_ENG_STATUS = 12'h008;
  localparam bit [11:0] REG_AGE_LIMIT  = 12'h00C;
  localparam bit [11:0] REG_COMB_BASE  = 12'h010;
  localparam bit [11:0] REG_COMB_INV   = 12'h014;
  localparam bit [11:0] REG_ECC_INJECT = 12'h018;
  localparam bit [11:0] REG_ECC_COUNT  = 12'h01C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h020;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam bit [11:0] REG_LOG_STATUS = 12'h028;
  localparam bit [11:0] REG_LOG_INFO   = 12'h02C;
  localparam bit [11:0] REG_LOG_ADDR   = 12'h030;
  localparam bit [11:0] REG_LOG_POP    = 12'h034;
  localparam bit [11:0] REG_VERSION    = 12'h038;

  localparam bit [11:0] QREG_BASE      = 12'h400;
  localparam bit [11:0] QREG_STRIDE    = 12'h040;
  localparam bit [11:0] Q_SQ_BASE      = 12'h00;
  localparam bit [11:0] Q_CQ_BASE      = 12'h04;
  localparam bit [11:0] Q_RING_SIZE    = 12'h08;
  localparam bit [11:0] Q_SQ_PROD      = 12'h0C;
  localparam bit [11:0] Q_SQ_CONS      = 12'h10;
  localparam bit [11:0] Q_CQ_PROD      = 12'h14;
  localparam bit [11:0] Q_CQ_CONS      = 12'h18;
  localparam bit [11:0] Q_SHADOW_CTX   = 12'h1C;
  localparam bit [11:0] Q_ACTIVE_CTX   = 12'h20;
  localparam bit [11:0] Q_GEN          = 12'h24;
  localparam bit [11:0] Q_CMD          = 12'h28;
  localparam bit [11:0] Q_STATUS       = 12'h2C;

  localparam bit [31:0] CMD_COMMIT     = 32'h1;
  localparam bit [31:0] CMD_PAUSE      = 32'h2;
  localparam bit [31:0] CMD_RESUME     = 32'h4;
  localparam bit [31:0] CMD_ABORT      = 32'h8;
  localparam bit [31:0] CMD_CLR_DBREF  = 32'h10;

  // ===========================================================================
  // Operations, status and log codes
  // ===========================================================================
  localparam int OP_ENC_DCI = 1;
  localparam int OP_ENC_BCH = 2;
  localparam int OP_ENC_UCI = 3;
  localparam int OP_DEC_UCI = 9;
  localparam int OP_DEC_DCI = 10;

  localparam int ST_OK       = 0;
  localparam int ST_CRC_FAIL = 1;
  localparam int ST_ABORTED  = 2;
  localparam int ST_BAD_DESC = 3;
  localparam int ST_AXI_ERR  = 4;

  localparam int LOG_DOORBELL   = 1;
  localparam int LOG_ECC_DOUBLE = 2;
  localparam int LOG_AXI_READ   = 3;
  localparam int LOG_AXI_WRITE  = 4;
  localparam int LOG_CPL_WRITE  = 5;
  localparam int LOG_BAD_DESC   = 6;

  localparam bit [1:0] RESP_OKAY   = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  localparam int RM_REPEAT  = 0;
  localparam int RM_PUNCT   = 1;
  localparam int RM_SHORTEN = 2;

  // ===========================================================================
  // Error counting
  // ===========================================================================
  int unsigned tb_errors = 0;
  int unsigned tb_error_limit = 20;

  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors <= tb_error_limit) $display("TB ERROR: %s", msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("TB: %s", msg);
  endfunction

  // ===========================================================================
  // Code parameters (section 8.2 and 10.1)
  // ===========================================================================
  function automatic bit op_valid(int op);
    return op inside {OP_ENC_DCI, OP_ENC_BCH, OP_ENC_UCI, OP_DEC_UCI, OP_DEC_DCI};
  endfunction

  function automatic bit op_decode(int op);
    return op >= 8;
  endfunction

  function automatic bit op_uci(int op);
    return op == OP_ENC_UCI || op == OP_DEC_UCI;
  endfunction

  function automatic int crc_len(int op, int a_len);
    if (op_uci(op)) return (a_len <= 19) ? 6 : 11;
    return 24;
  endfunction

  function automatic int npc_of(int op, int a_len);
    return (op_uci(op) && a_len >= 12 && a_len <= 19) ? 3 : 0;
  endfunction

  function automatic int clog2(longint value);
    int result = 0;
    while ((64'd1 << result) < value) result++;
    return result;
  endfunction

  function automatic bit limits_ok(int op, int a_len, int e_len);
    int k_len = a_len + crc_len(op, a_len);
    case (op)
      OP_ENC_DCI, OP_DEC_DCI:
        return a_len >= 12 && a_len <= 140 && e_len >= k_len && e_len <= 8192;
      OP_ENC_BCH:
        return a_len == 32 && e_len == 864;
      OP_ENC_UCI, OP_DEC_UCI:
        return a_len >= 12 && a_len <= 1012 && !(e_len >= 1088 && a_len >= 360) &&
               e_len >= k_len + npc_of(op, a_len) && e_len <= 8192;
      default: return 0;
    endcase
  endfunction

  function automatic int n_log_of(int op, int a_len, int e_len);
    int k_len = a_len + crc_len(op, a_len);
    int nmax  = op_uci(op) ? 10 : 9;
    int n2    = clog2(8 * k_len);
    int le    = clog2(e_len);
    int n1    = le;
    int n     ;
    if (8 * e_len <= 9 * (1 << (le - 1)) && 16 * k_len < 9 * e_len) n1 = le - 1;
    n = n1;
    if (n2 < n) n = n2;
    if (nmax < n) n = nmax;
    if (n < 5) n = 5;
    return n;
  endfunction

  function automatic int rm_mode_of(int op, int a_len, int e_len);
    int k_len = a_len + crc_len(op, a_len);
    int n_len = 1 << n_log_of(op, a_len, e_len);
    if (e_len >= n_len) return RM_REPEAT;
    if (16 * k_len <= 7 * e_len) return RM_PUNCT;
    return RM_SHORTEN;
  endfunction

  // ===========================================================================
  // Context word (section 7.1)
  // ===========================================================================
  function automatic bit [15:0] make_ctx(bit is_decode, int list_log2, int llr_shift,
                                         bit comb_en, int prio, int irq_group);
    bit [15:0] ctx = '0;
    ctx[0]    = is_decode;
    ctx[2:1]  = list_log2[1:0];
    ctx[5:3]  = llr_shift[2:0];
    ctx[6]    = comb_en;
    ctx[8:7]  = prio[1:0];
    ctx[10:9] = irq_group[1:0];
    return ctx;
  endfunction

  // ===========================================================================
  // Event listener for the bus agents
  // ===========================================================================
  class mrn_tb_listener;
    virtual function void on_apb_write(bit [11:0] addr, bit [31:0] data, bit err,
                                       int unsigned cycle);
    endfunction
    virtual function void on_ar(int id, bit [31:0] addr, int beats, int unsigned cycle);
    endfunction
    virtual function void on_r_last(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                                    int unsigned cycle);
    endfunction
    virtual function void on_aw(int id, bit [31:0] addr, int beats, int unsigned cycle);
    endfunction
    virtual function void on_b(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                               int unsigned cycle);
    endfunction
    virtual function void on_apb_read(bit [11:0] addr, bit [31:0] data, int unsigned cycle);
    endfunction
  endclass

  // Passes every event to its listeners in the order they were added.
  class mrn_tb_fanout extends mrn_tb_listener;
    mrn_tb_listener targets[$];

    function void add(mrn_tb_listener target);
      targets.push_back(target);
    endfunction

    virtual function void on_apb_write(bit [11:0] addr, bit [31:0] data, bit err,
                                       int unsigned cycle);
      foreach (targets[i]) targets[i].on_apb_write(addr, data, err, cycle);
    endfunction
    virtual function void on_apb_read(bit [11:0] addr, bit [31:0] data, int unsigned cycle);
      foreach (targets[i]) targets[i].on_apb_read(addr, data, cycle);
    endfunction
    virtual function void on_ar(int id, bit [31:0] addr, int beats, int unsigned cycle);
      foreach (targets[i]) targets[i].on_ar(id, addr, beats, cycle);
    endfunction
    virtual function void on_r_last(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                                    int unsigned cycle);
      foreach (targets[i]) targets[i].on_r_last(id, addr, beats, resp, cycle);
    endfunction
    virtual function void on_aw(int id, bit [31:0] addr, int beats, int unsigned cycle);
      foreach (targets[i]) targets[i].on_aw(id, addr, beats, cycle);
    endfunction
    virtual function void on_b(int id, bit [31:0] addr, int beats, bit [1:0] resp,
                               int unsigned cycle);
      foreach (targets[i]) targets[i].on_b(id, addr, beats, resp, cycle);
    endfunction
  endclass

  // ===========================================================================
  // APB4 driver
  // ===========================================================================
  class mrn_tb_apb;
    virtual mrn_tb_apb_if vif;
    mrn_tb_listener       listener;
    semaphore             bus_lock;
    int unsigned          last_cycle;
    int unsigned          last_wait_states;

    function new(virtual mrn_tb_apb_if vif);
      this.vif = vif;
      bus_lock = new(1);
      listener = new();
    endfunction

    function void idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= 4'hF;
      vif.pprot   <= '0;
    endfunction

    // The caller must be at a clock edge, and the setup phase is the following cycle.
    task access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit err);
      int unsigned waits = 0;
      bus_lock.get();
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= wdata;
      vif.pstrb   <= 4'hF;
      vif.pprot   <= '0;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        waits++;
        if (waits > 64) begin
          tb_error($sformatf("APB access to 0x%03h never got PREADY", addr));
          break;
        end
      end while (!(vif.pready === 1'b1));
      rdata            = vif.prdata;
      err              = vif.pslverr;
      last_cycle       = vif.cycle;
      last_wait_states = waits - 1;
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      if (write) listener.on_apb_write(addr, wdata, err, last_cycle);
      else listener.on_apb_read(addr, rdata, last_cycle);
      bus_lock.put();
    endtask

    task write(bit [11:0] addr, bit [31:0] data);
      bit [31:0] rdata;
      bit        err;
      access(1'b1, addr, data, rdata, err);
      if (err) tb_error($sformatf("APB write 0x%03h = 0x%08h got PSLVERR", addr, data));
    endtask

    task write_err(bit [11:0] addr, bit [31:0] data, output bit err);
      bit [31:0] rdata;
      access(1'b1, addr, data, rdata, err);
    endtask

    task read(bit [11:0] addr, output bit [31:0] data);
      bit err;
      access(1'b0, addr, '0, data, err);
      if (err) tb_error($sformatf("APB read 0x%03h got PSLVERR", addr));
    endtask

    task qwrite(int q, bit [11:0] offset, bit [31:0] data);
      write(QREG_BASE + QREG_STRIDE * q + offset, data);
    endtask

    task qread(int q, bit [11:0] offset, output bit [31:0] data);
      read(QREG_BASE + QREG_STRIDE * q + offset, data);
    endtask
  endclass

  // ===========================================================================
  // AXI4 memory slave with protocol monitor
  // ===========================================================================
  typedef struct {
    int          id;
    bit [31:0]   addr;
    int          beats;
    int unsigned ready_cycle;
    bit [1:0]    resp;
    int          gap_pct;
    int unsigned draw_state;
    int unsigned rank;
  } axi_txn_t;

  typedef struct {
    bit [127:0] data;
    bit [15:0]  strb;
    bit         last;
  } axi_beat_t;

  typedef struct {
    bit [31:0] lo;
    bit [31:0] hi;
    bit [1:0]  resp;
    bit        on_read;
    bit        on_write;
  } err_range_t;

  typedef struct {
    bit [31:0] lo;
    bit [31:0] hi;
  } window_t;

  class mrn_tb_axi_mem;
    virtual mrn_tb_axi_if vif;
    mrn_tb_listener       listener;

    // memory and timing
    bit [7:0]    mem[bit [31:0]];
    int unsigned latency      = 20;
    int unsigned b_latency    = 10;
    int          stall_max    = 0;
    int          gap_pct_max  = 0;
    bit          reorder      = 1;

    // A gap of r_gap_pct percent on the beats of every read, in place of a
    // drawn one, while it is not negative
    int          r_gap_pct    = -1;

    // error injection
    err_range_t  err_ranges[$];
    err_range_t  beat_err_ranges[$];
    bit [1:0]    beat_resps[$];
    int unsigned beat_cycles[$];
    int          rd_err_count[16];
    bit [1:0]    rd_err_resp[16];
    int          wr_err_count[16];
    bit [1:0]    wr_err_resp[16];

    // write responses held back per ID
    bit          hold_b[16];

    // write addresses held back per ID
    bit          hold_aw[16];

    // descriptor hold for capture timing tests
    bit          hold_desc;
    int unsigned desc_release_cycle;

    // descriptor reads planned ahead, counted and published at their pick
    int unsigned desc_lead;
    int unsigned desc_plans;
    int unsigned desc_plan_last;
    bit [31:0]   desc_plan_addr;

    // seeded draws per transaction, for replay of the same traffic
    bit          replay;
    int unsigned replay_seed;
    int unsigned replay_seen[bit [39:0]];
    int unsigned w_draw[$];
    int          w_gap[$];
    int          w_ahead;

    // write windows, checked when enabled
    bit          check_windows;
    window_t     windows[$];

    // transaction state
    axi_txn_t    rd_q[16][$];
    axi_txn_t    aw_q[$];
    axi_beat_t   w_bursts[$][$];
    axi_beat_t   w_cur[$];
    axi_txn_t    b_q[16][$];
    axi_txn_t    wr_open[$];

    // statistics
    int unsigned rd_outstanding;
    int unsigned wr_outstanding;
    int unsigned rd_outstanding_max;
    int unsigned wr_outstanding_max;
    int unsigned rd_txns;
    int unsigned wr_txns;
    int unsigned reorders;

    // outstanding transactions by ID, and the mix when each maximum was first seen
    int unsigned rd_outstanding_id[16];
    int unsigned wr_outstanding_id[16];
    int unsigned rd_peak_id[16];
    int unsigned wr_peak_id[16];
    int unsigned rd_full_cycles;
    int unsigned wr_full_cycles;

    // port limits of the outstanding check, and handshakes that broke them
    int unsigned rd_limit = 16;
    int unsigned wr_limit = 8;
    int unsigned rd_over;
    int unsigned wr_over;

    function new(virtual mrn_tb_axi_if vif);
      this.vif = vif;
      listener = new();
    endfunction

    // -------------------------------------------------------------------------
    // Memory access for the testbench
    // -------------------------------------------------------------------------
    function bit [7:0] peek(bit [31:0] addr);
      if (mem.exists(addr)) return mem[addr];
      return 8'hA5 ^ addr[7:0] ^ addr[15:8];
    endfunction

    function void poke(bit [31:0] addr, bit [7:0] value);
      mem[addr] = value;
    endfunction

    function bit [31:0] peek32(bit [31:0] addr);
      return {peek(addr + 3), peek(addr + 2), peek(addr + 1), peek(addr)};
    endfunction

    function void poke32(bit [31:0] addr, bit [31:0] value);
      for (int i = 0; i < 4; i++) mem[addr + i] = value[8*i +: 8];
    endfunction

    function void fill(bit [31:0] addr, int bytes, bit [7:0] value);
      for (int i = 0; i < bytes; i++) mem[addr + i] = value;
    endfunction

    function void allow_write(bit [31:0] lo, int bytes);
      window_t window;
      window.lo = lo;
      window.hi = lo + bytes - 1;
      windows.push_back(window);
    endfunction

    function void add_err_range(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp, bit on_read,
                                bit on_write);
      err_range_t range;
      range.lo       = lo;
      range.hi       = hi;
      range.resp     = resp;
      range.on_read  = on_read;
      range.on_write = on_write;
      err_ranges.push_back(range);
    endfunction

    // Only the read beats that overlap the range get the error response.
    function void add_beat_err(bit [31:0] lo, bit [31:0] hi, bit [1:0] resp);
      err_range_t range;
      range.lo       = lo;
      range.hi       = hi;
      range.resp     = resp;
      range.on_read  = 1'b1;
      range.on_write = 1'b0;
      beat_err_ranges.push_back(range);
    endfunction

    function bit [1:0] beat_resp(bit [31:0] base, bit [1:0] resp);
      foreach (beat_err_ranges[i])
        if (base <= beat_err_ranges[i].hi && base + 15 >= beat_err_ranges[i].lo)
          return beat_err_ranges[i].resp;
      return resp;
    endfunction

    function void set_backpressure(int stall_max, int gap_pct_max);
      this.stall_max   = stall_max;
      this.gap_pct_max = gap_pct_max;
    endfunction

    function int draw_stall();
      return (stall_max > 0) ? $urandom_range(stall_max, 0) : 0;
    endfunction

    function int draw_gap();
      return (gap_pct_max > 0) ? $urandom_range(gap_pct_max, 0) : 0;
    endfunction

    // -------------------------------------------------------------------------
    // Replay mode
    // -------------------------------------------------------------------------
    // Every draw of a transaction comes from its own state, keyed by channel, ID,
    // address and occurrence, so a shift in timing elsewhere leaves it unchanged.
    function void replay_start(int unsigned seed);
      replay      = 1;
      replay_seed = seed;
      replay_seen.delete();
      w_draw.delete();
      w_gap.delete();
      w_ahead = 0;
    endfunction

    static function int unsigned mix32(int unsigned value);
      value ^= value >> 16;
      value *= 32'h7FEB_352D;
      value ^= value >> 15;
      value *= 32'h846C_A68B;
      value ^= value >> 16;
      return value;
    endfunction

    static function int unsigned next_draw(ref int unsigned state);
      state = mix32(state + 32'h9E37_79B9);
      return state;
    endfunction

    function int unsigned txn_state(int channel, int id, bit [31:0] addr);
      bit [39:0]   key = {channel[3:0], id[3:0], addr};
      int unsigned seen = replay_seen.exists(key) ? replay_seen[key] : 0;
      replay_seen[key] = seen + 1;
      return mix32(replay_seed ^ mix32(addr ^ mix32({channel[7:0], id[7:0], seen[15:0]})));
    endfunction

    function int txn_stall(ref int unsigned state);
      return (stall_max > 0) ? int'(next_draw(state) % (stall_max + 1)) : 0;
    endfunction

    function int txn_gap(ref int unsigned state);
      return (gap_pct_max > 0) ? int'(next_draw(state) % (gap_pct_max + 1)) : 0;
    endfunction

    // Lowest rank first among ready IDs in replay mode, random otherwise
    function int pick_candidate(int unsigned ranks[$]);
      int pick = 0;
      if (!replay) return reorder ? $urandom_range(ranks.size() - 1, 0) : 0;
      if (!reorder) return 0;
      foreach (ranks[i]) if (ranks[i] < ranks[pick]) pick = i;
      return pick;
    endfunction

    function bit [1:0] pick_resp(bit is_read, int id, bit [31:0] lo, bit [31:0] hi);
      foreach (err_ranges[i]) begin
        if (((is_read && err_ranges[i].on_read) || (!is_read && err_ranges[i].on_write)) &&
            lo <= err_ranges[i].hi && hi >= err_ranges[i].lo)
          return err_ranges[i].resp;
      end
      if (is_read && rd_err_count[id] > 0) begin
        rd_err_count[id]--;
        return rd_err_resp[id];
      end
      if (!is_read && wr_err_count[id] > 0) begin
        wr_err_count[id]--;
        return wr_err_resp[id];
      end
      return RESP_OKAY;
    endfunction

    function bit window_ok(bit [31:0] addr);
      foreach (windows[i]) if (addr >= windows[i].lo && addr <= windows[i].hi) return 1;
      return 0;
    endfunction

    function void flush();
      foreach (rd_q[i]) rd_q[i].delete();
      foreach (b_q[i]) b_q[i].delete();
      aw_q.delete();
      w_bursts.delete();
      w_cur.delete();
      wr_open.delete();
      w_draw.delete();
      w_gap.delete();
      w_ahead = 0;
      rd_outstanding = 0;
      wr_outstanding = 0;
      foreach (rd_outstanding_id[i]) rd_outstanding_id[i] = 0;
      foreach (wr_outstanding_id[i]) wr_outstanding_id[i] = 0;
    endfunction

    function string id_mix(int unsigned counts[16]);
      string text = "";
      for (int id = 0; id < 16; id++) begin
        if (counts[id] > 0) text = {text, $sformatf(" id%0d:%0d", id, counts[id])};
      end
      return text;
    endfunction

    function string peak_mix(bit is_read);
      if (is_read) return id_mix(rd_peak_id);
      return id_mix(wr_peak_id);
    endfunction

    function void drive_idle();
      vif.arready <= 1'b0;
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.rvalid  <= 1'b0;
      vif.rid     <= '0;
      vif.rdata   <= '0;
      vif.rresp   <= '0;
      vif.rlast   <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.bid     <= '0;
      vif.bresp   <= '0;
    endfunction

    task run();
      drive_idle();
      fork
        ar_proc();
        r_proc();
        aw_proc();
        w_proc();
        b_proc();
        monitor_proc();
      join_none
    endtask

    // -------------------------------------------------------------------------
    // Read address
    // -------------------------------------------------------------------------
    task ar_proc();
      int stall = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          flush();
          vif.arready <= 1'b0;
          stall = 0;
          continue;
        end
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
          axi_txn_t txn;
          bit [31:0] last_byte;
          txn.id          = vif.arid;
          txn.addr        = vif.araddr;
          txn.beats       = vif.arlen + 1;
          txn.ready_cycle = vif.cycle + latency;
          txn.gap_pct     = (r_gap_pct >= 0) ? r_gap_pct : draw_gap();
          last_byte       = {vif.araddr[31:4], 4'h0} + 16 * txn.beats - 1;
          txn.resp        = pick_resp(1'b1, txn.id, vif.araddr, last_byte);
          txn.draw_state  = 0;
          txn.rank        = 0;
          if (replay) begin
            txn.draw_state = txn_state(0, txn.id, txn.addr);
            txn.gap_pct    = txn_gap(txn.draw_state);
            txn.rank       = next_draw(txn.draw_state);
          end
          rd_q[txn.id].push_back(txn);
          rd_txns++;
          listener.on_ar(txn.id, txn.addr, txn.beats, vif.cycle);
          stall = replay ? txn_stall(txn.draw_state) : draw_stall();
          if (replay) rd_q[txn.id][$].draw_state = txn.draw_state;
        end else if (stall > 0) begin
          stall--;
        end
        vif.arready <= (stall == 0);
      end
    endtask

    // -------------------------------------------------------------------------
    // Read data, reordered across IDs
    // -------------------------------------------------------------------------
    task r_proc();
      bit       active = 0;
      axi_txn_t cur;
      int       beat = 0;
      int       lead = 0;
      bit [1:0] sent[$];
      int unsigned sent_cycles[$];
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          active = 0;
          lead   = 0;
          sent.delete();
          sent_cycles.delete();
          vif.rvalid <= 1'b0;
          vif.rlast  <= 1'b0;
          continue;
        end
        if (vif.rvalid === 1'b1) begin
          if (vif.rready !== 1'b1) continue;
          sent.push_back(vif.rresp);
          sent_cycles.push_back(vif.cycle);
          // A burst with an error on some beats reports the first of them.
          if (vif.rlast === 1'b1) begin
            bit [1:0] resp = cur.resp;
            foreach (sent[i]) if (resp == RESP_OKAY) resp = sent[i];
            beat_resps  = sent;
            beat_cycles = sent_cycles;
            sent.delete();
            sent_cycles.delete();
            listener.on_r_last(cur.id, cur.addr, cur.beats, resp, vif.cycle);
          end
          beat++;
          if (beat == cur.beats) active = 0;
        end
        if (!active) begin
          int          candidates[$];
          int unsigned ranks[$];
          for (int id = 0; id < 16; id++) begin
            if (rd_q[id].size() == 0) continue;
            if (rd_q[id][0].ready_cycle > vif.cycle) continue;
            if (id == 0 && hold_desc && vif.cycle + 1 < desc_release_cycle) continue;
            candidates.push_back(id);
            ranks.push_back(rd_q[id][0].rank);
          end
          if (candidates.size() > 0) begin
            int pick = pick_candidate(ranks);
            foreach (candidates[i])
              if (rd_q[candidates[i]][0].ready_cycle < rd_q[candidates[pick]][0].ready_cycle) begin
                reorders++;
                break;
              end
            cur    = rd_q[candidates[pick]].pop_front();
            beat   = 0;
            active = 1;
            if (cur.id == 0 && hold_desc) cur.gap_pct = 0;

            // With desc_lead set, a descriptor read keeps the channel idle for
            // desc_lead cycles and then sends its beats back to back, so its last
            // beat falls in the published cycle unless RREADY is low.
            if (cur.id == 0 && desc_lead > 0) begin
              cur.gap_pct    = 0;
              lead           = desc_lead;
              desc_plan_addr = cur.addr;
              desc_plan_last = vif.cycle + desc_lead + cur.beats;
              desc_plans++;
            end
          end
        end
        if (active && lead > 0) begin
          lead--;
          vif.rvalid <= 1'b0;
          vif.rlast  <= 1'b0;
        end else if (active &&
                     (replay ? int'(next_draw(cur.draw_state) % 100) : $urandom_range(99, 0)) >=
                     cur.gap_pct) begin
          bit [31:0] base = {cur.addr[31:4], 4'h0} + 16 * beat;
          bit [127:0] data;
          for (int i = 0; i < 16; i++) data[8*i +: 8] = peek(base + i);
          vif.rvalid <= 1'b1;
          vif.rid    <= cur.id[3:0];
          vif.rdata  <= data;
          vif.rresp  <= beat_resp(base, cur.resp);
          vif.rlast  <= (beat == cur.beats - 1);
        end else begin
          vif.rvalid <= 1'b0;
          vif.rlast  <= 1'b0;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Write address
    // -------------------------------------------------------------------------
    task aw_proc();
      int stall = 0;
      forever begin
        bit taken = 0;
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          vif.awready <= 1'b0;
          stall = 0;
          continue;
        end
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
          axi_txn_t txn;
          txn.id          = vif.awid;
          txn.addr        = vif.awaddr;
          txn.beats       = vif.awlen + 1;
          txn.ready_cycle = 0;
          txn.gap_pct     = 0;
          txn.resp        = pick_resp(1'b0, txn.id, vif.awaddr,
                                      {vif.awaddr[31:4], 4'h0} + 16 * txn.beats - 1);
          txn.draw_state  = 0;
          txn.rank        = 0;
          taken           = 1;
          if (replay) begin
            txn.draw_state = txn_state(1, txn.id, txn.addr);
            txn.rank       = next_draw(txn.draw_state);
            stall          = txn_stall(txn.draw_state);
            if (w_ahead > 0) w_ahead--;
            else begin
              w_gap.push_back(txn_gap(txn.draw_state));
              w_draw.push_back(next_draw(txn.draw_state));
            end
          end else begin
            stall = draw_stall();
          end
          aw_q.push_back(txn);
          wr_open.push_back(txn);
          wr_txns++;
          listener.on_aw(txn.id, txn.addr, txn.beats, vif.cycle);
        end else if (stall > 0) begin
          stall--;
        end

        // With an ID held, AWREADY rises only for a waiting address of another
        // ID, and never right after a handshake, whose AWID is no longer current.
        if (hold_aw.or() != 0)
          vif.awready <= (stall == 0) && !taken && vif.awvalid === 1'b1 && !hold_aw[vif.awid];
        else vif.awready <= (stall == 0);
        pair_writes();
      end
    endtask

    // -------------------------------------------------------------------------
    // Write data
    // -------------------------------------------------------------------------
    task w_proc();
      int gap = 0;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          vif.wready <= 1'b0;
          continue;
        end
        if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
          axi_beat_t beat;
          beat.data = vif.wdata;
          beat.strb = vif.wstrb;
          beat.last = vif.wlast;
          w_cur.push_back(beat);
          if (beat.last) begin
            w_bursts.push_back(w_cur);
            w_cur.delete();
            gap = draw_gap();
            if (replay && w_draw.size() > 0) begin
              void'(w_draw.pop_front());
              void'(w_gap.pop_front());
            end else if (replay) begin
              w_ahead++;
            end
          end
        end
        // In replay mode the state advances only while WVALID is high, so idle
        // cycles between bursts draw nothing.
        if (!replay) vif.wready <= ($urandom_range(99, 0) >= gap);
        else if (vif.wvalid === 1'b1 && w_draw.size() > 0)
          vif.wready <= (int'(next_draw(w_draw[0]) % 100) >= w_gap[0]);
        else if (vif.wvalid === 1'b1) vif.wready <= 1'b1;
      end
    endtask

    function void pair_writes();
      while (aw_q.size() > 0 && w_bursts.size() > 0) begin
        axi_txn_t  txn   = aw_q.pop_front();
        axi_beat_t beats[$];
        beats = w_bursts.pop_front();
        if (beats.size() != txn.beats)
          tb_error($sformatf("AXI write id %0d addr 0x%08h: %0d beats with WLAST, AWLEN gives %0d",
                             txn.id, txn.addr, beats.size(), txn.beats));
        foreach (beats[k]) begin
          bit [31:0] base = {txn.addr[31:4], 4'h0} + 16 * k;
          for (int i = 0; i < 16; i++) begin
            if (!beats[k].strb[i]) continue;
            if (check_windows && !window_ok(base + i))
              tb_error($sformatf("AXI write id %0d strobes byte 0x%08h outside any buffer",
                                 txn.id, base + i));
            if (txn.resp == RESP_OKAY) mem[base + i] = beats[k].data[8*i +: 8];
          end
        end
        txn.ready_cycle = vif.cycle + b_latency;
        b_q[txn.id].push_back(txn);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Write response, reordered across IDs
    // -------------------------------------------------------------------------
    task b_proc();
      bit       active = 0;
      axi_txn_t cur;
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          active = 0;
          vif.bvalid <= 1'b0;
          continue;
        end
        if (vif.bvalid === 1'b1) begin
          if (vif.bready !== 1'b1) continue;
          foreach (wr_open[i]) begin
            if (wr_open[i].id == cur.id) begin
              wr_open.delete(i);
              break;
            end
          end
          listener.on_b(cur.id, cur.addr, cur.beats, cur.resp, vif.cycle);
          active = 0;
        end
        if (!active) begin
          int          candidates[$];
          int unsigned ranks[$];
          for (int id = 0; id < 16; id++)
            if (b_q[id].size() > 0 && b_q[id][0].ready_cycle <= vif.cycle && !hold_b[id]) begin
              candidates.push_back(id);
              ranks.push_back(b_q[id][0].rank);
            end
          if (candidates.size() > 0) begin
            int pick = pick_candidate(ranks);
            cur    = b_q[candidates[pick]].pop_front();
            active = 1;
          end
        end
        if (active && (replay ? int'(next_draw(cur.draw_state) % 100) : $urandom_range(99, 0)) >=
                      gap_pct_max / 2) begin
          vif.bvalid <= 1'b1;
          vif.bid    <= cur.id[3:0];
          vif.bresp  <= cur.resp;
        end else begin
          vif.bvalid <= 1'b0;
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Protocol monitor
    // -------------------------------------------------------------------------
    function void check_addr(string channel, int id, bit [31:0] addr, bit [7:0] len,
                             bit [2:0] size, bit [1:0] burst, bit [3:0] cache, bit [2:0] prot);
      int unsigned first = {addr[11:4], 4'h0};
      if (burst != 2'b01)
        tb_error($sformatf("AXI %s id %0d addr 0x%08h: burst %0d is not INCR", channel, id,
                           addr, burst));
      if (size != 3'd4)
        tb_error($sformatf("AXI %s id %0d addr 0x%08h: size %0d is not 16 bytes", channel, id,
                           addr, size));
      if (len > 8'd15)
        tb_error($sformatf("AXI %s id %0d addr 0x%08h: %0d beats exceed 16", channel, id, addr,
                           len + 1));
      if (first + 16 * (len + 1) > 4096)
        tb_error($sformatf("AXI %s id %0d addr 0x%08h len %0d crosses 4 KB", channel, id, addr,
                           len));
      if (cache != 0 || prot != 0)
        tb_error($sformatf("AXI %s id %0d addr 0x%08h: cache %0d prot %0d are not 0", channel, id,
                           addr, cache, prot));
    endfunction

    task monitor_proc();
      bit        ar_wait = 0;
      bit        aw_wait = 0;
      bit        w_wait  = 0;
      bit [31:0] ar_addr_hold;
      bit [31:0] aw_addr_hold;
      // The first edge is skipped because a synchronous reset has not acted before it.
      @(posedge vif.clk);
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          if (vif.arvalid !== 1'b0 || vif.awvalid !== 1'b0 || vif.wvalid !== 1'b0)
            tb_error("AXI valid asserted while reset is asserted");
          if (vif.rready !== 1'b0 || vif.bready !== 1'b0)
            tb_error("AXI RREADY or BREADY asserted while reset is asserted");
          ar_wait = 0;
          aw_wait = 0;
          w_wait  = 0;
          continue;
        end

        // stability of pending requests
        if (ar_wait && (vif.arvalid !== 1'b1 || vif.araddr !== ar_addr_hold))
          tb_error("AXI ARVALID dropped or ARADDR changed before ARREADY");
        if (aw_wait && (vif.awvalid !== 1'b1 || vif.awaddr !== aw_addr_hold))
          tb_error("AXI AWVALID dropped or AWADDR changed before AWREADY");
        if (w_wait && vif.wvalid !== 1'b1) tb_error("AXI WVALID dropped before WREADY");
        ar_wait      = (vif.arvalid === 1'b1 && vif.arready !== 1'b1);
        aw_wait      = (vif.awvalid === 1'b1 && vif.awready !== 1'b1);
        w_wait       = (vif.wvalid === 1'b1 && vif.wready !== 1'b1);
        ar_addr_hold = vif.araddr;
        aw_addr_hold = vif.awaddr;

        // Outstanding limits at the port. A read is outstanding from its AR
        // handshake to its last R beat and a write from AW to its B handshake,
        // and a last beat or a response in the same cycle as the new handshake
        // does not free its place.
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1 && rd_outstanding >= rd_limit) begin
          rd_over++;
          tb_error($sformatf("AXI AR id %0d addr 0x%08h len %0d at cycle %0d with %0d reads outstanding:%s",
                             vif.arid, vif.araddr, vif.arlen + 1, vif.cycle, rd_outstanding,
                             id_mix(rd_outstanding_id)));
        end
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1 && wr_outstanding >= wr_limit) begin
          wr_over++;
          tb_error($sformatf("AXI AW id %0d addr 0x%08h len %0d at cycle %0d with %0d writes outstanding:%s",
                             vif.awid, vif.awaddr, vif.awlen + 1, vif.cycle, wr_outstanding,
                             id_mix(wr_outstanding_id)));
        end

        // read side
        if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
          check_addr("AR", vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arcache,
                     vif.arprot);
          rd_outstanding++;
          rd_outstanding_id[vif.arid]++;
          if (rd_outstanding > rd_outstanding_max) begin
            rd_outstanding_max = rd_outstanding;
            rd_peak_id         = rd_outstanding_id;
          end
        end
        if (vif.rvalid === 1'b1 && vif.rready === 1'b1 && vif.rlast === 1'b1) begin
          rd_outstanding--;
          if (rd_outstanding_id[vif.rid] > 0) rd_outstanding_id[vif.rid]--;
        end

        // write side
        if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
          check_addr("AW", vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awcache,
                     vif.awprot);
          if (vif.awaddr[3:0] != 0)
            tb_error($sformatf("AXI AW id %0d addr 0x%08h is not 16-byte aligned", vif.awid,
                               vif.awaddr));
          wr_outstanding++;
          wr_outstanding_id[vif.awid]++;
          if (wr_outstanding > wr_outstanding_max) begin
            wr_outstanding_max = wr_outstanding;
            wr_peak_id         = wr_outstanding_id;
          end
        end
        if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
          wr_outstanding--;
          if (wr_outstanding_id[vif.bid] > 0) wr_outstanding_id[vif.bid]--;
        end
        if (rd_outstanding >= 16) rd_full_cycles++;
        if (wr_outstanding >= 8) wr_full_cycles++;
      end
    endtask
  endclass

  // ===========================================================================
  // AWGN LLR source
  // ===========================================================================
  class mrn_tb_llr_src;
    static function real gauss();
      real u1 = (real'($urandom) + 1.0) / 4294967297.0;
      real u2 = (real'($urandom) + 1.0) / 4294967297.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    static function byte sat8(real value);
      longint rounded = (value >= 0.0) ? longint'(value + 0.5) : -longint'(-value + 0.5);
      if (rounded > 127) return 8'sd127;
      if (rounded < -128) return -8'sd128;
      return byte'(rounded);
    endfunction

    static function bit get_bit(const ref byte unsigned bits[0:1023], int index);
      return bits[index / 8][index % 8];
    endfunction

    // QPSK, one bit on each of I and Q, Es = 1
    static function void awgn(const ref byte unsigned codeword[0:1023], int e_len,
                              real es_n0_db, real scale, ref byte llr[0:8191]);
      real n0    = 10.0 ** (-es_n0_db / 10.0);
      real sigma = $sqrt(n0 / 2.0);
      real amp   = 0.7071067811865476;
      for (int i = 0; i < e_len; i++) begin
        real x = get_bit(codeword, i) ? -amp : amp;
        real y = x + sigma * gauss();
        llr[i] = sat8(scale * 4.0 * amp * y / n0);
      end
    endfunction

    static function void noiseless(const ref byte unsigned codeword[0:1023], int e_len,
                                   int magnitude, ref byte llr[0:8191]);
      for (int i = 0; i < e_len; i++)
        llr[i] = get_bit(codeword, i) ? byte'(-magnitude) : byte'(magnitude);
    endfunction

    static function void plant_zeros(int e_len, int count, ref byte llr[0:8191]);
      for (int i = 0; i < count; i++) llr[$urandom_range(e_len - 1, 0)] = 0;
    endfunction
  endclass

  // ===========================================================================
  // Job
  // ===========================================================================
  class mrn_tb_job;
    // descriptor
    int        q;
    int        idx;
    int        op;
    int        a_len;
    int        e_len;
    bit [15:0] tag;
    bit [15:0] rnti;
    bit        comb_first;
    bit        comb_last;
    int        comb_buf;
    bit [31:0] in_addr;
    bit [31:0] out_addr;
    int        in_offset = -1;
    bit        misalign_out;

    // data
    byte unsigned payload[0:1023];
    byte          llr[0:8191];
    bit [15:0]    enc_rnti;

    // expectations set by the test
    int        exp_bad_rule;
    bit        exp_axi_err;
    bit        abort_ok;
    bit        must_abort;
    bit        no_record;

    // filled in by the scoreboard
    bit          fetched;
    bit          desc_err;
    int unsigned capture_cycle;
    bit [15:0]   cap_ctx;
    bit [15:0]   cap_gen;
    int          done_count;
    int          status_seen;
    int unsigned cycles_seen;
    int unsigned metric_seen;
    int unsigned done_cycle;

    // A new job with the same descriptor fields and data, for replayed runs
    function mrn_tb_job clone();
      mrn_tb_job job = new();
      job.q          = q;
      job.op         = op;
      job.a_len      = a_len;
      job.e_len      = e_len;
      job.tag        = tag;
      job.rnti       = rnti;
      job.enc_rnti   = enc_rnti;
      job.comb_buf   = comb_buf;
      job.comb_first = comb_first;
      job.comb_last  = comb_last;
      job.in_offset  = in_offset;
      job.payload    = payload;
      job.llr        = llr;
      return job;
    endfunction

    function int in_bytes();
      return op_decode(op) ? e_len : (a_len + 7) / 8;
    endfunction

    function int out_bytes();
      return op_decode(op) ? (a_len + 7) / 8 : (e_len + 7) / 8;
    endfunction

    function void descriptor(ref bit [7:0] bytes[32]);
      bit [31:0] words[8];
      foreach (words[i]) words[i] = '0;
      words[0][3:0]   = op[3:0];
      words[0][8]     = comb_first;
      words[0][9]     = comb_last;
      words[0][21:16] = comb_buf[5:0];
      words[1][15:0]  = tag;
      words[1][31:16] = rnti;
      words[2][10:0]  = a_len[10:0];
      words[2][29:16] = e_len[13:0];
      words[4]        = in_addr;
      words[5]        = out_addr;
      for (int w = 0; w < 8; w++)
        for (int b = 0; b < 4; b++) bytes[4*w + b] = words[w][8*b +: 8];
    endfunction

    function string name();
      return $sformatf("q%0d idx %0d tag 0x%04h op %0d A %0d E %0d", q, idx, tag, op, a_len,
                       e_len);
    endfunction
  endclass

  // ===========================================================================
  // Job generator
  // ===========================================================================
  class mrn_tb_jobgen;
    bit [15:0] next_tag = 16'h0100;

    function mrn_tb_job make(int op, int a_len, int e_len);
      mrn_tb_job job = new();
      job.op       = op;
      job.a_len    = a_len;
      job.e_len    = e_len;
      job.tag      = next_tag++;
      job.rnti     = 16'($urandom);
      job.enc_rnti = job.rnti;
      job.comb_buf = 0;
      foreach (job.payload[i]) job.payload[i] = (i < (a_len + 7) / 8) ? 8'($urandom) : 8'h00;
      if (a_len % 8 != 0) job.payload[a_len / 8] &= 8'((1 << (a_len % 8)) - 1);
      return job;
    endfunction

    // E in [lo, hi] clipped to what the operation allows
    function int pick_e(int op, int a_len, int lo, int hi);
      int k_len = a_len + crc_len(op, a_len) + npc_of(op, a_len);
      if (lo < k_len) lo = k_len;
      if (op_uci(op) && a_len >= 360 && hi > 1087) hi = 1087;
      if (hi > 8192) hi = 8192;
      if (hi < lo) hi = lo;
      return $urandom_range(hi, lo);
    endfunction

    function mrn_tb_job random_op(int op, int e_max = 2048);
      int a_len;
      int e_len;
      case (op)
        OP_ENC_BCH: begin
          a_len = 32;
          e_len = 864;
        end
        OP_ENC_DCI, OP_DEC_DCI: begin
          a_len = $urandom_range(140, 12);
          e_len = pick_e(op, a_len, 0, e_max);
        end
        default: begin
          a_len = ($urandom_range(3, 0) == 0) ? $urandom_range(19, 12) : $urandom_range(300, 20);
          e_len = pick_e(op, a_len, 0, e_max);
        end
      endcase
      return make(op, a_len, e_len);
    endfunction
  endclass

endpackage
