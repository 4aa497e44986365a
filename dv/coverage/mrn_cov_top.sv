// =============================================================================
// mrn_cov_top.sv
// Job placement cover points at the top level
// =============================================================================

module mrn_cov_top
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
(
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic [NUM_QUEUES-1:0]                 cmd_abort,
  input logic [NUM_QUEUES-1:0]                 cmd_commit,
  input logic                                  cap_valid,
  input logic [QID_W-1:0]                      cap_queue,
  input logic [NUM_ENGINES-1:0]                eng_offline,
  input logic [AXI_ADDR_W-1:0]                 sq_base        [NUM_QUEUES],
  input logic                                  desc_req_valid,
  input logic                                  desc_req_ready,
  input logic [AXI_ADDR_W-1:0]                 desc_req_addr,
  input logic                                  desc_dat_valid,
  input logic                                  desc_dat_ready,
  input logic                                  desc_dat_last,
  input logic                                  dispatch_valid,
  input logic                                  dispatch_ready,
  input job_t                                  dispatch_job,
  input logic                                  enc_valid,
  input logic                                  enc_ready,
  input job_t                                  enc_job,
  input logic                                  rrec_valid,
  input logic                                  rrec_ready,
  input job_t                                  rrec_job,
  input logic [NUM_ENGINES-1:0]                llr_done,
  input logic [NUM_ENGINES-1:0]                llr_buf,
  input logic [NUM_ENGINES-1:0]                eng_busy,
  input logic [NUM_ENGINES-1:0]                rel_valid,
  input logic [NUM_ENGINES-1:0]                rel_buf,
  input logic [NUM_ENGINES-1:0]                rel_recall,
  input logic                                  rpt_enc_valid,
  input logic                                  rpt_enc_ready,
  input logic [JOB_ID_W-1:0]                   rpt_enc_job_id,
  input logic [NUM_ENGINES-1:0]                rpt_eng_valid,
  input logic [NUM_ENGINES-1:0]                rpt_eng_ready,
  input logic [NUM_ENGINES-1:0][JOB_ID_W-1:0]  rpt_eng_job_id,
  input logic                                  cpl_valid,
  input logic                                  cpl_ready,
  input logic [JOB_ID_W:0]                     cpl_job_id,
  input logic                                  rec_req_valid,
  input logic                                  rec_req_ready,
  input logic [10:0]                           rec_req_beats
);

  typedef enum int {
    AT_NONE,
    AT_CONS,
    AT_RREC,
    AT_IBUF,
    AT_RUN,
    AT_ENC,
    AT_RETIRE
  } place_e;

  // ===========================================================================
  // Job places, followed from the handshakes between units
  // ===========================================================================
  place_e      place       [JOB_ENTRIES];
  place_e      recall_from [JOB_ENTRIES];
  int          queue_of    [JOB_ENTRIES];
  int          engine_of   [JOB_ENTRIES];
  int          ibuf_of     [JOB_ENTRIES];
  int unsigned filled_at   [JOB_ENTRIES];
  int          fetch_open  [NUM_QUEUES];
  int          fetch_order [$];
  logic [NUM_ENGINES-1:0] offline_q;
  logic [NUM_ENGINES-1:0] busy_q;
  int unsigned fill_count;

  function automatic int queue_of_addr(logic [AXI_ADDR_W-1:0] addr);
    int best = -1;
    for (int q = 0; q < NUM_QUEUES; q++)
      if (sq_base[q] <= addr && (best < 0 || sq_base[q] > sq_base[best])) best = q;
    return best;
  endfunction

  // The job that holds an input buffer of an engine
  function automatic int slot_job(int engine, int buffer);
    for (int id = 0; id < JOB_ENTRIES; id++)
      if (engine_of[id] == engine && ibuf_of[id] == buffer &&
          place[id] inside {AT_CONS, AT_RREC, AT_IBUF, AT_RUN})
        return id;
    return -1;
  endfunction

  // The oldest filled input buffer of an engine
  function automatic int next_to_run(int engine);
    int found = -1;
    for (int id = 0; id < JOB_ENTRIES; id++)
      if (engine_of[id] == engine && place[id] == AT_IBUF &&
          (found < 0 || filled_at[id] < filled_at[found]))
        found = id;
    return found;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      foreach (place[id]) begin
        place[id]       <= AT_NONE;
        recall_from[id] <= AT_NONE;
        engine_of[id]   <= -1;
        ibuf_of[id]     <= -1;
      end
      foreach (fetch_open[q]) fetch_open[q] <= 0;
      fetch_order.delete();
      offline_q  <= '0;
      busy_q     <= '0;
      fill_count <= 0;
    end else begin
      offline_q <= eng_offline;
      busy_q    <= eng_busy;

      // descriptor reads
      if (desc_req_valid && desc_req_ready) begin
        automatic int q = queue_of_addr(desc_req_addr);
        fetch_order.push_back(q);
        if (q >= 0) fetch_open[q] <= fetch_open[q] + 1;
      end
      if (desc_dat_valid && desc_dat_ready && desc_dat_last && fetch_order.size() > 0) begin
        automatic int q = fetch_order.pop_front();
        if (q >= 0) fetch_open[q] <= fetch_open[q] - 1;
      end

      // dispatch to construction
      if (dispatch_valid && dispatch_ready) begin
        automatic int id = int'(dispatch_job.job_id);
        place[id]       <= AT_CONS;
        queue_of[id]    <= int'(dispatch_job.queue);
        engine_of[id]   <= dispatch_job.ctx.is_decode ? int'(dispatch_job.engine) : -1;
        ibuf_of[id]     <= dispatch_job.ctx.is_decode ? int'(dispatch_job.ibuf) : -1;
        recall_from[id] <= (dispatch_job.ctx.is_decode && eng_offline[dispatch_job.engine]) ?
                           AT_CONS : AT_NONE;
      end
      if (enc_valid && enc_ready) place[int'(enc_job.job_id)] <= AT_ENC;
      if (rrec_valid && rrec_ready) place[int'(rrec_job.job_id)] <= AT_RREC;

      // engines
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (llr_done[e]) begin
          automatic int id = slot_job(e, int'(llr_buf[e]));
          if (id >= 0 && place[id] == AT_RREC) begin
            place[id]     <= AT_IBUF;
            filled_at[id] <= fill_count;
            fill_count    <= fill_count + 1;
          end
        end
        if (eng_busy[e] && !busy_q[e]) begin
          automatic int id = next_to_run(e);
          if (id >= 0) place[id] <= AT_RUN;
        end
        if (eng_offline[e] && !offline_q[e])
          for (int id = 0; id < JOB_ENTRIES; id++)
            if (engine_of[id] == e && place[id] inside {AT_CONS, AT_RREC, AT_IBUF} &&
                recall_from[id] == AT_NONE)
              recall_from[id] <= place[id];
        if (rel_valid[e] && rel_recall[e]) begin
          automatic int id = slot_job(e, int'(rel_buf[e]));
          if (id >= 0) begin
            place[id]       <= AT_NONE;
            recall_from[id] <= AT_NONE;
          end
        end
        if (rpt_eng_valid[e] && rpt_eng_ready[e]) place[int'(rpt_eng_job_id[e])] <= AT_RETIRE;
      end
      if (rpt_enc_valid && rpt_enc_ready) place[int'(rpt_enc_job_id)] <= AT_RETIRE;

      // record hand-off, tag records hold no job entry
      if (cpl_valid && cpl_ready && !cpl_job_id[JOB_ID_W]) begin
        place[int'(cpl_job_id[JOB_ID_W-1:0])]       <= AT_NONE;
        recall_from[int'(cpl_job_id[JOB_ID_W-1:0])] <= AT_NONE;
      end
    end
  end

  // ===========================================================================
  // Abort and recall cases
  // ===========================================================================
  logic abort_in_fetch;
  logic abort_in_cons;
  logic abort_in_rrec;
  logic abort_in_ibuf;
  logic abort_in_run;
  logic abort_in_enc;
  logic abort_in_retire;
  logic recall_of_cons;
  logic recall_of_rrec;
  logic recall_of_ibuf;
  logic commit_on_capture;

  always_comb begin
    abort_in_fetch  = 1'b0;
    abort_in_cons   = 1'b0;
    abort_in_rrec   = 1'b0;
    abort_in_ibuf   = 1'b0;
    abort_in_run    = 1'b0;
    abort_in_enc    = 1'b0;
    abort_in_retire = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (cmd_abort[q]) begin
        if (fetch_open[q] > 0) abort_in_fetch = 1'b1;
        for (int id = 0; id < JOB_ENTRIES; id++) begin
          if (queue_of[id] == q) begin
            abort_in_cons   |= place[id] == AT_CONS;
            abort_in_rrec   |= place[id] == AT_RREC;
            abort_in_ibuf   |= place[id] == AT_IBUF;
            abort_in_run    |= place[id] == AT_RUN;
            abort_in_enc    |= place[id] == AT_ENC;
            abort_in_retire |= place[id] == AT_RETIRE;
          end
        end
      end
    end
  end

  always_comb begin
    recall_of_cons = 1'b0;
    recall_of_rrec = 1'b0;
    recall_of_ibuf = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (rel_valid[e] && rel_recall[e]) begin
        automatic int id = slot_job(e, int'(rel_buf[e]));
        if (id >= 0) begin
          recall_of_cons |= recall_from[id] == AT_CONS;
          recall_of_rrec |= recall_from[id] == AT_RREC;
          recall_of_ibuf |= recall_from[id] == AT_IBUF;
        end
      end
    end
  end

  assign commit_on_capture = cap_valid && cmd_commit[cap_queue];

  mrn_cov_abort_fetch_c  : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in_fetch);
  mrn_cov_abort_cons_c   : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in_cons);
  mrn_cov_abort_rrec_c   : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in_rrec);
  mrn_cov_abort_ibuf_c   : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in_ibuf);
  mrn_cov_abort_run_c    : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in_run);
  mrn_cov_abort_enc_c    : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in_enc);
  mrn_cov_abort_retire_c : cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in_retire);
  mrn_cov_recall_cons_c  : cover property (@(posedge clk_i) disable iff (!rst_ni) recall_of_cons);
  mrn_cov_recall_rrec_c  : cover property (@(posedge clk_i) disable iff (!rst_ni) recall_of_rrec);
  mrn_cov_recall_ibuf_c  : cover property (@(posedge clk_i) disable iff (!rst_ni) recall_of_ibuf);
  mrn_cov_commit_cap_c   : cover property (@(posedge clk_i) disable iff (!rst_ni) commit_on_capture);

  // ===========================================================================
  // Record burst lengths
  // ===========================================================================
  // One instance a length, because Verilator writes the cover properties of a
  // generate loop as a single point and their lengths would merge.
  for (genvar n = 1; n <= 16; n++) begin : g_burst
    mrn_cov_burst #(.BEATS(n)) u_burst (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_valid (rec_req_valid),
      .req_ready (rec_req_ready),
      .req_beats (rec_req_beats)
    );
  end

  // ===========================================================================
  // Counts in the log, for the simulator that writes no coverage file
  // ===========================================================================
  int unsigned hits   [11];
  int unsigned bursts [17];

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      hits[0]  <= hits[0] + 32'(abort_in_fetch);
      hits[1]  <= hits[1] + 32'(abort_in_cons);
      hits[2]  <= hits[2] + 32'(abort_in_rrec);
      hits[3]  <= hits[3] + 32'(abort_in_ibuf);
      hits[4]  <= hits[4] + 32'(abort_in_run);
      hits[5]  <= hits[5] + 32'(abort_in_enc);
      hits[6]  <= hits[6] + 32'(abort_in_retire);
      hits[7]  <= hits[7] + 32'(recall_of_cons);
      hits[8]  <= hits[8] + 32'(recall_of_rrec);
      hits[9]  <= hits[9] + 32'(recall_of_ibuf);
      hits[10] <= hits[10] + 32'(commit_on_capture);
      if (rec_req_valid && rec_req_ready && rec_req_beats <= 16)
        bursts[rec_req_beats] <= bursts[rec_req_beats] + 1;
    end
  end

  final begin
    string names[11] = '{"abort_fetch", "abort_cons", "abort_rrec", "abort_ibuf", "abort_run",
                         "abort_enc", "abort_retire", "recall_cons", "recall_rrec",
                         "recall_ibuf", "commit_cap"};
    string lengths = "";
    foreach (hits[i]) $display("COVER %s %0d", names[i], hits[i]);
    for (int n = 1; n <= 16; n++) lengths = {lengths, $sformatf(" %0d:%0d", n, bursts[n])};
    $display("COVER bursts%s", lengths);
  end

endmodule

