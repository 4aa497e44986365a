// =============================================================================
// mrn_enc_tbl.sv
// Double-buffered construction tables of the encoder
// =============================================================================

module mrn_enc_tbl
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    mrn_tbl_if.dst tbl,

    input  logic             use_buf_i,
    input  logic             release_i,
    output logic             ready_o,
    output logic [MAX_N-1:0] frozen_o,
    output logic [MAX_N-1:0] pc_o,
    input  logic [      7:0] ilv_index_i[4],
    output logic [      7:0] ilv_data_o [4]
);

  localparam int unsigned WORDS = MAX_N / TBL_DATA_W;
  localparam int unsigned IL_MAX = 164;

  logic [TBL_DATA_W-1:0] frozen_q   [2][ WORDS];
  logic [TBL_DATA_W-1:0] pc_q       [2][ WORDS];
  logic [           7:0] ilv_q      [2][IL_MAX];
  logic [           1:0] complete_q;
  logic                  write;

  // A half takes writes only while it holds no complete job
  assign tbl.ready = !complete_q[tbl.buf_sel];
  assign write     = tbl.valid && tbl.ready;

  // ---------------------------------------------------------------------------
  // Completion flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      complete_q <= '0;
    end else begin
      if (release_i) complete_q[use_buf_i] <= 1'b0;
      if (write && (tbl.kind == TBL_HDR)) complete_q[tbl.buf_sel] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (write) begin
      case (tbl.kind)
        TBL_FROZEN: frozen_q[tbl.buf_sel][tbl.addr[3:0]] <= tbl.data;
        TBL_PC:     pc_q[tbl.buf_sel][tbl.addr[3:0]] <= tbl.data;
        TBL_ILV: begin
          if (tbl.addr < TBL_ADDR_W'(IL_MAX)) ilv_q[tbl.buf_sel][tbl.addr[7:0]] <= tbl.data[7:0];
        end
        default:    ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------
  assign ready_o = complete_q[use_buf_i];

  for (genvar w = 0; w < WORDS; w++) begin : g_word
    assign frozen_o[TBL_DATA_W*w+:TBL_DATA_W] = frozen_q[use_buf_i][w];
    assign pc_o[TBL_DATA_W*w+:TBL_DATA_W]     = pc_q[use_buf_i][w];
  end

  for (genvar l = 0; l < 4; l++) begin : g_ilv
    assign ilv_data_o[l] = (ilv_index_i[l] < 8'(IL_MAX)) ? ilv_q[use_buf_i][ilv_index_i[l]] : '0;
  end

endmodule
