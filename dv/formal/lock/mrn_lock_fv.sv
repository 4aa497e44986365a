// =============================================================================
// mrn_lock_fv.sv
// Proof harness of the combining lock table
// =============================================================================

module mrn_lock_fv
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
  input logic                rel_valid,
  input logic [CBUF_W-1:0]   rel_buf,
  input logic                rel_flip,
  input logic                rel_last,
  input logic                rel_first,
  input logic                inv_valid,
  input logic [CBUF_W-1:0]   inv_buf,
  input logic [CBUF_W-1:0]   look_buf
);

  mrn_lock_if lock ();
  mrn_comb_if comb ();

  logic look_slot;
  logic look_valid;

  assign lock.acq_valid  = acq_valid;
  assign lock.acq_job_id = acq_job_id;
  assign lock.acq_buf    = acq_buf;
  assign lock.acq_op     = acq_op;
  assign lock.acq_a_len  = acq_a_len;
  assign lock.acq_e_len  = acq_e_len;
  assign lock.acq_first  = acq_first;
  assign lock.rel_valid  = rel_valid;
  assign lock.rel_buf    = rel_buf;
  assign lock.rel_flip   = rel_flip;
  assign lock.rel_last   = rel_last;
  assign lock.rel_first  = rel_first;
  assign comb.base       = '0;
  assign comb.inv_valid  = inv_valid;
  assign comb.inv_buf    = inv_buf;

  mrn_rrec_lock u_lock (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lock        (lock),
    .comb        (comb),
    .look_buf_i  (look_buf),
    .look_slot_o (look_slot),
    .look_valid_o(look_valid)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // The scheduler releases only a buffer that its job owns. Ownership is
  // followed here from the answers, as the scheduler sees them.
  localparam int unsigned IDX_W = (NUM_COMB_BUFS > 1) ? $clog2(NUM_COMB_BUFS) : 1;

  logic [NUM_COMB_BUFS-1:0] held_q;
  logic [IDX_W-1:0]         asked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      if (rel_valid) held_q[rel_buf[IDX_W-1:0]] <= 1'b0;
      if (lock.acq_done && lock.acq_granted) held_q[asked_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) if (acq_valid) asked_q <= acq_buf[IDX_W-1:0];

  assume property (@(posedge clk_i)
    !rst_ni || !rel_valid || ((32'(rel_buf) < NUM_COMB_BUFS) && held_q[rel_buf[IDX_W-1:0]]));

endmodule
