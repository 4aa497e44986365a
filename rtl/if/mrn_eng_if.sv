// =============================================================================
// mrn_eng_if.sv
// Engine input buffer and state between mrn_sched and one decode engine
// =============================================================================

// rel_valid pulses once per dispatched job when the engine gives its input
// buffer back, after the decode or after skipping a job that failed before
// decoding. busy is high while the engine decodes.
interface mrn_eng_if;
  logic rel_valid;
  logic rel_buf;
  // rel_recall with rel_valid says that the job was not decoded and that the
  // engine reports nothing else for it. The engine recalls a job while it is
  // offline, which sends the job back to the waiting list, and drops a job of
  // an aborted queue that waits behind a running decode, which the scheduler
  // ends as aborted.
  logic rel_recall;
  logic busy;
  logic offline;

  modport sched (input rel_valid, rel_buf, rel_recall, busy, output offline);
  modport eng (output rel_valid, rel_buf, rel_recall, busy, input offline);
  modport mon (input rel_valid, rel_buf, rel_recall, busy, offline);
endinterface
