// =============================================================================
// mrn_llr_if.sv
// Mother-code LLR writes from mrn_rrec into an engine input buffer
// =============================================================================

// data[6*i +: 6] is the signed LLR of mother-code position 16*addr+i. done
// marks the LLR half of buf_sel complete, on its own cycle with valid low;
// err with done says that the job failed in rate recovery and must not be
// decoded. The engine accepts every write, because a buffer is reserved
// before a job is dispatched into it.
interface mrn_llr_if;
  import mrn_pkg::*;

  logic                                valid;
  logic                                buf_sel;
  logic [LLR_ADDR_W-1:0]               addr;
  logic [LLR_PER_WORD*LLR_CH_W-1:0]    data;
  logic                                done;
  logic                                err;

  modport src (output valid, buf_sel, addr, data, done, err);
  modport dst (input  valid, buf_sel, addr, data, done, err);
  modport mon (input  valid, buf_sel, addr, data, done, err);
endinterface
