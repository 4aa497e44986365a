// =============================================================================
// mrn_sched_table_chk.sv
// Bound assertions of the job table's pending counts
// =============================================================================

// Every property is one clocked expression, so the proof reads the same text
// as the simulations. Array reads go through wires first.
module mrn_sched_table_chk
  import mrn_cfg_pkg::*;
#(
  parameter int unsigned NQ = NUM_QUEUES,
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned QW = (NQ > 1) ? $clog2(NQ) : 1,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1,
  localparam int unsigned PEND_W = $clog2(JE + 1)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic [JE-1:0][2:0] state,
  input  logic               cnt_dec     [JE],
  input  logic [QW-1:0]      queue       [JE],
  input  logic               job_new,
  input  logic [JW-1:0]      job_entry,
  input  logic               bad_cap,
  input  logic [JW-1:0]      bad_entry,
  input  logic [PEND_W-1:0]  q_pend      [NQ],
  input  logic [PEND_W-1:0]  dec_pend,
  input  logic [PEND_W-1:0]  enc_pend
);

  localparam logic [2:0] FETCH = 3'd1;
  localparam logic [2:0] WAIT  = 3'd2;

  // ===========================================================================
  // Waiting entries
  // ===========================================================================
  // A dispatch and a bad capture leave the counts one cycle after the entry
  // leaves its waiting state, so those entries are still counted here.
  logic [JE-1:0]     counted;
  logic [PEND_W-1:0] dec_count;
  logic [PEND_W-1:0] enc_count;
  logic [PEND_W-1:0] q_count [NQ];

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      counted[i] = (state[i] == FETCH) || (state[i] == WAIT) ||
                   (job_new && (job_entry == JW'(i))) ||
                   (bad_cap && (bad_entry == JW'(i)));
    end
    dec_count = '0;
    enc_count = '0;
    for (int unsigned q = 0; q < NQ; q++) q_count[q] = '0;
    for (int unsigned i = 0; i < JE; i++) begin
      if (counted[i] && cnt_dec[i]) dec_count = dec_count + 1'b1;
      if (counted[i] && !cnt_dec[i]) enc_count = enc_count + 1'b1;
      if (counted[i]) q_count[queue[i]] = q_count[queue[i]] + 1'b1;
    end
  end

  // ===========================================================================
  // Count checks
  // ===========================================================================
  logic [PEND_W-1:0] q_pend_seen [NQ];
  logic [PEND_W-1:0] q_count_seen [NQ];

  a_dec_pend : assert property (@(posedge clk_i) !rst_ni || (dec_pend == dec_count));

  a_enc_pend : assert property (@(posedge clk_i) !rst_ni || (enc_pend == enc_count));

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    assign q_pend_seen[q]  = q_pend[q];
    assign q_count_seen[q] = q_count[q];

    a_q_pend : assert property (@(posedge clk_i) !rst_ni || (q_pend_seen[q] == q_count_seen[q]));
  end

endmodule

// The states go over as a packed vector, entry 0 in the low bits, so that
// the checker needs no type of the table.
bind mrn_sched_table_dispatch mrn_sched_table_chk #(
  .NQ (NQ),
  .JE (JE)
) u_table_chk (
  .clk_i     (clk_i),
  .rst_ni    (rst_ni),
  .state     ({<<3{state_i}}),
  .cnt_dec   (cnt_dec_i),
  .queue     (queue_i),
  .job_new   (job_new_q),
  .job_entry (job_entry_q),
  .bad_cap   (bad_cap_q),
  .bad_entry (bad_entry_q),
  .q_pend    (q_pend_o),
  .dec_pend  (dec_pend_o),
  .enc_pend  (enc_pend_o)
);
