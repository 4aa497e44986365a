// =============================================================================
// mrn_tests_inflight_pkg.sv
// Jobs in flight of an aborted queue
// =============================================================================

package mrn_tests_inflight_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;
  import mrn_tests_recfg_pkg::*;

  typedef struct {
    int unsigned cycle;
    bit [31:0]   value;
  } reg_read_t;

  typedef struct {
    int unsigned cycle;
    bit          err;
    bit [11:0]   offset;
  } reg_write_t;

  // ===========================================================================
  // Ring writes and STATUS while the last records of an abort are written
  // ===========================================================================
  // A full 64-entry ring of decodes is aborted, and the write responses of
  // record writes are held once 48 records have been issued. While they are
  // held every record of the queue that completed is consumed, so the
  // only reason left for refusing SQ_BASE and RING_SIZE is the records still
  // in flight.
  class test_abort_inflight extends mrn_recfg_test;
    localparam int QUEUE     = 1;
    localparam int RING_LOG2 = 6;
    localparam int JOBS      = 64;
    localparam int HELD_AT   = 48;
    localparam int WINDOW    = 400;

    bit [31:0]  sq_base;
    reg_read_t  status_reads[$];
    reg_write_t ring_writes[$];

    task read_status(output bit [31:0] value);
      reg_read_t entry;
      env.apb.qread(QUEUE, Q_STATUS, value);
      entry.cycle = env.apb.last_cycle;
      entry.value = value;
      status_reads.push_back(entry);
    endtask

    // A write that must be refused leaves the register as it was.
    task try_ring_write(bit [11:0] offset, bit [31:0] data, bit [31:0] kept);
      reg_write_t entry;
      bit [31:0]  value;
      env.apb.write_err(QREG_BASE + QREG_STRIDE * QUEUE + offset, data, entry.err);
      entry.cycle  = env.apb.last_cycle;
      entry.offset = offset;
      ring_writes.push_back(entry);
      env.apb.qread(QUEUE, offset, value);
      if (entry.err && value != kept)
        tb_error($sformatf("refused write 0x%08h to queue register 0x%02h changed it to 0x%08h",
                           data, offset, value));
    endtask

    function int issued_records();
      return env.sb.aw_next[QUEUE];
    endfunction

    virtual task body();
      bit [31:0]   value;
      int unsigned abort_cycle;
      int unsigned held_cycle;
      int unsigned window_start;
      int unsigned release_cycle;
      int unsigned last_response = 0;
      int          polls = 0;
      int          refused = 0;
      int          complete_at_release;

      env.axi.latency   = 100;
      env.axi.b_latency = 100;
      env.axi.set_backpressure(3, 20);

      // Records are consumed here alone, so that no ring write meets a consumption.
      env.poll_gap = 1_000_000;
      env.setup_queue(QUEUE, RING_LOG2, dec_ctx(MAX_LIST_LOG2, 0));
      sq_base = env.sb.sq_base[QUEUE];

      // full ring, aborted once its first descriptors are read
      for (int n = 0; n < JOBS; n++) env.queue_job(dec_job(QUEUE, OP_DEC_UCI, 117, 1024, 4.0));
      env.doorbell(QUEUE);
      while (env.sb.fetch_next[QUEUE] < 4 && env.apb_vif.cycle < 20000) env.clocks(1);
      abort_queue(QUEUE, abort_cycle);

      // hold the record responses once most records are issued
      while (issued_records() < HELD_AT && env.apb_vif.cycle < abort_cycle + 20000)
        @(posedge env.apb_vif.clk);
      env.axi.hold_b[0] = 1;
      held_cycle = env.apb_vif.cycle;
      begin
        int          issued = issued_records();
        int unsigned still  = env.apb_vif.cycle;
        while (issued < JOBS && env.apb_vif.cycle < still + 300) begin
          env.clocks(1);
          if (issued_records() != issued) begin
            issued = issued_records();
            still  = env.apb_vif.cycle;
          end
        end
      end
      window_start = env.apb_vif.cycle;
      complete_at_release = env.sb.cpl_next[QUEUE];
      tb_info($sformatf("abort at cycle %0d, responses held from %0d with %0d records issued, %0d issued at %0d, %0d complete",
                        abort_cycle, held_cycle, HELD_AT, issued_records(), window_start,
                        complete_at_release));
      if (complete_at_release >= JOBS) tb_error("every record completed before the hold");

      // Refusals and STATUS while the responses are held. CQ_PROD stands still,
      // so jobs in flight are SQ_CONS less the records the scoreboard saw complete.
      while (env.apb_vif.cycle < window_start + WINDOW) begin
        bit [31:0] cons_before;
        bit [31:0] cons_after;
        env.consume(QUEUE);
        env.apb.qread(QUEUE, Q_SQ_CONS, cons_before);
        read_status(value);
        env.apb.qread(QUEUE, Q_SQ_CONS, cons_after);
        polls++;
        if (!value[2] || value[0] || value[15:8] == 0)
          tb_error($sformatf("q%0d STATUS 0x%04h at cycle %0d with record responses held",
                             QUEUE, value[15:0], env.apb.last_cycle));
        if (cons_before == cons_after &&
            value[15:8] != 8'((cons_before[6:0] - env.sb.cpl_next[QUEUE] + 128) % 128))
          tb_error($sformatf("q%0d STATUS shows %0d jobs in flight, SQ_CONS %0d and %0d records complete",
                             QUEUE, value[15:8], cons_before[6:0], env.sb.cpl_next[QUEUE]));
        try_ring_write(Q_RING_SIZE, RING_LOG2 - 1, RING_LOG2);
        try_ring_write(Q_SQ_BASE, sq_base + 32'h8000, sq_base);
        env.apb.qread(QUEUE, Q_SQ_CONS, value);
        if (value[6:0] < HELD_AT)
          tb_error($sformatf("q%0d SQ_CONS %0d after refused ring writes", QUEUE, value[6:0]));
      end

      // release, then poll up to the last write response
      env.axi.hold_b[0] = 0;
      release_cycle = env.apb_vif.cycle;
      while (pending_of(QUEUE) > 0 && env.apb_vif.cycle < release_cycle + 20000) begin
        read_status(value);
        try_ring_write(Q_RING_SIZE, RING_LOG2 - 1, RING_LOG2);
      end
      foreach (env.sb.all_jobs[i])
        if (env.sb.all_jobs[i].q == QUEUE && env.sb.all_jobs[i].done_cycle > last_response)
          last_response = env.sb.all_jobs[i].done_cycle;
      if (pending_of(QUEUE) > 0)
        tb_error($sformatf("q%0d: %0d jobs without a record after the release", QUEUE,
                           pending_of(QUEUE)));

      // every read and write that completed up to the last response
      foreach (status_reads[i]) begin
        bit [31:0] seen = status_reads[i].value;
        if (status_reads[i].cycle > last_response) continue;
        if (!seen[2] || seen[0] || seen[15:8] == 0)
          tb_error($sformatf("q%0d STATUS 0x%04h at cycle %0d, last record response at %0d",
                             QUEUE, seen[15:0], status_reads[i].cycle, last_response));
      end
      foreach (ring_writes[i]) begin
        if (ring_writes[i].cycle > last_response) continue;
        if (ring_writes[i].err) refused++;
        else
          tb_error($sformatf("q%0d write to 0x%02h accepted at cycle %0d, last record response at %0d",
                             QUEUE, ring_writes[i].offset, ring_writes[i].cycle, last_response));
      end
      tb_info($sformatf("%0d polls while held, %0d STATUS reads and %0d refused ring writes before the last record response at cycle %0d, %0d cycles after the abort",
                        polls, status_reads.size(), refused, last_response,
                        last_response - abort_cycle));

      // ABORTING clears and PAUSED sets within 32 cycles of the last response,
      // as no engine holds a skipped job this long after the abort
      status_reads.delete();
      while (env.apb_vif.cycle < last_response + 48) read_status(value);
      foreach (status_reads[i]) begin
        bit [31:0] seen = status_reads[i].value;
        if (status_reads[i].cycle <= last_response + 32) begin
          if (seen[2] && seen[0])
            tb_error($sformatf("q%0d STATUS 0x%04h at cycle %0d: PAUSED and ABORTING", QUEUE,
                               seen[15:0], status_reads[i].cycle));
          continue;
        end
        if (seen[2] || !seen[0] || seen[15:8] != 0)
          tb_error($sformatf("q%0d STATUS 0x%04h at cycle %0d, %0d cycles after the last record response",
                             QUEUE, seen[15:0], status_reads[i].cycle,
                             status_reads[i].cycle - last_response));
      end

      // once the records are consumed the writes are accepted
      env.consume(QUEUE);
      env.setup_queue(QUEUE, RING_LOG2 - 1, dec_ctx(MAX_LIST_LOG2, 0));
      env.apb.qread(QUEUE, Q_RING_SIZE, value);
      if (value[2:0] != RING_LOG2 - 1)
        tb_error($sformatf("q%0d RING_SIZE %0d after an accepted write", QUEUE, value[2:0]));

      // the resized ring runs
      env.poll_gap = 40;
      resume_after_abort(QUEUE);
      repeat (4) env.submit(dec_job(QUEUE, OP_DEC_UCI, 117, 1024, 4.0));
    endtask
  endclass

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_inflight_test_select(string name);
    case (name)
      "abort_inflight": begin test_abort_inflight t = new(); return t; end
      default:          return null;
    endcase
  endfunction

endpackage
