// =============================================================================
// mrn_tests_irq_pkg.sv
// Interrupt coalescing, statistics and bus limit tests
// =============================================================================

package mrn_tests_irq_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_irq_test_select(string name);
    case (name)
      default: return null;
    endcase
  endfunction

endpackage
