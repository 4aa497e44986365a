// =============================================================================
// mrn_rpt_if.sv
// Job report from a unit to the retire point in mrn_sched
// =============================================================================

// A unit reports a job only after every data write of that job has its B
// response. metric and cycles are meaningful only from the unit that ends
// the job (an engine for a decode, mrn_enc for an encode). mrn_rrec reports
// every combining job and every job that fails in rate recovery, before it
// hands the job's buffer to the engine, which reports the job as well.
interface mrn_rpt_if;
  import mrn_pkg::*;

  logic                valid;
  logic                ready;
  logic [JOB_ID_W-1:0] job_id;
  status_e             status;
  logic [METRIC_W-1:0] metric;
  logic [CYCLE_W-1:0]  cycles;

  modport src (output valid, job_id, status, metric, cycles, input ready);
  modport dst (input valid, job_id, status, metric, cycles, output ready);
  modport mon (input valid, ready, job_id, status, metric, cycles);
endinterface
