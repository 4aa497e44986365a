// =============================================================================
// mrn_sched_table_view.sv
// Job table names that the scheduler testbench reads
// =============================================================================

// The scheduler testbench reads these job table names, to count early
// releases and drops of owed jobs, and to print the table when traffic does
// not drain. The netlist
// has no such names, so this stand-in holds them at x.
module mrn_sched_table_view
  import mrn_cfg_pkg::*;
;

  logic [7:0] state_q    [JOB_ENTRIES];
  logic [7:0] queue_q    [JOB_ENTRIES];
  logic [7:0] ring_idx_q [JOB_ENTRIES];
  logic       op_dec_q   [JOB_ENTRIES];
  logic [1:0] resv_q     [NUM_ENGINES];
  logic [7:0] dec_pend_q;
  logic [7:0] enc_pend_q;
  logic [JOB_ENTRIES-1:0] early;
  logic [JOB_ENTRIES-1:0] owe_q;

endmodule
