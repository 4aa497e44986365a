// =============================================================================
// tb_enc.sv
// Construction and encoder chain test against the model
// =============================================================================

module tb_enc;

  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
  import mrn_cons_tb_pkg::*;

  localparam int RANDOM_JOBS = 300;
  localparam int RATE_JOBS = 40;
  localparam int TIMEOUT = 3_000_000;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  int              ready_percent;
  int              latency;
  int              error_percent;

  mrn_job_if job ();
  mrn_code_if enc_job ();
  mrn_tbl_if enc_tbl ();
  mrn_code_if rrec_job ();
  mrn_tbl_if eng_tbl[NUM_ENGINES] ();
  mrn_rd_if rd ();
  mrn_wr_if wr ();
  mrn_rpt_if rpt ();
  mrn_ctl_if ctl ();

  cons_gen gen;

  // Expected reports in order
  typedef struct {
    job_t         job;
    int           valid;
    bit           rd_err;
    bit           wr_err;
    bit           rsp_seen;
    bit           checked;
    bit           read_done;
    byte unsigned codeword[0:1023];
  } expect_t;

  expect_t expect_q       [$];
  longint  enter_q        [$];
  int      late_checked;
  int      errors;
  int      reports;
  int      codewords;
  longint  last_report;
  longint  interval_sum;
  int      interval_count;
  bit      measuring;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  assign ctl.abort_q = '0;

  // ---------------------------------------------------------------------------
  // DUT chain
  // ---------------------------------------------------------------------------
  mrn_cons u_cons (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .job     (job),
      .enc_job (enc_job),
      .enc_tbl (enc_tbl),
      .rrec_job(rrec_job),
      .eng_tbl (eng_tbl)
  );

  mrn_enc u_enc (
      .clk_i (clk),
      .rst_ni(rst_n),
      .job   (enc_job),
      .tbl   (enc_tbl),
      .rd    (rd),
      .wr    (wr),
      .rpt   (rpt),
      .ctl   (ctl)
  );

  assign rrec_job.ready = 1'b1;
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_eng
    assign eng_tbl[e].ready = 1'b1;
  end

  function automatic logic draw(int percent);
    return ($urandom_range(0, 99) < percent);
  endfunction

  function automatic byte unsigned mem_byte(logic [31:0] addr);
    return 8'((addr * 32'd131) ^ (addr >> 7) ^ 32'h5A);
  endfunction

  // ---------------------------------------------------------------------------
  // Payload read model: fixed latency, one beat a cycle when ready
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0]     addr;
    int              len;
    longint unsigned due;
    bit              err;
  } read_t;

  read_t read_q [$];
  int    read_offset;

  assign rd.req_ready = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_q.delete();
      read_offset = 0;
      rd.dat_valid <= 1'b0;
    end else begin
      if (rd.req_valid && rd.req_ready) begin
        read_t item;
        item.addr = rd.req_addr;
        item.len  = int'(rd.req_len);
        item.due  = cycle + longint'(latency);
        item.err  = draw(error_percent);
        read_q.push_back(item);
      end
      if (rd.dat_valid && rd.dat_ready) begin
        read_offset += 16;
        if (rd.dat_last) begin
          void'(read_q.pop_front());
          read_offset = 0;
        end
      end
      rd.dat_valid <= 1'b0;
      if (read_q.size() != 0 && read_q[0].due <= cycle && draw(ready_percent)) begin
        int remain;
        remain = read_q[0].len - read_offset;
        rd.dat_valid <= 1'b1;
        rd.dat_bytes <= 5'((remain >= 16) ? 16 : remain);
        rd.dat_last  <= (remain <= 16);
        rd.dat_err   <= read_q[0].err;
        for (int b = 0; b < 16; b++) begin
          rd.dat_data[8*b+:8] <= (b < remain) ? mem_byte(read_q[0].addr + 32'(read_offset + b)) :
              8'h00;
        end
      end
    end
  end

  // The read model does not hold a refused beat, so every beat offered
  // must be taken
  always @(posedge clk) begin
    if (rst_n && rd.dat_valid && !rd.dat_ready) begin
      errors++;
      $error("tb_enc: encoder refused a read beat, the read model does not hold beats");
    end
  end

  // ---------------------------------------------------------------------------
  // Codeword write model
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int          beats;
  } write_t;

  write_t          write_q    [     $];
  byte unsigned    written    [0:1023];
  bit              strobed    [0:1023];
  int              write_beat;
  longint unsigned rsp_due    [     $];
  bit              rsp_err    [     $];

  always @(posedge clk) begin
    if (!rst_n) begin
      write_q.delete();
      rsp_due.delete();
      rsp_err.delete();
      write_beat = 0;
      wr.req_ready <= 1'b0;
      wr.dat_ready <= 1'b0;
      wr.rsp_valid <= 1'b0;
      wr.rsp_err   <= 1'b0;
    end else begin
      if (wr.req_valid && wr.req_ready) begin
        write_t item;
        item.addr  = wr.req_addr;
        item.beats = int'(wr.req_beats);
        write_q.push_back(item);
        foreach (strobed[i]) strobed[i] = 1'b0;
      end
      if (wr.dat_valid && wr.dat_ready) begin
        for (int b = 0; b < 16; b++) begin
          if (wr.dat_strb[b]) begin
            written[16*write_beat+b] = wr.dat_data[8*b+:8];
            strobed[16*write_beat+b] = 1'b1;
          end
        end
        write_beat++;
        if (wr.dat_last) begin
          if (write_q.size() == 0 || write_beat != write_q[0].beats) begin
            errors++;
            $error("tb_enc: write of %0d beats ended at beat %0d",
                   write_q.size() ? write_q[0].beats : -1, write_beat);
          end
          check_codeword();
          write_beat = 0;
          rsp_due.push_back(cycle + longint'(latency));
          rsp_err.push_back(draw(error_percent));
        end
      end
      wr.req_ready <= draw(ready_percent);
      wr.dat_ready <= draw(ready_percent);
      wr.rsp_valid <= 1'b0;
      if (rsp_due.size() != 0 && rsp_due[0] <= cycle) begin
        wr.rsp_valid <= 1'b1;
        wr.rsp_err   <= rsp_err[0];
        // Tell the report check about a write error
        foreach (expect_q[i]) begin
          if (expect_q[i].valid != 0 && !expect_q[i].rd_err && !expect_q[i].wr_err &&
              !expect_q[i].rsp_seen) begin
            expect_q[i].wr_err   = rsp_err[0];
            expect_q[i].rsp_seen = 1'b1;
            break;
          end
        end
        void'(rsp_due.pop_front());
        void'(rsp_err.pop_front());
      end
    end
  end

  function automatic void check_codeword();
    int e_len;
    int index;
    if (expect_q.size() == 0) begin
      errors++;
      $error("tb_enc: codeword with no job");
      return;
    end
    // The write belongs to the oldest job still expecting one
    index = -1;
    foreach (expect_q[i]) begin
      if (expect_q[i].valid != 0 && !expect_q[i].rd_err && !expect_q[i].checked) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      errors++;
      $error("tb_enc: codeword for a job that writes none");
      return;
    end
    expect_q[index].checked = 1'b1;
    codewords++;
    e_len = int'(expect_q[index].job.e_len);
    if (write_q.size() == 0 || write_q[0].addr != expect_q[index].job.out_addr) begin
      errors++;
      $error("tb_enc: tag %0d write address", expect_q[index].job.tag);
    end
    if (write_q.size() != 0) void'(write_q.pop_front());
    for (int b = 0; b < 1024; b++) begin
      if (strobed[b] != (b < (e_len + 7) / 8)) begin
        errors++;
        $error("tb_enc: tag %0d strobe of byte %0d", expect_q[index].job.tag, b);
        break;
      end
      if (b < (e_len + 7) / 8 && written[b] != expect_q[index].codeword[b]) begin
        errors++;
        $error("tb_enc: tag %0d op %0d A %0d E %0d byte %0d: %02h expected %02h",
               expect_q[index].job.tag, expect_q[index].job.op, expect_q[index].job.a_len, e_len,
               b, written[b], expect_q[index].codeword[b]);
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Report check
  // ---------------------------------------------------------------------------
  // A job's cycle count starts when it leaves the encoder's input FIFO, which
  // is after the cycle in which it entered the encoder, and stops before its
  // report. The count can therefore never exceed the cycles from its entry
  // to its report.
  always @(posedge clk) begin
    if (rst_n && enc_job.valid && enc_job.ready) enter_q.push_back(longint'(cycle));
  end

  always @(posedge clk) begin
    rpt.ready <= draw(ready_percent);
    if (rst_n && rpt.valid && rpt.ready) begin
      status_e status;
      if (enter_q.size() == 0) begin
        errors++;
        $error("tb_enc: report of a job that never entered the encoder");
      end else begin
        longint entered;
        entered = enter_q.pop_front();
        if (rpt.cycles == 0 || longint'(rpt.cycles) > longint'(cycle) - entered) begin
          errors++;
          $error("tb_enc: job id %0d status %0d reports %0d cycles, %0d cycles after it entered",
                 rpt.job_id, rpt.status, rpt.cycles, longint'(cycle) - entered);
        end
        if (rpt.status != ST_OK) late_checked++;
      end
      if (expect_q.size() == 0) begin
        errors++;
        $error("tb_enc: report with no job");
      end else begin
        if (expect_q[0].valid == 0) status = ST_BAD_DESC;
        else if (expect_q[0].rd_err || expect_q[0].wr_err) status = ST_AXI_ERR;
        else status = ST_OK;
        if (rpt.job_id != expect_q[0].job.job_id || rpt.status != status || rpt.metric != 0) begin
          errors++;
          $error("tb_enc: tag %0d report id %0d status %0d, expected id %0d status %0d",
                 expect_q[0].job.tag, rpt.job_id, rpt.status, expect_q[0].job.job_id, status);
        end
        void'(expect_q.pop_front());
      end
      reports++;
      if (measuring) begin
        if (last_report >= 0) begin
          interval_sum += longint'(cycle) - last_report;
          interval_count++;
        end
        last_report = longint'(cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  task automatic send(job_t item);
    expect_t      exp;
    byte unsigned payload[0:1023];
    exp.job    = item;
    exp.rsp_seen  = 1'b0;
    exp.checked   = 1'b0;
    exp.read_done = 1'b0;
    exp.valid  = mrn_model_code_check(int'(item.op), int'(item.a_len), int'(item.e_len));
    exp.rd_err = 1'b0;
    exp.wr_err = 1'b0;
    foreach (payload[i]) payload[i] = 8'h00;
    for (int b = 0; b < (int'(item.a_len) + 7) / 8; b++)
      payload[b] = mem_byte(item.in_addr + 32'(b));
    foreach (exp.codeword[i]) exp.codeword[i] = 8'h00;
    if (exp.valid != 0) begin
      mrn_model_encode(int'(item.op), int'(item.a_len), int'(item.e_len), int'(item.rnti), payload,
                       exp.codeword);
    end
    expect_q.push_back(exp);

    @(negedge clk);
    job.valid = 1'b1;
    job.job   = item;
    @(posedge clk);
    while (!job.ready) @(posedge clk);
    @(negedge clk);
    job.valid = 1'b0;
  endtask

  // Read errors are known once the beat is seen; mark the job they belong to
  always @(posedge clk) begin
    if (rst_n && rd.dat_valid && rd.dat_ready && rd.dat_err) begin
      foreach (expect_q[i]) begin
        if (expect_q[i].valid != 0 && !expect_q[i].read_done) begin
          expect_q[i].rd_err = 1'b1;
          break;
        end
      end
    end
    if (rst_n && rd.dat_valid && rd.dat_ready && rd.dat_last) begin
      foreach (expect_q[i]) begin
        if (expect_q[i].valid != 0 && !expect_q[i].read_done) begin
          expect_q[i].read_done = 1'b1;
          break;
        end
      end
    end
  end

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (expect_q.size() != 0 && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200000) begin
      errors++;
      $error("tb_enc: %0d jobs did not report", expect_q.size());
    end
  endtask

  function automatic job_t encode_job();
    job_t item;
    do begin
      item = gen.random_job();
    end while (op_is_decode(
        item.op
    ));
    return item;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    gen            = new();
    errors         = 0;
    late_checked   = 0;
    reports        = 0;
    codewords      = 0;
    measuring      = 1'b0;
    last_report    = -1;
    interval_sum   = 0;
    interval_count = 0;
    ready_percent  = 100;
    latency        = 100;
    error_percent  = 0;
    rst_n          = 1'b0;
    job.valid      = 1'b0;
    job.job        = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Job interval at N = 512, E = 864, 100-cycle latency
    measuring = 1'b1;
    for (int i = 0; i < RATE_JOBS; i++) begin
      if (i % 2 == 0) send(gen.make(1, 40 + i, 864, 0));
      else send(gen.make(2, 32, 864, 0));
    end
    wait_idle();
    measuring = 1'b0;
    if (interval_count != 0) begin
      $display("MEASURE enc job interval, N 512 E 864 latency 100: %0d cycles average over %0d",
               int'(interval_sum / interval_count), interval_count);
    end

    // Directed points
    send(gen.make(3, 12, 21, 0));
    send(gen.make(3, 19, 300, 0));
    send(gen.make(3, 17, 240, 0));
    send(gen.make(3, 1012, 1023, 0));
    send(gen.make(3, 200, 8192, 0));
    send(gen.make(1, 40, 216, 0));
    send(gen.make(1, 40, 108, 0));
    send(gen.make(1, 140, 8192, 0));
    send(gen.make(1, 12, 36, 0));
    send(gen.make(1, 7, 36, 0));
    wait_idle();

    // Every payload length modulo 8 with each CRC, short and long payloads
    for (int r = 0; r < 8; r++) begin
      job_t sweep[5];
      sweep[0] = gen.make(1, 16 + r, 216, 0);
      sweep[1] = gen.make(1, 133 + r, 432, 0);
      sweep[2] = gen.make(3, 12 + r, 240, 0);
      sweep[3] = gen.make(3, 20 + r, 240, 0);
      sweep[4] = gen.make(3, 1005 + r, 1060, 0);
      foreach (sweep[j]) begin
        if (mrn_model_code_check(int'(sweep[j].op), int'(sweep[j].a_len), int'(sweep[j].e_len)) == 0)
        begin
          errors++;
          $error("tb_enc: op %0d A %0d E %0d is not a valid code", sweep[j].op, sweep[j].a_len,
                 sweep[j].e_len);
        end
        send(sweep[j]);
      end
    end
    wait_idle();

    // A bad descriptor and a read error, each reaching an idle encoder long
    // after the previous job started
    repeat (300) @(posedge clk);
    send(gen.make(1, 7, 36, 0));
    wait_idle();
    repeat (300) @(posedge clk);
    error_percent = 100;
    latency       = 20;
    send(gen.make(1, 40, 216, 0));
    wait_idle();
    error_percent = 0;
    latency       = 100;

    // Random encodes with backpressure, latency and bus errors
    for (int i = 0; i < RANDOM_JOBS; i++) begin
      ready_percent = (i < RANDOM_JOBS / 3) ? 100 : 70;
      latency       = $urandom_range(5, 120);
      error_percent = (i < 2 * RANDOM_JOBS / 3) ? 0 : 5;
      send(encode_job());
    end
    wait_idle();

    // Jobs across the carry of the report counter into its upper half
    ready_percent = 100;
    error_percent = 0;
    while (cycle < 64'd65_450) @(posedge clk);
    send(encode_job());
    send(encode_job());
    while (cycle < 64'd65_600) @(posedge clk);
    wait_idle();

    $display("tb_enc: %0d reports, %0d codewords compared, %0d failed jobs with their count checked, errors %0d",
             reports, codewords, late_checked, errors);
    if (codewords < RATE_JOBS || late_checked < 2) begin
      errors++;
      $error("tb_enc: too few codewords or failed jobs checked");
    end
    if (errors != 0) $error("tb_enc: FAILED");
    else $display("PASS tb_enc");
    $finish;
  end

  initial begin
    #(TIMEOUT * 10);
    $error("tb_enc: time-out");
    $finish;
  end

endmodule
