// =============================================================================
// mrn_comb_if.sv
// Combining buffer settings and commands from mrn_csr to mrn_rrec
// =============================================================================

interface mrn_comb_if;
  import mrn_pkg::*;

  logic [AXI_ADDR_W-1:0] base;
  logic                  inv_valid;
  logic [CBUF_W-1:0]     inv_buf;

  modport csr (output base, inv_valid, inv_buf);
  modport rrec (input base, inv_valid, inv_buf);
endinterface
