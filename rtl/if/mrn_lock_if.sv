// =============================================================================
// mrn_lock_if.sv
// Combining lock requests from mrn_sched to the lock table in mrn_rrec
// =============================================================================

// An acquire is answered in the cycle after acq_valid with acq_done and
// acq_granted; acq_bad says that the job's (op, A, E) do not match a valid
// buffer and the job gets BAD_DESC. A release at retirement flips the slot
// when rel_flip is set and updates contents-valid as the specification gives.
// rel_valid_after gives contents-valid of rel_buf after the release, and
// without rel_valid its present value, so a record that releases nothing
// shows the buffer as it is.
// inv_valid clears contents-valid of a buffer for an aborted COMB_FIRST job
// that never held the lock. An owned buffer keeps the request until its
// owner releases it, and that release then leaves the buffer invalid. A
// request in the cycle of the owner's release is taken by that release.
interface mrn_lock_if;
  import mrn_pkg::*;

  logic                acq_valid;
  logic [JOB_ID_W-1:0] acq_job_id;
  logic [CBUF_W-1:0]   acq_buf;
  logic [3:0]          acq_op;
  logic [ALEN_W-1:0]   acq_a_len;
  logic [ELEN_W-1:0]   acq_e_len;
  logic                acq_first;
  logic                acq_done;
  logic                acq_granted;
  logic                acq_bad;

  logic                rel_valid;
  logic [CBUF_W-1:0]   rel_buf;
  logic                rel_flip;
  logic                rel_last;
  logic                rel_first;
  logic                rel_valid_after;

  logic                inv_valid;
  logic [CBUF_W-1:0]   inv_buf;

  modport sched (
    output acq_valid, acq_job_id, acq_buf, acq_op, acq_a_len, acq_e_len, acq_first,
    output rel_valid, rel_buf, rel_flip, rel_last, rel_first, inv_valid, inv_buf,
    input  acq_done, acq_granted, acq_bad, rel_valid_after
  );

  modport rrec (
    input  acq_valid, acq_job_id, acq_buf, acq_op, acq_a_len, acq_e_len, acq_first,
    input  rel_valid, rel_buf, rel_flip, rel_last, rel_first, inv_valid, inv_buf,
    output acq_done, acq_granted, acq_bad, rel_valid_after
  );
endinterface
