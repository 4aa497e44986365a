// =============================================================================
// mrn_tb_upset_pkg.sv
// Upsets of single copies of triplicated registers
// =============================================================================

package mrn_tb_upset_pkg;

  typedef struct {
    string       path;
    int unsigned width;
  } copy_t;

  // ===========================================================================
  // Copies enrolled at time 0
  // ===========================================================================
  copy_t       copies[$];

  // ===========================================================================
  // Upset of the next clock edge
  // ===========================================================================
  bit          armed;
  int unsigned target;
  int unsigned target_bit;
  int unsigned flips;
  event        changed;

  function automatic int unsigned enrol(string path, int unsigned width);
    copy_t entry;
    entry.path  = path;
    entry.width = width;
    copies.push_back(entry);
    return copies.size() - 1;
  endfunction

  // Both are called between edges, and an upset is disarmed after exactly
  // one edge.
  function automatic void arm(int unsigned index, int unsigned bit_index);
    target     = index;
    target_bit = bit_index;
    armed      = 1'b1;
    ->changed;
  endfunction

  function automatic void disarm();
    armed = 1'b0;
    ->changed;
  endfunction

  function automatic void flipped();
    flips++;
  endfunction

endpackage
