// =============================================================================
// tb_cons.sv
// Unit testbench of the construction unit
// =============================================================================

module tb;

  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
  import mrn_cons_tb_pkg::*;

  localparam int RANDOM_JOBS = 600;
  localparam int TIMEOUT = 2_000_000;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  int              ready_percent;

  mrn_job_if job ();
  mrn_code_if enc_job ();
  mrn_tbl_if enc_tbl ();
  mrn_code_if rrec_job ();
  mrn_tbl_if eng_tbl[NUM_ENGINES] ();

  cons_gen        gen;
  cons_scoreboard sb;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  initial clk = 1'b0;
  always #5 clk = !clk;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  mrn_cons dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .job     (job),
      .enc_job (enc_job),
      .enc_tbl (enc_tbl),
      .rrec_job(rrec_job),
      .eng_tbl (eng_tbl)
  );

  // ---------------------------------------------------------------------------
  // Consumers with random backpressure
  // ---------------------------------------------------------------------------
  function automatic logic draw_ready();
    return ($urandom_range(0, 99) < ready_percent);
  endfunction

  always_ff @(posedge clk) begin
    enc_job.ready  <= draw_ready();
    rrec_job.ready <= draw_ready();
    enc_tbl.ready  <= draw_ready();
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_eng
    always_ff @(posedge clk) eng_tbl[e].ready <= draw_ready();

    always @(posedge clk) begin
      if (rst_n && eng_tbl[e].valid && eng_tbl[e].ready) begin
        sb.table_write(e, eng_tbl[e].buf_sel, eng_tbl[e].kind, int'(eng_tbl[e].addr),
                       eng_tbl[e].data, eng_tbl[e].job, eng_tbl[e].code, cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      if (job.valid && job.ready) sb.accept(job.job, cycle);
      if (enc_job.valid && enc_job.ready) sb.forward(1'b1, enc_job.job, enc_job.code);
      if (rrec_job.valid && rrec_job.ready) sb.forward(1'b0, rrec_job.job, rrec_job.code);
      if (enc_tbl.valid && enc_tbl.ready) begin
        sb.table_write(-1, enc_tbl.buf_sel, enc_tbl.kind, int'(enc_tbl.addr), enc_tbl.data,
                       enc_tbl.job, enc_tbl.code, cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge, away from the sampling edge
  task automatic send(job_t item);
    @(negedge clk);
    job.valid = 1'b1;
    job.job   = item;
    @(posedge clk);
    while (!job.ready) @(posedge clk);
    @(negedge clk);
    job.valid = 1'b0;
    job.job   = '0;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (sb.pending.size() != 0 && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) $error("cons testbench: job did not finish");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed_jobs;
    gen           = new();
    sb            = new();
    ready_percent = 100;
    rst_n         = 1'b0;
    job.valid     = 1'b0;
    job.job       = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Job in the first cycle after reset
    send(gen.make(9, 117, 1024, $clog2(MAX_L)));
    wait_idle();
    $display("MEASURE cons cycles from accept to header, DEC_UCI A 117 E 1024 N 1024: %0d",
             sb.max_cycles_1024);

    // Directed points: throughput case, punctured and shortened DCI, BCH,
    // UCI with the minimum-weight PC bit, limits
    send(gen.make(9, 117, 1024, $clog2(MAX_L)));
    send(gen.make(1, 40, 216, 0));
    send(gen.make(1, 40, 108, 0));
    send(gen.make(1, 40, 432, 0));
    send(gen.make(10, 40, 216, 1));
    send(gen.make(10, 140, 8192, 0));
    send(gen.make(10, 12, 36, 0));
    send(gen.make(2, 32, 864, 0));
    send(gen.make(1, 140, 164, 0));
    send(gen.make(3, 12, 21, 0));
    send(gen.make(9, 19, 300, 1));
    send(gen.make(9, 15, 200, 2));
    send(gen.make(9, 17, 240, 0));
    send(gen.make(9, 1012, 1023, 1));
    send(gen.make(9, 359, 8192, 1));
    send(gen.make(9, 360, 1087, 1));
    send(gen.make(9, 360, 1088, 1));
    send(gen.make(9, 20, 32, 0));
    send(gen.make(3, 200, 250, 0));
    send(gen.make(3, 200, 300, 0));
    send(gen.make(9, 11, 100, 0));
    send(gen.make(10, 141, 500, 0));
    send(gen.make(2, 32, 863, 0));
    send(gen.make(7, 40, 200, 0));
    wait_idle();

    // Directed construction vectors, listed one path a line in the file
    // named by +CASES; a missing or empty list fails the test
    begin
      string list_path;
      string path;
      int    fd;
      int    count;
      count = 0;
      if (!$value$plusargs("CASES=%s", list_path)) begin
        sb.fail("no +CASES list of construction vectors");
      end else begin
        fd = $fopen(list_path, "r");
        if (fd == 0) sb.fail($sformatf("cannot open %s", list_path));
        while (fd != 0 && $fgets(
            path, fd
        ) != 0) begin
          cons_vector vec;
          if (path.len() > 0 && path[path.len()-1] == "\n") path = path.substr(0, path.len() - 2);
          if (path.len() == 0) continue;
          vec = new();
          if (vec.load(path) == 0) begin
            sb.fail($sformatf("cannot read vector %s", path));
            continue;
          end
          sb.vectors.push_back(vec);
          send(gen.make(vec.op, vec.a_len, vec.e_len, $urandom_range(0, $clog2(MAX_L))));
          count++;
        end
        if (fd != 0) $fclose(fd);
        wait_idle();
        if (count == 0 || sb.vector_jobs != count) begin
          sb.fail($sformatf("%0d construction vectors sent, %0d checked", count, sb.vector_jobs));
        end
        $display("cons testbench: %0d construction vectors checked", sb.vector_jobs);
      end
    end

    // Random jobs, first without and then with backpressure
    for (int i = 0; i < RANDOM_JOBS; i++) begin
      ready_percent = (i < RANDOM_JOBS / 2) ? 100 : 60;
      send(gen.random_job());
    end
    wait_idle();

    // Reset in mid-job, then a job in the first cycle after it
    fork
      send(gen.make(9, 117, 1024, 1));
    join
    repeat (20) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    sb.pending.delete();
    sb.start_cycle.delete();
    sb.clear();
    sb.enc_buf = 1'b0;
    rst_n <= 1'b1;
    send(gen.make(1, 64, 200, 0));
    send(gen.make(9, 100, 700, 2));
    wait_idle();

    seed_jobs = sb.jobs_done;
    if (seed_jobs != int'(gen.count) - 1)
      sb.fail($sformatf("%0d jobs sent, %0d finished", gen.count, seed_jobs));
    $display("cons testbench: %0d jobs (%0d bad), %0d encode, errors %0d", seed_jobs, sb.bad_done,
             sb.enc_jobs, sb.errors);
    $display("cons testbench: cycles from accept to header, N = 1024 max %0d, all max %0d",
             sb.max_cycles_1024, sb.max_cycles_all);
    if (sb.errors != 0) $error("cons testbench: FAILED");
    else $display("PASS tb_cons");
    $finish;
  end

  initial begin
    #(TIMEOUT * 10);
    $error("cons testbench: time-out");
    $finish;
  end

endmodule
