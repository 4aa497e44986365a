// =============================================================================
// mrn_dec_llr_if.sv
// Penalties and LLR bank pointers between mrn_sc and mrn_list
// =============================================================================

// pen_valid carries one penalty per path for every NODE chunk, already
// resolved for the path's decision. llr_ptr[l][s] is the path whose bank
// holds stage s of path l.
interface mrn_dec_llr_if;
  import mrn_cfg_pkg::*;
  import mrn_eng_pkg::*;

  logic                                         pen_valid;
  logic [MAX_L-1:0][     PEN_W-1:0]             pen;
  logic [MAX_L-1:0][NUM_STAGES-1:0][SLOT_W-1:0] llr_ptr;

  modport sc(output pen_valid, pen, input llr_ptr);
  modport list(input pen_valid, pen, output llr_ptr);
  modport mon(input pen_valid, pen, llr_ptr);
endinterface
