// =============================================================================
// mrn_cpl_if.sv
// Completion hand-off from the retire point to mrn_cpl
// =============================================================================

// done pulses once per accepted record after its write has a B response;
// done_err says that the write failed and the record is still owed.
interface mrn_cpl_if;
  import mrn_pkg::*;

  logic                valid;
  logic                ready;
  logic [JOB_ID_W-1:0] job_id;
  logic [GRP_W-1:0]    irq_group;
  cpl_rec_t            rec;

  logic                done;
  logic [JOB_ID_W-1:0] done_job_id;
  logic                done_err;

  modport src (output valid, job_id, irq_group, rec, input ready, done, done_job_id, done_err);
  modport dst (input valid, job_id, irq_group, rec, output ready, done, done_job_id, done_err);
  modport mon (input valid, ready, job_id, irq_group, rec, done, done_job_id, done_err);
endinterface
