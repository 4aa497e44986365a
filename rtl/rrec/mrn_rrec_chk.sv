// =============================================================================
// mrn_rrec_chk.sv
// Assertions of rate recovery and the lock table
// =============================================================================

module mrn_rrec_chk
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,

  // job input and FIFO
  input logic                     job_valid,
  input logic                     job_ready,
  input job_t                     job_job,
  input logic [1:0]               fifo_count,
  input logic                     fifo_pop,
  input logic                     tag_push,
  input logic                     tag_ready,
  input logic                     out_push,
  input logic                     out_ready,
  input logic                     sb_busy,

  // LLR read
  input logic                     rd_req_valid,
  input logic                     rd_req_ready,
  input logic [AXI_ADDR_W-1:0]    rd_req_addr,
  input logic [15:0]              rd_req_len,

  // reports
  input logic                     rpt_valid,
  input logic                     rpt_ready,
  input logic [JOB_ID_W-1:0]      rpt_job_id,
  input status_e                  rpt_status,

  // engine writes
  input logic                     hand,
  input logic                     back_done,
  input logic                     back_read,
  input logic                     sb_out_valid,

  // lock table
  input logic                     acq_grant,
  input logic                     acq_valid,
  input logic                     acq_done,
  input logic                     acq_free,
  input logic                     rel_valid,
  input logic                     rel_owned,
  input logic [NUM_COMB_BUFS-1:0] owned_q,
  input logic                     pop_combine,
  input logic                     pop_owned,
  input logic [JOB_ID_W-1:0]      pop_owner,
  input logic [JOB_ID_W-1:0]      pop_job_id
);

  default clocking cb @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_job_hold: assert property (job_valid && !job_ready |=> job_valid && $stable(job_job));

  a_req_hold: assert property (rd_req_valid && !rd_req_ready |=> rd_req_valid
                               && $stable(rd_req_addr) && $stable(rd_req_len));

  a_rpt_hold: assert property (rpt_valid && !rpt_ready |=> rpt_valid && $stable(rpt_job_id)
                               && $stable(rpt_status));

  a_rpt_status: assert property (rpt_valid |-> rpt_status != ST_CRC_FAIL);

  // ---------------------------------------------------------------------------
  // Job FIFO
  // ---------------------------------------------------------------------------
  a_fifo_bound: assert property (fifo_count <= 2'd2);

  a_fifo_push: assert property (job_valid && job_ready |-> fifo_count < 2'd2);

  a_fifo_pop: assert property (fifo_pop |-> fifo_count != 2'd0);

  a_tag_room: assert property (tag_push |-> tag_ready);

  a_out_room: assert property (out_push |-> out_ready);

  // ---------------------------------------------------------------------------
  // Done exactly once per job
  // ---------------------------------------------------------------------------
  // Jobs between the FIFO input and the done pulse: two in the FIFO, one in
  // the front and one in the back.
  logic [2:0] in_flight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) in_flight_q <= '0;
    else in_flight_q <= in_flight_q + 3'(job_valid && job_ready) - 3'(back_done);
  end

  a_done_has_job: assert property (back_done |-> in_flight_q != '0);

  a_in_flight_bound: assert property (in_flight_q <= 3'd4);

  // One done per hand-over to the back stage
  logic back_job_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) back_job_q <= 1'b0;
    else if (hand) back_job_q <= 1'b1;
    else if (back_done) back_job_q <= 1'b0;
  end

  a_hand_free: assert property (hand |-> !back_job_q);

  a_done_owned: assert property (back_done |-> back_job_q);

  a_done_alone: assert property (back_done |-> !sb_out_valid && !sb_busy);

  a_write_in_read: assert property (sb_out_valid |-> back_read);

  // ---------------------------------------------------------------------------
  // Lock table
  // ---------------------------------------------------------------------------
  a_acq_answer: assert property (acq_valid |=> acq_done);

  a_acq_only: assert property (acq_done |-> $past(acq_valid));

  a_one_owner: assert property (acq_grant |-> acq_free);

  a_rel_owned: assert property (rel_valid |-> rel_owned);

  a_comb_owner: assert property (fifo_pop && pop_combine |-> pop_owned && pop_owner == pop_job_id);

  c_grant: cover property (acq_grant);

  c_all_owned: cover property (owned_q != '0);

endmodule
