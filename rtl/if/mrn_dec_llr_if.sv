// =============================================================================
// mrn_dec_llr_if.sv
// Penalties and LLR bank pointers between mrn_sc and mrn_list
// =============================================================================

// pen_valid carries one penalty per path for every NODE chunk, already
// resolved for the path's decision. llr_ptr[l][s] is the path whose bank
// holds stage s of path l. pen_zero and pen_one are the penalties of the two
// candidates of a fork step, valid with pen_valid. spec_valid carries, for
// a Rate-1 or single-parity-check node, every path's hard decisions, their
// parity and the MAX_L least reliable positions with their magnitudes.
interface mrn_dec_llr_if;
  import mrn_cfg_pkg::*;
  import mrn_eng_pkg::*;

  logic                                          pen_valid;
  logic [MAX_L-1:0][      PEN_W-1:0]             pen;
  logic [MAX_L-1:0][      PEN_W-1:0]             pen_zero;
  logic [MAX_L-1:0][      PEN_W-1:0]             pen_one;
  logic [MAX_L-1:0][ NUM_STAGES-1:0][SLOT_W-1:0] llr_ptr;
  logic                                          spec_valid;
  logic [MAX_L-1:0][PE_PER_PATH-1:0]             spec_hd;
  logic [MAX_L-1:0]                              spec_odd;
  logic [MAX_L-1:0][      MAX_L-1:0][ LOG_P-1:0] spec_pos;
  logic [MAX_L-1:0][      MAX_L-1:0][ MAG_W-1:0] spec_mag;

  modport sc(
      output pen_valid, pen, pen_zero, pen_one, spec_valid, spec_hd, spec_odd, spec_pos, spec_mag,
      input llr_ptr
  );
  modport list(
      input pen_valid, pen, pen_zero, pen_one, spec_valid, spec_hd, spec_odd, spec_pos, spec_mag,
      output llr_ptr
  );
  modport mon(
      input pen_valid, pen, pen_zero, pen_one, spec_valid, spec_hd, spec_odd, spec_pos, spec_mag,
      input llr_ptr
  );
endinterface
