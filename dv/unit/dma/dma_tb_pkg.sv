// =============================================================================
// dma_tb_pkg.sv
// Memory model, AXI slave and client agents for mrn_dma
// =============================================================================

package dma_tb_pkg;
  import mrn_pkg::*;

  // ===========================================================================
  // Memory map of the testbench
  // ===========================================================================
  localparam int unsigned MEM_BYTES = 32'h0008_0000;
  localparam int unsigned PAGE      = 4096;
  localparam int unsigned PAGES     = MEM_BYTES / PAGE;
  localparam int unsigned RD_BASE   = 32'h0000_0000;
  localparam int unsigned RD_SIZE   = 32'h0002_0000;
  localparam int unsigned WR_BASE   = 32'h0002_0000;
  localparam int unsigned WR_SIZE   = 32'h0001_0000;
  localparam int unsigned IDS       = 1 << AXI_ID_W;

  // AXI limits of the interface specification
  localparam int unsigned RD_LIMIT    = 16;
  localparam int unsigned WR_LIMIT    = 8;
  localparam int unsigned BURST_LIMIT = 16;

  localparam logic [1:0] RESP_OKAY   = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // ===========================================================================
  // Memory array with error pages
  // ===========================================================================
  class dma_mem;
    bit [7:0] data [];
    bit [1:0] page_resp [];

    function new();
      data      = new[MEM_BYTES];
      page_resp = new[PAGES];
      foreach (data[i]) data[i] = 8'($urandom);
    endfunction

    // Error pages are drawn anew for each phase, in the read region and in
    // each client's write region. The completion client writes little, so its
    // first error page is the second page of its region.
    function void draw_errors(int unsigned read_pages, int unsigned write_pages);
      foreach (page_resp[i]) page_resp[i] = RESP_OKAY;
      for (int unsigned k = 0; k < read_pages; k++) begin
        page_resp[pick(RD_BASE / PAGE, (RD_BASE + RD_SIZE) / PAGE - 1)] =
          chance(50) ? RESP_SLVERR : RESP_DECERR;
      end
      for (int unsigned c = 0; c < NUM_WR; c++) begin
        int unsigned first;
        first = (WR_BASE + c * WR_SIZE) / PAGE;
        page_resp[(c == WR_CPL) ? first + 1 : pick(first, first + WR_SIZE / PAGE - 1)] =
          chance(50) ? RESP_SLVERR : RESP_DECERR;
        for (int unsigned k = 1; k < write_pages; k++) begin
          page_resp[pick(first, first + WR_SIZE / PAGE - 1)] =
            chance(50) ? RESP_SLVERR : RESP_DECERR;
        end
      end
    endfunction

    function bit [1:0] resp(int unsigned addr);
      return page_resp[(addr % MEM_BYTES) / PAGE];
    endfunction

    function bit [AXI_DATA_W-1:0] word(int unsigned addr);
      bit [AXI_DATA_W-1:0] value;
      for (int unsigned b = 0; b < BEAT_BYTES; b++) value[8*b+:8] = data[(addr + b) % MEM_BYTES];
      return value;
    endfunction
  endclass

  // ===========================================================================
  // AXI slave with random latency, backpressure and reordering across IDs
  // ===========================================================================
  class axi_burst;
    int unsigned addr;
    int unsigned beats;
    int unsigned id;
    int unsigned due;
    int unsigned gap_pct;
  endclass

  class axi_slave;
    virtual dma_axi_if vif;
    dma_mem            mem;

    int unsigned now;
    int unsigned lat_min;
    int unsigned lat_max;
    int unsigned ready_wait_max;
    int unsigned gap_max;

    axi_burst    rd_q [IDS][$];
    int unsigned r_beat [IDS];
    bit          r_busy;
    int unsigned r_id;

    axi_burst    aw_q [$];
    int unsigned w_beat;
    axi_burst    b_q [IDS][$];
    bit          b_busy;
    int unsigned b_id;

    bit          ar_drawn;
    int unsigned ar_wait;
    bit          aw_drawn;
    int unsigned aw_wait;

    err_entry_t  expected_err [$];

    int unsigned reads;
    int unsigned writes;
    int unsigned read_errors;
    int unsigned write_errors;
    int unsigned max_rd_out;
    int unsigned max_wr_out;
    int unsigned phase_rd_out;
    int unsigned rd_out;
    int unsigned wr_out;

    function new(virtual dma_axi_if vif, dma_mem mem);
      this.vif = vif;
      this.mem = mem;
      configure(0, 20, 3, 30);
      drop();
    endfunction

    function void configure(int unsigned lat_min, int unsigned lat_max,
                            int unsigned ready_wait_max, int unsigned gap_max);
      this.lat_min        = lat_min;
      this.lat_max        = lat_max;
      this.ready_wait_max = ready_wait_max;
      this.gap_max        = gap_max;
    endfunction

    // transactions in flight are lost with the reset
    function void drop();
      for (int unsigned id = 0; id < IDS; id++) begin
        rd_q[id].delete();
        b_q[id].delete();
        r_beat[id] = 0;
      end
      aw_q.delete();
      expected_err.delete();
      w_beat   = 0;
      r_busy   = 0;
      b_busy   = 0;
      ar_drawn = 0;
      aw_drawn = 0;
      rd_out   = 0;
      wr_out   = 0;
    endfunction

    function axi_burst new_burst(int unsigned addr, int unsigned len, int unsigned id);
      axi_burst burst;
      burst         = new();
      burst.addr    = addr;
      burst.beats   = len + 1;
      burst.id      = id;
      burst.due     = now + pick(lat_min, lat_max);
      burst.gap_pct = pick(0, gap_max);
      return burst;
    endfunction

    // An address burst must stay inside its 4 KB page and 16 beats.
    function void check_shape(string channel, int unsigned addr, int unsigned len);
      if (len >= BURST_LIMIT || addr / PAGE != (addr + BEAT_BYTES * len) / PAGE) begin
        $error("dma tb: %s burst at 0x%0h of %0d beats", channel, addr, len + 1);
      end
    endfunction

    // A transaction counts from its address handshake until its last beat
    // or response has been taken, so an RLAST or B in the cycle of the
    // handshake does not make room for it.
    function void sample();
      if (vif.arvalid && vif.arready) begin
        rd_q[vif.arid].push_back(new_burst(vif.araddr, vif.arlen, vif.arid));
        ar_drawn = 0;
        check_shape("AR", vif.araddr, vif.arlen);
        rd_out++;
        if (rd_out > max_rd_out) max_rd_out = rd_out;
        if (rd_out > phase_rd_out) phase_rd_out = rd_out;
        if (rd_out > RD_LIMIT) begin
          $error("dma tb: AR handshake on ID %0d makes %0d reads outstanding, limit %0d",
                 vif.arid, rd_out, RD_LIMIT);
        end
      end

      if (vif.rvalid && vif.rready) begin
        axi_burst head;
        head = rd_q[r_id][0];
        r_beat[r_id]++;
        if (r_beat[r_id] == head.beats) begin
          if (vif.rresp != RESP_OKAY) begin
            expected_err.push_back('{addr: head.addr, info: 16'(r_id), rsvd: '0, queue: '0,
                                     code: ERR_AXI_READ});
            read_errors++;
          end
          void'(rd_q[r_id].pop_front());
          r_beat[r_id] = 0;
          reads++;
          rd_out--;
        end
        r_busy = 0;
      end

      if (vif.awvalid && vif.awready) begin
        aw_q.push_back(new_burst(vif.awaddr, vif.awlen, vif.awid));
        aw_drawn = 0;
        check_shape("AW", vif.awaddr, vif.awlen);
        wr_out++;
        if (wr_out > max_wr_out) max_wr_out = wr_out;
        if (wr_out > WR_LIMIT) begin
          $error("dma tb: AW handshake on ID %0d makes %0d writes outstanding, limit %0d",
                 vif.awid, wr_out, WR_LIMIT);
        end
      end

      if (vif.wvalid && vif.wready) write_beat();

      if (vif.bvalid && vif.bready) begin
        axi_burst head;
        head = b_q[b_id].pop_front();
        if (vif.bresp != RESP_OKAY) begin
          expected_err.push_back('{addr: head.addr, info: 16'(b_id), rsvd: '0, queue: '0,
                                   code: (b_id == WR_CPL) ? ERR_CPL_WRITE : ERR_AXI_WRITE});
          write_errors++;
        end
        writes++;
        wr_out--;
        b_busy = 0;
      end

      now++;
    endfunction

    function void write_beat();
      axi_burst    head;
      int unsigned addr;
      if (aw_q.size() == 0) begin
        $error("dma tb: W beat without an accepted AW");
        return;
      end
      head = aw_q[0];
      addr = head.addr + BEAT_BYTES * w_beat;
      if (vif.wlast != (w_beat + 1 == head.beats)) begin
        $error("dma tb: WLAST %0b on beat %0d of a %0d-beat burst", vif.wlast, w_beat, head.beats);
      end
      if (mem.resp(head.addr) == RESP_OKAY) begin
        for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
          if (vif.wstrb[b]) mem.data[(addr + b) % MEM_BYTES] = vif.wdata[8*b+:8];
        end
      end
      w_beat++;
      if (w_beat == head.beats) begin
        head.due = now + pick(lat_min, lat_max);
        b_q[head.id].push_back(head);
        void'(aw_q.pop_front());
        w_beat = 0;
      end
    endfunction

    // random choice among IDs whose oldest transaction is due
    function bit choose(ref axi_burst queue_set [IDS][$], output int unsigned id);
      int unsigned ready [$];
      for (int unsigned i = 0; i < IDS; i++) begin
        if (queue_set[i].size() != 0 && queue_set[i][0].due <= now) ready.push_back(i);
      end
      if (ready.size() == 0) return 0;
      id = ready[pick(0, ready.size() - 1)];
      return !chance(queue_set[id][0].gap_pct);
    endfunction

    function void drive();
      // address channels, ready delay drawn per transaction
      if (vif.arvalid) begin
        if (!ar_drawn) begin
          ar_wait  = (ready_wait_max != 0 && chance(20)) ? pick(1, ready_wait_max) : 0;
          ar_drawn = 1;
        end
        vif.arready = (ar_wait == 0);
        if (ar_wait != 0) ar_wait--;
      end else begin
        vif.arready = chance(50);
      end

      if (vif.awvalid) begin
        if (!aw_drawn) begin
          aw_wait  = (ready_wait_max != 0 && chance(20)) ? pick(1, ready_wait_max) : 0;
          aw_drawn = 1;
        end
        vif.awready = (aw_wait == 0);
        if (aw_wait != 0) aw_wait--;
      end else begin
        vif.awready = chance(50);
      end

      vif.wready = (aw_q.size() == 0) ? chance(50) : !chance(aw_q[0].gap_pct);

      // read data, interleaved beat by beat across IDs
      if (!r_busy) begin
        int unsigned id;
        if (choose(rd_q, id)) begin
          axi_burst head;
          head       = rd_q[id][0];
          r_busy     = 1;
          r_id       = id;
          vif.rvalid = 1;
          vif.rid    = AXI_ID_W'(id);
          vif.rdata  = mem.word(head.addr + BEAT_BYTES * r_beat[id]);
          vif.rresp  = mem.resp(head.addr);
          vif.rlast  = (r_beat[id] + 1 == head.beats);
        end else begin
          vif.rvalid = 0;
          vif.rid    = AXI_ID_W'($urandom);
          vif.rdata  = {4{$urandom}};
          vif.rlast  = 1'($urandom);
        end
      end

      // write responses
      if (!b_busy) begin
        int unsigned id;
        if (choose(b_q, id)) begin
          b_busy     = 1;
          b_id       = id;
          vif.bvalid = 1;
          vif.bid    = AXI_ID_W'(id);
          vif.bresp  = mem.resp(b_q[id][0].addr);
        end else begin
          vif.bvalid = 0;
          vif.bid    = AXI_ID_W'($urandom);
        end
      end
    endfunction

    function void quiet();
      vif.arready = 0;
      vif.awready = 0;
      vif.wready  = 0;
      vif.rvalid  = 0;
      vif.bvalid  = 0;
      vif.rid     = '0;
      vif.rdata   = '0;
      vif.rresp   = '0;
      vif.rlast   = 0;
      vif.bid     = '0;
      vif.bresp   = '0;
    endfunction

    function int unsigned pending();
      int unsigned count;
      count = aw_q.size();
      for (int unsigned id = 0; id < IDS; id++) count += rd_q[id].size() + b_q[id].size();
      return count;
    endfunction
  endclass

  // ===========================================================================
  // Read client: random requests, expected bytes from the memory array
  // ===========================================================================
  class rd_request;
    int unsigned addr;
    int unsigned len;
    int unsigned done;
    int unsigned start;
  endclass

  class rd_client;
    virtual mrn_rd_if vif;
    dma_mem           mem;
    int unsigned      id;

    rd_request   pending [$];
    rd_request   offer;
    int unsigned target;
    int unsigned issued;
    int unsigned completed;
    int unsigned beats;
    int unsigned err_beats;
    int unsigned ready_pct;
    int unsigned max_len;
    int unsigned now;
    int unsigned max_latency;
    int unsigned stall;
    rd_request   directed [$];
    bit          steady;
    int unsigned first_accept;
    int unsigned last_beat;

    function new(virtual mrn_rd_if vif, dma_mem mem, int unsigned id);
      this.vif = vif;
      this.mem = mem;
      this.id  = id;
      ready_pct = 100;
      drop();
    endfunction

    function void start(int unsigned target, int unsigned max_len);
      this.target  = target;
      this.max_len = max_len;
      max_latency  = 0;
      issued       = 0;
      completed    = 0;
    endfunction

    function void drop();
      pending.delete();
      offer = null;
      stall = 0;
    endfunction

    // one request of a fixed length, taken ahead of random ones
    function void add_directed(int unsigned addr, int unsigned len);
      rd_request request;
      request      = new();
      request.addr = addr;
      request.len  = len;
      directed.push_back(request);
      target++;
    endfunction

    function rd_request make();
      rd_request request;
      request = new();
      if (id == RD_DESC) begin
        request.len  = DESC_BYTES;
        request.addr = RD_BASE + DESC_BYTES * pick(0, RD_SIZE / DESC_BYTES - 1);
      end else begin
        case (pick(0, 9))
          0:       request.len = pick(1, 8192);
          1, 2, 3: request.len = pick(1, 48);
          default: request.len = pick(1, 1100);
        endcase
        if (request.len > max_len) request.len = pick(1, max_len);
        request.addr = RD_BASE + pick(0, RD_SIZE - request.len);
      end
      return request;
    endfunction

    function void sample();
      now++;
      if (vif.req_valid && vif.req_ready) begin
        if (issued == 0) first_accept = now;
        offer.start = now;
        pending.push_back(offer);
        offer = null;
        issued++;
      end
      if (vif.dat_valid && vif.dat_ready) check_beat();
    endfunction

    function void check_beat();
      rd_request   request;
      int unsigned left;
      int unsigned count;
      int unsigned first;
      bit          err;
      if (pending.size() == 0) begin
        $error("dma tb: read client %0d got data without a request", id);
        return;
      end
      request = pending[0];
      left    = request.len - request.done;
      count   = (left < BEAT_BYTES) ? left : BEAT_BYTES;
      first   = request.addr + request.done;
      err     = (mem.resp(first) != RESP_OKAY) || (mem.resp(first + count - 1) != RESP_OKAY);
      if (vif.dat_bytes != 5'(count) || vif.dat_last != (left <= BEAT_BYTES)
          || vif.dat_err != err) begin
        $error({"dma tb: read client %0d request 0x%0h+%0d byte %0d: ",
                "bytes %0d last %0b err %0b, expected %0d %0b %0b"},
               id, request.addr, request.len, request.done, vif.dat_bytes, vif.dat_last,
               vif.dat_err, count, left <= BEAT_BYTES, err);
      end
      for (int unsigned b = 0; b < count; b++) begin
        if (vif.dat_data[8*b+:8] != mem.data[(first + b) % MEM_BYTES]) begin
          $error("dma tb: read client %0d request 0x%0h+%0d byte %0d: 0x%02h, expected 0x%02h",
                 id, request.addr, request.len, request.done + b, vif.dat_data[8*b+:8],
                 mem.data[(first + b) % MEM_BYTES]);
          break;
        end
      end
      beats++;
      last_beat = now;
      if (err) err_beats++;
      request.done += count;
      if (request.done == request.len) begin
        void'(pending.pop_front());
        completed++;
        if (now - request.start > max_latency) max_latency = now - request.start;
        ready_pct = chance(30) ? 100 : pick(20, 100);
      end
    endfunction

    function void drive();
      if (offer == null && directed.size() != 0) offer = directed.pop_front();
      if (offer == null && issued < target && chance(id == RD_DESC ? 40 : 15)) offer = make();
      vif.req_valid = (offer != null);
      vif.req_addr  = (offer != null) ? offer.addr : $urandom;
      vif.req_len   = (offer != null) ? 16'(offer.len) : 16'd32;
      // Now and then a client stops taking data for a long while, which must
      // not hold up the others.
      if (stall != 0) stall--;
      else if (id != RD_DESC && !steady && $urandom_range(999, 0) < 2) stall = pick(50, 400);
      vif.dat_ready = (id == RD_DESC || steady) ? 1'b1 : (stall == 0 && chance(ready_pct));
    endfunction

    function void quiet();
      vif.req_valid = 0;
      vif.req_addr  = '0;
      vif.req_len   = 16'd32;
      vif.dat_ready = 0;
    endfunction

    function bit idle();
      return issued == target && pending.size() == 0;
    endfunction
  endclass

  // ===========================================================================
  // Write client: random requests and strobes into its own region
  // ===========================================================================
  class wr_request;
    int unsigned         addr;
    int unsigned         beats;
    bit [AXI_DATA_W-1:0] data [];
    bit [AXI_STRB_W-1:0] strb [];
    bit [7:0]            image [];
    bit                  err;
  endclass

  class wr_client;
    virtual mrn_wr_if vif;
    dma_mem           mem;
    int unsigned      id;

    wr_request   to_send [$];
    wr_request   waiting [$];
    wr_request   offer;
    int unsigned beat;
    bit          dat_on;
    int unsigned next_addr;
    int unsigned target;
    int unsigned issued;
    int unsigned completed;
    int unsigned err_rsps;
    int unsigned max_beats;
    int unsigned valid_pct;

    function new(virtual mrn_wr_if vif, dma_mem mem, int unsigned id);
      this.vif  = vif;
      this.mem  = mem;
      this.id   = id;
      next_addr = WR_BASE + id * WR_SIZE;
      valid_pct = 80;
      drop();
    endfunction

    function void start(int unsigned target, int unsigned max_beats);
      this.target    = target;
      this.max_beats = max_beats;
      issued         = 0;
      completed      = 0;
    endfunction

    function void drop();
      to_send.delete();
      waiting.delete();
      offer  = null;
      beat   = 0;
      dat_on = 0;
    endfunction

    // Each request takes fresh bytes of the region, so its expected image is
    // the memory as it stands now merged with the strobed data.
    function wr_request make();
      wr_request   request;
      int unsigned bytes;
      int unsigned base;
      request       = new();
      request.beats = (id == WR_CPL) ? 1 : (chance(20) ? pick(1, 300) : pick(1, 40));
      if (request.beats > max_beats) request.beats = pick(1, max_beats);
      bytes         = request.beats * BEAT_BYTES;
      base          = WR_BASE + id * WR_SIZE;
      if (next_addr + bytes > base + WR_SIZE) next_addr = base;
      request.addr  = next_addr;
      next_addr    += bytes + BEAT_BYTES * pick(0, (id == WR_CPL) ? 15 : 3);
      request.data  = new[request.beats];
      request.strb  = new[request.beats];
      request.image = new[bytes];
      request.err   = 0;
      for (int unsigned k = 0; k < request.beats; k++) begin
        request.data[k] = {$urandom, $urandom, $urandom, $urandom};
        request.strb[k] = chance(70) ? '1 : AXI_STRB_W'($urandom);
        for (int unsigned b = 0; b < BEAT_BYTES; b++) begin
          request.image[k*BEAT_BYTES+b] = request.strb[k][b] ? request.data[k][8*b+:8]
                                        : mem.data[request.addr + k*BEAT_BYTES + b];
        end
        if (mem.resp(request.addr + k * BEAT_BYTES) != RESP_OKAY) request.err = 1;
      end
      return request;
    endfunction

    function void sample();
      if (vif.req_valid && vif.req_ready) begin
        to_send.push_back(offer);
        waiting.push_back(offer);
        offer = null;
        issued++;
      end
      if (vif.dat_valid && vif.dat_ready) begin
        dat_on = 0;
        beat++;
        if (beat == to_send[0].beats) begin
          void'(to_send.pop_front());
          beat = 0;
        end
      end
      if (vif.rsp_valid) check_rsp();
    endfunction

    function void check_rsp();
      wr_request request;
      if (waiting.size() == 0) begin
        $error("dma tb: write client %0d got a response without a request", id);
        return;
      end
      request = waiting.pop_front();
      if (vif.rsp_err != request.err) begin
        $error("dma tb: write client %0d request 0x%0h x%0d: rsp_err %0b, expected %0b",
               id, request.addr, request.beats, vif.rsp_err, request.err);
      end
      for (int unsigned i = 0; i < request.beats * BEAT_BYTES; i++) begin
        int unsigned addr;
        addr = request.addr + i;
        if (mem.resp(addr) == RESP_OKAY && mem.data[addr] != request.image[i]) begin
          $error("dma tb: write client %0d request 0x%0h x%0d: byte 0x%0h is 0x%02h, not 0x%02h",
                 id, request.addr, request.beats, addr, mem.data[addr], request.image[i]);
          break;
        end
      end
      if (request.err) err_rsps++;
      completed++;
      if (chance(30)) valid_pct = pick(30, 100);
    endfunction

    function void drive();
      if (offer == null && issued < target && issued - completed < 4 && chance(10)) offer = make();
      vif.req_valid = (offer != null);
      vif.req_addr  = (offer != null) ? offer.addr : $urandom;
      vif.req_beats = (offer != null) ? 11'(offer.beats) : 11'd1;

      if (to_send.size() != 0 && !dat_on) dat_on = chance(valid_pct);
      vif.dat_valid = dat_on;
      if (to_send.size() != 0) begin
        vif.dat_data = to_send[0].data[beat];
        vif.dat_strb = to_send[0].strb[beat];
        vif.dat_last = (beat + 1 == to_send[0].beats);
      end else begin
        vif.dat_data = {4{$urandom}};
        vif.dat_strb = AXI_STRB_W'($urandom);
        vif.dat_last = 1'($urandom);
      end
    endfunction

    function void quiet();
      vif.req_valid = 0;
      vif.req_addr  = '0;
      vif.req_beats = 11'd1;
      vif.dat_valid = 0;
      vif.dat_data  = '0;
      vif.dat_strb  = '0;
      vif.dat_last  = 0;
    endfunction

    function bit idle();
      return issued == target && waiting.size() == 0;
    endfunction
  endclass

  // ===========================================================================
  // Error log monitor
  // ===========================================================================
  class err_monitor;
    virtual mrn_err_if vif;
    axi_slave          slave;
    int unsigned       entries;

    function new(virtual mrn_err_if vif, axi_slave slave);
      this.vif   = vif;
      this.slave = slave;
    endfunction

    function void sample();
      if (vif.valid) begin
        int found [$];
        entries++;
        found = slave.expected_err.find_first_index(e) with (e == vif.entry);
        if (found.size() == 0) begin
          $error("dma tb: unexpected error log entry code %0d addr 0x%0h info 0x%0h",
                 vif.entry.code, vif.entry.addr, vif.entry.info);
        end else begin
          slave.expected_err.delete(found[0]);
        end
      end
    endfunction
  endclass

endpackage
