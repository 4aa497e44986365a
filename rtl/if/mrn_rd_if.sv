// =============================================================================
// mrn_rd_if.sv
// Byte-stream read channel between a client and mrn_dma
// =============================================================================

// A request asks for len bytes from any byte address. The data channel returns
// them as a packed byte stream in request order: byte k of the stream sits in
// data[8*(k%16) +: 8] of beat k/16, every beat but the last carries 16 bytes,
// and last marks the final beat of a request. err is set on every beat whose
// bytes came from a transaction with an error response; the stream always
// completes with the requested length.
interface mrn_rd_if;
  import mrn_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;
  logic [15:0]           req_len;

  logic                  dat_valid;
  logic                  dat_ready;
  logic [AXI_DATA_W-1:0] dat_data;
  logic [4:0]            dat_bytes;
  logic                  dat_last;
  logic                  dat_err;

  modport client (
    output req_valid, req_addr, req_len, dat_ready,
    input  req_ready, dat_valid, dat_data, dat_bytes, dat_last, dat_err
  );

  modport dma (
    input  req_valid, req_addr, req_len, dat_ready,
    output req_ready, dat_valid, dat_data, dat_bytes, dat_last, dat_err
  );

  modport mon (
    input req_valid, req_ready, req_addr, req_len,
    input dat_valid, dat_ready, dat_data, dat_bytes, dat_last, dat_err
  );
endinterface
