// =============================================================================
// stubs.sv
// Construction sub-units with free outputs
// =============================================================================

// Every output is a free input of the miter, the same in both copies.

module mrn_cons_param
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input  logic              clk_i,
    input  logic              capture_i,
    input  logic [       3:0] op_i,
    input  logic [ALEN_W-1:0] a_len_i,
    input  logic [ELEN_W-1:0] e_len_i,
    output code_t             code_o,
    output logic [KLEN_W-1:0] sel_total_o,
    output logic [KLEN_W-1:0] pf_limit_o
);

  assign code_o      = miter.free_code;
  assign sel_total_o = miter.free_sel_total;
  assign pf_limit_o  = miter.free_pf_limit;

endmodule

module mrn_cons_rel
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
#(
    parameter int unsigned LANES = 16
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic [NLOG_W-1:0] n_log_i,
    input  logic [ELEN_W-1:0] e_len_i,
    input  rm_mode_e          rm_mode_i,
    input  logic [KLEN_W-1:0] k_len_i,
    input  logic [KLEN_W-1:0] sel_total_i,
    input  logic              n_pc_wm_i,
    input  logic [KLEN_W-1:0] pf_limit_i,
    output logic              done_o,
    output logic [ MAX_N-1:0] sel_o,
    output logic [ MAX_N-1:0] pc_o
);

  assign done_o = miter.free_rel_done;
  assign sel_o  = miter.free_sel;
  assign pc_o   = miter.free_pc;

endmodule

module mrn_cons_ilv #(
    parameter int unsigned LANES = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_i,
    input  logic [7:0] k_len_i,
    output logic       done_o,
    input  logic [7:0] read_index_i,
    output logic [7:0] read_data_o,
    output logic [7:0] head_o       [2]
);

  assign done_o      = miter.free_ilv_done;
  assign read_data_o = miter.free_ilv_data;
  assign head_o[0]   = miter.free_ilv_head[0];
  assign head_o[1]   = miter.free_ilv_head[1];

endmodule

module mrn_cons_node
  import mrn_pkg::*;
  import mrn_cfg_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  load_i,
    input  logic                  reduce_i,
    input  logic                  capture_i,
    input  logic [     MAX_N-1:0] frozen_i,
    input  logic [     MAX_N-1:0] info_i,
    input  logic                  list_gt1_i,
    input  logic [    NLOG_W-1:0] n_log_i,
    input  logic [           4:0] word_i,
    output logic [    NLOG_W-1:0] level_o,
    output logic [TBL_DATA_W-1:0] word_data_o,
    output logic [TBL_DATA_W-1:0] root_word_o
);

  assign level_o     = miter.free_level;
  assign word_data_o = miter.free_word_data;
  assign root_word_o = miter.free_root_word;

endmodule
