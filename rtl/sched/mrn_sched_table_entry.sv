// =============================================================================
// mrn_sched_table_entry.sv
// Job table entry states, free entry and allocation order
// =============================================================================

module mrn_sched_table_entry
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;
  import mrn_sched_table_pkg::*;
#(
  parameter int unsigned JE = JOB_ENTRIES,
  localparam int unsigned JW = (JE > 1) ? $clog2(JE) : 1
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  // allocation and capture
  input  logic          alloc_i,
  output logic          free_valid_o,
  output logic [JW-1:0] free_entry_o,
  input  logic          cap_fire_i,
  input  logic [JW-1:0] cap_entry_i,
  input  status_e       cap_status_i,

  // entry flags
  input  logic [JE-1:0] aborted_i,
  input  logic [JE-1:0] comb_need_i,

  // dispatch
  input  logic          disp_fire_i,
  input  logic [JW-1:0] disp_entry_i,

  // acquire pipeline
  input  logic          acq_busy_i,
  input  logic [JW-1:0] acq_entry_i,
  input  logic          lock_bad_i,

  // reports, recalls and owed engine reports
  input  logic          main_hit_i   [JE],
  input  logic          rrec_hit_i   [JE],
  input  logic [JE-1:0] recall_hit_i,
  input  logic [JE-1:0] recall_end_i,
  input  logic [JE-1:0] early_i,
  input  logic [JE-1:0] owe_i,
  input  logic [JE-1:0] owe_clear_i,

  // retire point
  input  logic          send_i,
  input  logic [JW-1:0] send_entry_i,
  input  logic          done_ok_i,
  input  logic          done_err_i,
  input  logic [JW-1:0] done_entry_i,

  // entry view
  output ent_state_e    state_o      [JE],
  output logic          need_main_o  [JE],
  output logic          need_rrec_o  [JE],
  output logic [JE-1:0] wait_o,
  output logic [JE-1:0] older_o      [JE],

  // abort drop
  output logic          drop_fire_o,
  output logic [JW-1:0] drop_entry_o,

  // copies that disagree in this cycle
  output logic upset_o
);

  ent_state_e    state_q     [JE];
  logic          need_main_q [JE];
  logic          need_rrec_q [JE];
  logic [JE-1:0] older_q     [JE];
  logic [JE-1:0] wait_vec;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      wait_vec[i] = (state_q[i] == E_WAIT);
    end
  end

  // ===========================================================================
  // Free entry
  // ===========================================================================
  // The next free entry is chosen a cycle ahead from the entries free after
  // this cycle, so the allocation does not wait for the entry states.
  logic [JE-1:0] free_vec;
  logic [JE-1:0] free_next;
  logic          free_valid_q;
  logic [JW-1:0] free_entry_q;
  logic [JW-1:0] free_next_entry;
  logic [1:0]    free_upset;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      free_vec[i]  = (state_q[i] == E_FREE);
      free_next[i] = (free_vec[i] && !(alloc_i && (free_entry_q == JW'(i)))) ||
                     ((state_q[i] == E_SENT) && done_ok_i && (done_entry_i == JW'(i)) &&
                      !(owe_i[i] && !owe_clear_i[i])) ||
                     ((state_q[i] == E_OWED) && owe_clear_i[i]);
    end
    free_next_entry = '0;
    for (int unsigned i = JE; i > 0; i--) begin
      if (free_next[i-1]) free_next_entry = JW'(i - 1);
    end
  end

  mrn_tmr_reg #(
    .WIDTH (1)
  ) u_free_valid (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (free_next != '0),
    .q_o     (free_valid_q),
    .upset_o (free_upset[0])
  );

  mrn_tmr_reg #(
    .WIDTH (JW)
  ) u_free_entry (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .en_i    (1'b1),
    .d_i     (free_next_entry),
    .q_o     (free_entry_q),
    .upset_o (free_upset[1])
  );

  assign free_valid_o = free_valid_q;
  assign free_entry_o = free_entry_q;

  // ===========================================================================
  // Abort drop
  // ===========================================================================
  // Aborted waiting jobs leave for the retire point one a cycle. A lock
  // refused as bad takes the slot first, and an entry with an acquire in the
  // pipeline stays until its answer.
  logic [JE-1:0] drop_vec;
  logic          drop_fire;
  logic [JW-1:0] drop_entry;
  logic [JW-1:0] abort_entry;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      drop_vec[i] = wait_vec[i] && aborted_i[i] && !(acq_busy_i && (acq_entry_i == JW'(i)));
    end
    abort_entry = '0;
    for (int unsigned i = JE; i > 0; i--) begin
      if (drop_vec[i-1]) abort_entry = JW'(i - 1);
    end
  end

  assign drop_fire  = lock_bad_i || (drop_vec != '0);
  assign drop_entry = lock_bad_i ? acq_entry_i : abort_entry;

  assign drop_fire_o  = drop_fire;
  assign drop_entry_o = drop_entry;

  // ===========================================================================
  // Entry state
  // ===========================================================================
  // Rate recovery reports a job before the job's input buffer completes, and
  // construction does not forward a job that it rejects, which completes its
  // buffer with the header alone. No rate-recovery report follows the
  // engine report, so that report also ends the wait for one.
  logic [JE-1:0] rrec_over;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      rrec_over[i] = rrec_hit_i[i] || main_hit_i[i];
    end
  end

  ent_state_e                    state_d     [JE];
  logic [$bits(ent_state_e)-1:0] state_bits  [JE];
  logic                          need_main_d [JE];
  logic                          need_rrec_d [JE];
  logic [JE-1:0]                 state_upset;
  logic [JE-1:0]                 need_main_upset;
  logic [JE-1:0]                 need_rrec_upset;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      state_d[i]     = state_q[i];
      need_main_d[i] = need_main_q[i];
      need_rrec_d[i] = need_rrec_q[i];
      case (state_q[i])
        E_FREE: begin
          if (alloc_i && (free_entry_o == JW'(i))) state_d[i] = E_FETCH;
        end
        E_FETCH: begin
          if (cap_fire_i && (cap_entry_i == JW'(i))) begin
            state_d[i] = (cap_status_i == ST_OK) ? E_WAIT : E_DONE;
          end
        end
        E_WAIT: begin
          if (drop_fire && (drop_entry == JW'(i))) begin
            state_d[i] = E_DONE;
          end else if (disp_fire_i && (disp_entry_i == JW'(i))) begin
            state_d[i]     = E_RUN;
            need_main_d[i] = 1'b1;
            need_rrec_d[i] = comb_need_i[i];
          end
        end
        E_RUN: begin
          if (main_hit_i[i]) need_main_d[i] = 1'b0;
          if (rrec_over[i]) need_rrec_d[i] = 1'b0;
          if (recall_hit_i[i] || recall_end_i[i]) begin
            state_d[i]     = recall_end_i[i] ? E_DONE : E_WAIT;
            need_main_d[i] = 1'b0;
            need_rrec_d[i] = 1'b0;
          end else if (early_i[i]) begin
            state_d[i]     = E_DONE;
            need_main_d[i] = 1'b0;
          end else if (!(need_main_q[i] && !main_hit_i[i]) &&
                       !(need_rrec_q[i] && !rrec_over[i])) begin
            state_d[i] = E_DONE;
          end
        end
        E_DONE: begin
          if (send_i && (send_entry_i == JW'(i))) state_d[i] = E_SENT;
        end
        E_SENT: begin
          if (done_ok_i && (done_entry_i == JW'(i))) begin
            state_d[i] = (owe_i[i] && !owe_clear_i[i]) ? E_OWED : E_FREE;
          end else if (done_err_i && (done_entry_i == JW'(i))) begin
            state_d[i] = E_DONE;
          end
        end
        E_OWED: begin
          if (owe_clear_i[i]) state_d[i] = E_FREE;
        end
        default: state_d[i] = E_FREE;
      endcase
    end
  end

  // The copies hold plain bits, so the voted state is cast back to its enum.
  for (genvar i = 0; i < JE; i++) begin : g_state
    mrn_tmr_reg #(
      .WIDTH       ($bits(ent_state_e)),
      .RESET_VALUE (E_FREE)
    ) u_state (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (state_d[i]),
      .q_o     (state_bits[i]),
      .upset_o (state_upset[i])
    );

    assign state_q[i] = ent_state_e'(state_bits[i]);

    mrn_tmr_reg #(
      .WIDTH (1)
    ) u_need_main (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (need_main_d[i]),
      .q_o     (need_main_q[i]),
      .upset_o (need_main_upset[i])
    );

    mrn_tmr_reg #(
      .WIDTH (1)
    ) u_need_rrec (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (1'b1),
      .d_i     (need_rrec_d[i]),
      .q_o     (need_rrec_q[i]),
      .upset_o (need_rrec_upset[i])
    );
  end

  assign state_o     = state_q;
  assign need_main_o = need_main_q;
  assign need_rrec_o = need_rrec_q;
  assign wait_o      = wait_vec;

  // ===========================================================================
  // Allocation order
  // ===========================================================================
  // older_q[i] holds the entries allocated before entry i. A new entry is
  // younger than every entry in use, and its column is cleared for the rest.
  logic [JE-1:0] older_d [JE];
  logic [JE-1:0] older_upset;

  always_comb begin
    for (int unsigned i = 0; i < JE; i++) begin
      older_d[i] = older_q[i];
      if (free_entry_o == JW'(i)) older_d[i] = ~free_vec;
      else older_d[i][free_entry_o] = 1'b0;
    end
  end

  for (genvar i = 0; i < JE; i++) begin : g_older
    mrn_tmr_reg #(
      .WIDTH (JE)
    ) u_older (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (alloc_i),
      .d_i     (older_d[i]),
      .q_o     (older_q[i]),
      .upset_o (older_upset[i])
    );
  end

  assign older_o = older_q;

  // ===========================================================================
  // Copy disagreement
  // ===========================================================================
  assign upset_o = |{free_upset, state_upset, need_main_upset, need_rrec_upset, older_upset};

endmodule
