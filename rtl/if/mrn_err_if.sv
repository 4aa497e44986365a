// =============================================================================
// mrn_err_if.sv
// Error log entry push into mrn_cpl
// =============================================================================

// The log always takes a push; when it is full the entry is dropped and the
// overflow flag is set.
interface mrn_err_if;
  import mrn_pkg::*;

  logic       valid;
  err_entry_t entry;

  modport src (output valid, entry);
  modport dst (input valid, entry);
endinterface
