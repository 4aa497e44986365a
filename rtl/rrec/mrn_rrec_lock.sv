// =============================================================================
// mrn_rrec_lock.sv
// Combining buffer lock table
// =============================================================================

module mrn_rrec_lock
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,

  mrn_lock_if.rrec          lock,
  mrn_comb_if.rrec          comb,

  // state of the buffer a combining job owns
  input  logic [CBUF_W-1:0] look_buf_i,
  output logic              look_slot_o,
  output logic              look_valid_o
);

  localparam int unsigned IDX_W = (NUM_COMB_BUFS > 1) ? $clog2(NUM_COMB_BUFS) : 1;

  typedef struct packed {
    logic [3:0]        op;
    logic [ALEN_W-1:0] a_len;
    logic [ELEN_W-1:0] e_len;
  } seq_t;

  // ---------------------------------------------------------------------------
  // Table state
  // ---------------------------------------------------------------------------
  logic [NUM_COMB_BUFS-1:0] owned_q;
  logic [NUM_COMB_BUFS-1:0] slot_q;
  logic [NUM_COMB_BUFS-1:0] cvalid_q;
  logic [NUM_COMB_BUFS-1:0] inv_pend_q;
  // The owner is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_ID_W-1:0]      owner_q [NUM_COMB_BUFS];
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t                     seq_q   [NUM_COMB_BUFS];

  // ---------------------------------------------------------------------------
  // Acquire
  // ---------------------------------------------------------------------------
  logic             acq_in_range;
  logic [IDX_W-1:0] acq_idx;
  seq_t             acq_seq;
  logic             acq_free;
  logic             acq_match;
  logic             acq_bad;
  logic             acq_grant;
  logic             acq_store;

  assign acq_in_range = (32'(lock.acq_buf) < NUM_COMB_BUFS);
  assign acq_idx      = lock.acq_buf[IDX_W-1:0];
  assign acq_seq      = '{op: lock.acq_op, a_len: lock.acq_a_len, e_len: lock.acq_e_len};
  assign acq_free     = acq_in_range && !owned_q[acq_idx];
  assign acq_match    = (seq_q[acq_idx] == acq_seq);
  assign acq_store    = lock.acq_first || !cvalid_q[acq_idx];

  // A buffer index outside the build is refused as bad rather than aliased.
  assign acq_bad   = lock.acq_valid && (!acq_in_range || (acq_free && !acq_store && !acq_match));
  assign acq_grant = lock.acq_valid && acq_free && !acq_bad;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lock.acq_done    <= 1'b0;
      lock.acq_granted <= 1'b0;
      lock.acq_bad     <= 1'b0;
    end else begin
      lock.acq_done    <= lock.acq_valid;
      lock.acq_granted <= acq_grant;
      lock.acq_bad     <= acq_bad;
    end
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] rel_idx;
  logic             rel_in_range;
  logic             rel_cvalid;

  assign rel_idx      = lock.rel_buf[IDX_W-1:0];
  assign rel_in_range = (32'(lock.rel_buf) < NUM_COMB_BUFS);

  always_comb begin
    if (inv_pend_q[rel_idx]) begin
      rel_cvalid = 1'b0;
    end else if (lock.rel_flip) begin
      rel_cvalid = !lock.rel_last;
    end else if (lock.rel_first) begin
      rel_cvalid = 1'b0;
    end else begin
      rel_cvalid = cvalid_q[rel_idx];
    end
  end

  assign lock.rel_valid_after = lock.rel_valid ? rel_cvalid : (rel_in_range && cvalid_q[rel_idx]);

  // ---------------------------------------------------------------------------
  // Invalidate
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] inv_idx;
  logic             inv_apply;

  // An invalidate meeting a granted acquire of the same buffer is ignored,
  // because the buffer has an owner from that cycle on.
  assign inv_idx   = comb.inv_buf[IDX_W-1:0];
  assign inv_apply = comb.inv_valid && (32'(comb.inv_buf) < NUM_COMB_BUFS) && !owned_q[inv_idx]
                     && !(acq_grant && (acq_idx == inv_idx));

  // The abort invalidate is never dropped. On an owned buffer, or one granted
  // in the same cycle, it waits for the release.
  logic [IDX_W-1:0] abort_inv_idx;
  logic             abort_inv_range;
  logic             abort_inv_owned;

  assign abort_inv_idx   = lock.inv_buf[IDX_W-1:0];
  assign abort_inv_range = lock.inv_valid && (32'(lock.inv_buf) < NUM_COMB_BUFS);
  assign abort_inv_owned = owned_q[abort_inv_idx] || (acq_grant && (acq_idx == abort_inv_idx));

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owned_q    <= '0;
      slot_q     <= '0;
      cvalid_q   <= '0;
      inv_pend_q <= '0;
    end else begin
      if (inv_apply) cvalid_q[inv_idx] <= 1'b0;

      if (lock.rel_valid && rel_in_range) begin
        owned_q[rel_idx]    <= 1'b0;
        cvalid_q[rel_idx]   <= rel_cvalid;
        inv_pend_q[rel_idx] <= 1'b0;
        if (lock.rel_flip) slot_q[rel_idx] <= !slot_q[rel_idx];
      end

      if (abort_inv_range) begin
        if (abort_inv_owned) inv_pend_q[abort_inv_idx] <= 1'b1;
        else cvalid_q[abort_inv_idx] <= 1'b0;
      end

      if (acq_grant) owned_q[acq_idx] <= 1'b1;
    end
  end

  // owner and parameters, data only
  always_ff @(posedge clk_i) begin
    if (acq_grant) begin
      owner_q[acq_idx] <= lock.acq_job_id;
      if (acq_store) seq_q[acq_idx] <= acq_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  assign look_slot_o  = slot_q[look_buf_i[IDX_W-1:0]];
  assign look_valid_o = cvalid_q[look_buf_i[IDX_W-1:0]] && (32'(look_buf_i) < NUM_COMB_BUFS);

endmodule
