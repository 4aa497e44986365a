// =============================================================================
// mrn_job_if.sv
// Job dispatch from mrn_sched to mrn_cons
// =============================================================================

interface mrn_job_if;
  import mrn_pkg::*;

  logic valid;
  logic ready;
  job_t job;

  modport src (output valid, job, input ready);
  modport dst (input valid, job, output ready);
  modport mon (input valid, ready, job);
endinterface
