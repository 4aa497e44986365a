// =============================================================================
// mrn_rrec_lock_prop.sv
// Lock table properties against a reference table
// =============================================================================

// Each property is one clocked expression so that the proof reads the same
// text that simulation runs. The checker keeps its own table from the lock
// requests it sees and compares every answer and lookup with it.
module mrn_rrec_lock_prop
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
  input logic                clk_i,
  input logic                rst_ni,

  input logic                acq_valid,
  input logic [JOB_ID_W-1:0] acq_job_id,
  input logic [CBUF_W-1:0]   acq_buf,
  input logic [3:0]          acq_op,
  input logic [ALEN_W-1:0]   acq_a_len,
  input logic [ELEN_W-1:0]   acq_e_len,
  input logic                acq_first,
  input logic                acq_done,
  input logic                acq_granted,
  input logic                acq_bad,

  input logic                rel_valid,
  input logic [CBUF_W-1:0]   rel_buf,
  input logic                rel_flip,
  input logic                rel_last,
  input logic                rel_first,
  input logic                rel_valid_after,

  input logic                inv_valid,
  input logic [CBUF_W-1:0]   inv_buf,
  input logic                abort_inv_valid,
  input logic [CBUF_W-1:0]   abort_inv_buf,

  input logic [CBUF_W-1:0]   look_buf,
  input logic                look_slot,
  input logic                look_valid
);

  localparam int unsigned NB    = NUM_COMB_BUFS;
  localparam int unsigned IDX_W = (NB > 1) ? $clog2(NB) : 1;
  localparam int unsigned SEQ_W = 4 + ALEN_W + ELEN_W;

  // ===========================================================================
  // Reference table
  // ===========================================================================
  logic [NB-1:0]             ref_owned_q;
  logic [NB-1:0]             ref_slot_q;
  logic [NB-1:0]             ref_valid_q;
  logic [NB-1:0]             ref_pend_q;
  logic [SEQ_W-1:0]          ref_seq_q   [NB];
  logic [JOB_ID_W-1:0]       ref_owner_q [NB];

  logic                      acq_range;
  logic [IDX_W-1:0]          acq_idx;
  logic [SEQ_W-1:0]          acq_seq;
  logic                      exp_bad;
  logic                      exp_grant;
  logic                      rel_range;
  logic [IDX_W-1:0]          rel_idx;
  logic                      exp_after;
  logic                      inv_range;
  logic [IDX_W-1:0]          inv_idx;
  logic                      look_range;
  logic                      abort_range;
  logic [IDX_W-1:0]          abort_idx;
  logic                      abort_owned;
  logic                      rel_abort_hit;
  logic [IDX_W-1:0]          look_idx;

  assign acq_range  = 32'(acq_buf) < NB;
  assign acq_idx    = acq_buf[IDX_W-1:0];
  assign acq_seq    = {acq_op, acq_a_len, acq_e_len};
  assign exp_bad    = !acq_range || (!ref_owned_q[acq_idx] && !acq_first && ref_valid_q[acq_idx]
                                     && (ref_seq_q[acq_idx] != acq_seq));
  assign exp_grant  = acq_range && !ref_owned_q[acq_idx] && !exp_bad;

  assign rel_range  = 32'(rel_buf) < NB;
  assign rel_idx    = rel_buf[IDX_W-1:0];
  assign exp_after  = (ref_pend_q[rel_idx] || rel_abort_hit) ? 1'b0 :
                      (rel_flip ? !rel_last : (rel_first ? 1'b0 : ref_valid_q[rel_idx]));

  assign inv_range  = 32'(inv_buf) < NB;
  assign inv_idx    = inv_buf[IDX_W-1:0];
  assign look_range = 32'(look_buf) < NB;

  // An abort invalidate of an owned buffer waits for the owner's release,
  // and one that meets that release is applied by it.
  assign abort_range   = abort_inv_valid && (32'(abort_inv_buf) < NB);
  assign abort_idx     = abort_inv_buf[IDX_W-1:0];
  assign abort_owned   = ref_owned_q[abort_idx] || (acq_valid && exp_grant && (acq_idx == abort_idx));
  assign rel_abort_hit = abort_range && rel_valid && rel_range && (rel_idx == abort_idx);
  assign look_idx   = look_buf[IDX_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ref_owned_q <= '0;
      ref_slot_q  <= '0;
      ref_valid_q <= '0;
      ref_pend_q  <= '0;
    end else begin
      if (inv_valid && inv_range && !ref_owned_q[inv_idx]
          && !(acq_valid && exp_grant && (acq_idx == inv_idx))) begin
        ref_valid_q[inv_idx] <= 1'b0;
      end

      if (rel_valid && rel_range) begin
        ref_owned_q[rel_idx] <= 1'b0;
        ref_valid_q[rel_idx] <= exp_after;
        ref_pend_q[rel_idx]  <= 1'b0;
        if (rel_flip) ref_slot_q[rel_idx] <= !ref_slot_q[rel_idx];
      end

      if (abort_range && !rel_abort_hit) begin
        if (abort_owned) ref_pend_q[abort_idx] <= 1'b1;
        else ref_valid_q[abort_idx] <= 1'b0;
      end

      if (acq_valid && exp_grant) ref_owned_q[acq_idx] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acq_valid && exp_grant) begin
      ref_owner_q[acq_idx] <= acq_job_id;
      if (acq_first || !ref_valid_q[acq_idx]) ref_seq_q[acq_idx] <= acq_seq;
    end
  end

  // answer expected in the cycle after a request
  logic exp_done_q;
  logic exp_grant_q;
  logic exp_bad_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      exp_done_q  <= 1'b0;
      exp_grant_q <= 1'b0;
      exp_bad_q   <= 1'b0;
    end else begin
      exp_done_q  <= acq_valid;
      exp_grant_q <= acq_valid && exp_grant;
      exp_bad_q   <= acq_valid && exp_bad;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_lock_done : assert property (@(posedge clk_i)
    !rst_ni || (acq_done == exp_done_q));

  a_lock_grant : assert property (@(posedge clk_i)
    !rst_ni || (acq_granted == exp_grant_q));

  a_lock_bad : assert property (@(posedge clk_i)
    !rst_ni || (acq_bad == exp_bad_q));

  a_lock_after : assert property (@(posedge clk_i)
    !rst_ni || !rel_valid || !rel_range || (rel_valid_after == exp_after));

  a_lock_abort_at_release : assert property (@(posedge clk_i)
    !rst_ni || !rel_abort_hit || !rel_valid_after);

  // The lookup index is data of the job at the FIFO head and may be unknown
  // in simulation while the FIFO is empty. The proof has no unknown values.
  logic look_known;

`ifdef MRN_PROOF
  assign look_known = 1'b1;
`else
  assign look_known = !$isunknown(look_buf);
`endif

  a_lock_slot : assert property (@(posedge clk_i)
    !rst_ni || !look_known || !look_range || (look_slot == ref_slot_q[look_idx]));

  a_lock_valid : assert property (@(posedge clk_i)
    !rst_ni || !look_known || (look_valid == (look_range && ref_valid_q[look_idx])));

  // Only the owner releases a buffer, so a buffer never has two owners.
  a_lock_release_owned : assert property (@(posedge clk_i)
    !rst_ni || !rel_valid || (rel_range && ref_owned_q[rel_idx]));

endmodule
