// =============================================================================
// mrn_ctl_if.sv
// Abort broadcast from mrn_sched to the job units
// =============================================================================

// abort_q holds a bit per queue while that queue is being aborted. A unit may
// drop a job of such a queue at its next safe point. It still reports the
// job, except an engine that releases a waiting job as a recall.
interface mrn_ctl_if;
  import mrn_cfg_pkg::*;

  logic [NUM_QUEUES-1:0] abort_q;

  modport src (output abort_q);
  modport dst (input abort_q);
endinterface
