// =============================================================================
// mrn_sched_table_pkg.sv
// Job table entry states and status precedence
// =============================================================================

package mrn_sched_table_pkg;

  import mrn_pkg::*;

  typedef enum logic [2:0] {
    E_FREE  = 3'd0,
    E_FETCH = 3'd1,
    E_WAIT  = 3'd2,
    E_RUN   = 3'd3,
    E_DONE  = 3'd4,
    E_SENT  = 3'd5,
    E_OWED  = 3'd6
  } ent_state_e;

  // ---------------------------------------------------------------------------
  // Status precedence
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] status_rank(status_e status);
    case (status)
      ST_ABORTED:  return 3'd5;
      ST_BAD_DESC: return 3'd4;
      ST_AXI_ERR:  return 3'd3;
      ST_CRC_FAIL: return 3'd2;
      ST_OK:       return 3'd1;
      default:     return 3'd0;
    endcase
  endfunction

  function automatic status_e status_merge(status_e a, status_e b);
    return (status_rank(b) > status_rank(a)) ? b : a;
  endfunction

endpackage
