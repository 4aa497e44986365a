// =============================================================================
// mrn_tbl_if.sv
// Construction table writes into a consumer's input buffer
// =============================================================================

// Word formats by kind:
//   TBL_FROZEN  addr = u / 64, data bit b = 1 when u index 64*addr+b is frozen
//   TBL_PC      addr = u / 64, data bit b = 1 when u index 64*addr+b is a PC bit
//   TBL_NODE    addr = id / 16, data[4*k +: 4] = node_e of heap node 16*addr+k
//               (root is id 1, children of id i are 2i and 2i+1, id 0 unused,
//               leaves are ids N to 2N-1 and are never special)
//   TBL_CRC     addr = k, data[23:0] = syndrome column of the k-th information
//               bit in decoding order; addr = K holds the initial syndrome.
//               Syndrome bit 23 stands for the first CRC bit. A path starts
//               from the initial syndrome, XORs the column of every bit it
//               decides as 1, and passes when it ends at {8'h00, rnti}
//               (DEC_DCI only)
//   TBL_ILV     addr = k, data[7:0] = source index of interleaved bit k
//   TBL_HDR     last write of a job; job and code carry the header, and the
//               buffer half holding the tables is complete after it
interface mrn_tbl_if;
  import mrn_pkg::*;

  logic                  valid;
  logic                  ready;
  logic                  buf_sel;
  tbl_kind_e             kind;
  logic [TBL_ADDR_W-1:0] addr;
  logic [TBL_DATA_W-1:0] data;
  job_t                  job;
  code_t                 code;

  modport src (output valid, buf_sel, kind, addr, data, job, code, input ready);
  modport dst (input valid, buf_sel, kind, addr, data, job, code, output ready);
  modport mon (input valid, ready, buf_sel, kind, addr, data, job, code);
endinterface
