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

  localparam int unsigned NB    = NUM_COMB_BUFS;
  localparam int unsigned IDX_W = (NB > 1) ? $clog2(NB) : 1;

  typedef struct packed {
    logic [3:0]        op;
    logic [ALEN_W-1:0] a_len;
    logic [ELEN_W-1:0] e_len;
  } seq_t;

  // ---------------------------------------------------------------------------
  // Table state
  // ---------------------------------------------------------------------------
  logic [NB-1:0]       owned_q;
  logic [NB-1:0]       slot_q;
  logic [NB-1:0]       cvalid_q;
  logic [NB-1:0]       inv_pend_q;
  // The owner is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [JOB_ID_W-1:0] owner_q [NB];
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t                seq_q   [NB];

  // ---------------------------------------------------------------------------
  // Registered release
  // ---------------------------------------------------------------------------
  // A release is written into the table one cycle after the retire point
  // sends it, to keep the table's update logic off the retire path. Every
  // request and lookup reads the table through the view below, which has the
  // registered release applied, so the delay cannot be seen at the ports.
  logic             rel_pend_q;
  logic [IDX_W-1:0] rel_idx_q;
  logic             rel_flip_q;
  logic             rel_last_q;
  logic             rel_first_q;

  // An abort invalidate is applied one cycle after the request in the same
  // way, to keep the retire point's send logic off the table's update.
  // owned_q then holds the owners of the request cycle, grants included.
  logic             abort_pend_q;
  logic [IDX_W-1:0] abort_idx_q;

  logic [NB-1:0]    rel_hit;
  logic [NB-1:0]    abort_hit;
  logic [NB-1:0]    owned;
  logic [NB-1:0]    slot;
  logic [NB-1:0]    cvalid;
  logic [NB-1:0]    inv_pend;

  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      rel_hit[b]   = rel_pend_q && (rel_idx_q == IDX_W'(b));
      abort_hit[b] = abort_pend_q && (abort_idx_q == IDX_W'(b));
    end
  end

  // table after the registered release and abort invalidate
  always_comb begin
    for (int unsigned b = 0; b < NB; b++) begin
      owned[b]    = owned_q[b] && !rel_hit[b];
      slot[b]     = slot_q[b] ^ (rel_hit[b] && rel_flip_q);
      inv_pend[b] = (inv_pend_q[b] || (abort_hit[b] && owned_q[b])) && !rel_hit[b];
      if (abort_hit[b] && !owned_q[b]) begin
        cvalid[b] = 1'b0;
      end else if (!rel_hit[b]) begin
        cvalid[b] = cvalid_q[b];
      end else if (inv_pend_q[b] || abort_hit[b]) begin
        cvalid[b] = 1'b0;
      end else if (rel_flip_q) begin
        cvalid[b] = !rel_last_q;
      end else if (rel_first_q) begin
        cvalid[b] = 1'b0;
      end else begin
        cvalid[b] = cvalid_q[b];
      end
    end
  end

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

  assign acq_in_range = (32'(lock.acq_buf) < NB);
  assign acq_idx      = lock.acq_buf[IDX_W-1:0];
  assign acq_seq      = '{op: lock.acq_op, a_len: lock.acq_a_len, e_len: lock.acq_e_len};
  assign acq_free     = acq_in_range && !owned[acq_idx];
  assign acq_match    = (seq_q[acq_idx] == acq_seq);
  assign acq_store    = lock.acq_first || !cvalid[acq_idx];

  // A buffer index outside the build is refused as bad and changes no entry.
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
  // Abort invalidate
  // ---------------------------------------------------------------------------
  // Waits on an owned buffer, or one granted in the same cycle, for the
  // owner's release. A release in the same cycle takes it at once.
  logic [IDX_W-1:0] abort_inv_idx;
  logic             abort_inv_range;

  assign abort_inv_idx   = lock.inv_buf[IDX_W-1:0];
  assign abort_inv_range = lock.inv_valid && (32'(lock.inv_buf) < NB);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abort_pend_q <= 1'b0;
    end else begin
      abort_pend_q <= abort_inv_range;
    end
  end

  always_ff @(posedge clk_i) begin
    abort_idx_q <= abort_inv_idx;
  end

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------
  logic [IDX_W-1:0] rel_idx;
  logic             rel_in_range;
  logic             rel_abort_hit;
  logic             rel_cvalid;

  assign rel_idx       = lock.rel_buf[IDX_W-1:0];
  assign rel_in_range  = (32'(lock.rel_buf) < NB);
  assign rel_abort_hit = abort_inv_range && (abort_inv_idx == rel_idx);

  always_comb begin
    if (inv_pend[rel_idx] || rel_abort_hit) begin
      rel_cvalid = 1'b0;
    end else if (lock.rel_flip) begin
      rel_cvalid = !lock.rel_last;
    end else if (lock.rel_first) begin
      rel_cvalid = 1'b0;
    end else begin
      rel_cvalid = cvalid[rel_idx];
    end
  end

  assign lock.rel_valid_after = lock.rel_valid ? rel_cvalid : (rel_in_range && cvalid[rel_idx]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rel_pend_q <= 1'b0;
    end else begin
      rel_pend_q <= lock.rel_valid && rel_in_range;
    end
  end

  always_ff @(posedge clk_i) begin
    rel_idx_q   <= rel_idx;
    rel_flip_q  <= lock.rel_flip;
    rel_last_q  <= lock.rel_last;
    rel_first_q <= lock.rel_first;
  end

  // ---------------------------------------------------------------------------
  // Invalidate by register
  // ---------------------------------------------------------------------------
  // Ignored on an owned buffer and on one granted in the same cycle, because
  // the buffer has an owner from that cycle on. The grant is decided again
  // from the invalidated entry, so that the acquire's buffer meets only an
  // index compare on its way to the table update. On a free buffer this is
  // the grant rule of the acquire.
  logic [IDX_W-1:0] inv_idx;
  logic             inv_granted;
  logic             inv_apply;

  assign inv_idx     = comb.inv_buf[IDX_W-1:0];
  assign inv_granted = lock.acq_valid && acq_in_range && (acq_idx == inv_idx) &&
                       (lock.acq_first || !cvalid[inv_idx] || (seq_q[inv_idx] == acq_seq));
  assign inv_apply   = comb.inv_valid && (32'(comb.inv_buf) < NB) && !owned[inv_idx]
                       && !inv_granted;

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------
  // A release sent in this cycle still owns its buffer here. The abort
  // invalidate it meets is marked pending in the next cycle and applied by
  // the registered release there, as rel_valid_after has already reported.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owned_q    <= '0;
      slot_q     <= '0;
      cvalid_q   <= '0;
      inv_pend_q <= '0;
    end else begin
      owned_q    <= owned;
      slot_q     <= slot;
      cvalid_q   <= cvalid;
      inv_pend_q <= inv_pend;

      if (inv_apply) cvalid_q[inv_idx] <= 1'b0;

      if (acq_grant) owned_q[acq_idx] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Owner and parameters
  // ---------------------------------------------------------------------------
  // Written one cycle after the grant, to keep the write enables of every
  // entry off the acquire decision. The buffer is owned from the grant on,
  // so no acquire reads the entry before the write.
  logic                grant_q;
  logic                store_q;
  logic [IDX_W-1:0]    grant_idx_q;
  logic [JOB_ID_W-1:0] grant_job_q;
  seq_t                grant_seq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
      store_q <= 1'b0;
    end else begin
      grant_q <= acq_grant;
      store_q <= acq_grant && acq_store;
    end
  end

  always_ff @(posedge clk_i) begin
    grant_idx_q <= acq_idx;
    grant_job_q <= lock.acq_job_id;
    grant_seq_q <= acq_seq;
  end

  always_ff @(posedge clk_i) begin
    if (grant_q) owner_q[grant_idx_q] <= grant_job_q;
    if (store_q) seq_q[grant_idx_q] <= grant_seq_q;
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  assign look_slot_o  = slot[look_buf_i[IDX_W-1:0]];
  assign look_valid_o = cvalid[look_buf_i[IDX_W-1:0]] && (32'(look_buf_i) < NB);

endmodule
