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

  function automatic int unsigned enrol(string path, int unsigned width);
    copy_t entry;
    entry.path  = path;
    entry.width = width;
    copies.push_back(entry);
    return copies.size() - 1;
  endfunction

  function automatic bit hits(int unsigned index);
    return armed && target == index;
  endfunction

  function automatic void flipped();
    flips++;
  endfunction

endpackage
