// =============================================================================
// mrn_stat_if.sv
// Statistics events from other units into mrn_cpl
// =============================================================================

// eng_report pulses when engine e's report of a job is accepted, with the
// job's cycle count on eng_cycles.
interface mrn_stat_if;
  import mrn_cfg_pkg::*;
  import mrn_pkg::*;

  logic [NUM_ENGINES-1:0] eng_report;
  logic [CYCLE_W-1:0]     eng_cycles [NUM_ENGINES];

  modport src (output eng_report, eng_cycles);
  modport dst (input eng_report, eng_cycles);
endinterface
