// =============================================================================
// mrn_dec_bit_if.sv
// Decisions and partial sums between mrn_sc and mrn_sel
// =============================================================================

// dec_valid pulses once per NODE operation with the decided bit of every
// path. psum holds the partial sums of a G chunk two cycles after the chunk
// is taken, aligned to the PE lanes. pc_bit is the bit a parity-check leaf
// takes next.
interface mrn_dec_bit_if;
  import mrn_cfg_pkg::*;

  logic                              dec_valid;
  logic [MAX_L-1:0]                  dec_bit;
  logic [MAX_L-1:0][PE_PER_PATH-1:0] psum;
  logic [MAX_L-1:0]                  pc_bit;

  modport sc(output dec_valid, dec_bit, input psum, pc_bit);
  modport sel(input dec_valid, dec_bit, output psum, pc_bit);
  modport mon(input dec_valid, dec_bit, psum, pc_bit);
endinterface
