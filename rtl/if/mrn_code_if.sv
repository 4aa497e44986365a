// =============================================================================
// mrn_code_if.sv
// Job with derived code parameters from mrn_cons
// =============================================================================

// mrn_cons forwards a job here before it writes the job's tables. A job with
// code.bad set carries no tables and is only passed on so that its consumer
// reports it with BAD_DESC in order.
interface mrn_code_if;
  import mrn_pkg::*;

  logic  valid;
  logic  ready;
  job_t  job;
  code_t code;

  modport src (output valid, job, code, input ready);
  modport dst (input valid, job, code, output ready);
  modport mon (input valid, ready, job, code);
endinterface
