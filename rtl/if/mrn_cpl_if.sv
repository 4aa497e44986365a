// =============================================================================
// mrn_cpl_if.sv
// Completion hand-off from the retire point to mrn_cpl
// =============================================================================

// done pulses once per accepted record, in acceptance order, after the B
// response of the burst that held it. done_err says that the record is still
// owed: its burst failed, or an earlier record of its queue did. Records of a
// queue may be sent without waiting for their done pulses, but after a
// done_err no record of that queue may be sent until every record of it
// already sent has had its done pulse.
//
// The top bit of job_id marks a record from the tag buffer, whose lower bits
// hold its queue in place of a job-table entry. joined says that the next
// record of the same queue follows and must stay in the same burst, so a
// burst is not closed while it waits for that record.
interface mrn_cpl_if;
  import mrn_pkg::*;

  logic                valid;
  logic                ready;
  logic [JOB_ID_W:0]   job_id;
  logic [GRP_W-1:0]    irq_group;
  cpl_rec_t            rec;
  logic                joined;

  logic                done;
  logic [JOB_ID_W:0]   done_job_id;
  logic                done_err;

  modport src (output valid, job_id, irq_group, rec, joined, input ready, done, done_job_id, done_err);
  modport dst (input valid, job_id, irq_group, rec, joined, output ready, done, done_job_id, done_err);
  modport mon (input valid, ready, job_id, irq_group, rec, joined, done, done_job_id, done_err);
endinterface
