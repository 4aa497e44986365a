// =============================================================================
// mrn_wr_if.sv
// Write channel between a client and mrn_dma
// =============================================================================

// A request writes beats 16-byte words from a 16-byte aligned address. The
// client then supplies exactly that many data beats, the last one with last
// set. mrn_dma splits the request into bursts and pulses rsp_valid once per
// request, after every burst of it has its B response; rsp_err is set when any
// of them had an error response. Requests of one client complete in order.
interface mrn_wr_if;
  import mrn_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [10:0]           req_beats;

  logic                  dat_valid;
  logic                  dat_ready;
  logic [AXI_DATA_W-1:0] dat_data;
  logic [AXI_STRB_W-1:0] dat_strb;
  logic                  dat_last;

  logic                  rsp_valid;
  logic                  rsp_err;

  modport client (
    output req_valid, req_addr, req_beats, dat_valid, dat_data, dat_strb, dat_last,
    input  req_ready, dat_ready, rsp_valid, rsp_err
  );

  modport dma (
    input  req_valid, req_addr, req_beats, dat_valid, dat_data, dat_strb, dat_last,
    output req_ready, dat_ready, rsp_valid, rsp_err
  );

  modport mon (
    input req_valid, req_ready, req_addr, req_beats, dat_valid, dat_ready,
    input dat_data, dat_strb, dat_last, rsp_valid, rsp_err
  );
endinterface
