// =============================================================================
// mrn_tests_list_pkg.sv
// List decoding tests under random load and corner cases
// =============================================================================

package mrn_tests_list_pkg;
  import mrn_cfg_pkg::*;
  import mrn_tb_pkg::*;
  import mrn_tb_env_pkg::*;
  import mrn_tests_pkg::*;

  // ===========================================================================
  // Test selection
  // ===========================================================================
  function automatic mrn_test mrn_list_test_select(string name);
    case (name)
      default: return null;
    endcase
  endfunction

endpackage
