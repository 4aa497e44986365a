// =============================================================================
// engine_tb.f
// Engine testbench around the netlists
// =============================================================================

+incdir+dv/model
rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/sc/mrn_eng_pkg.sv
rtl/if/mrn_tbl_if.sv
rtl/if/mrn_llr_if.sv
rtl/if/mrn_eng_if.sv
rtl/if/mrn_ctl_if.sv
rtl/if/mrn_wr_if.sv
rtl/if/mrn_rpt_if.sv
rtl/if/mrn_dec_op_if.sv
rtl/if/mrn_dec_llr_if.sv
rtl/if/mrn_dec_bit_if.sv
dv/unit/engine/eng_tb_if.sv
dv/unit/engine/eng_tb_pkg.sv
dv/unit/engine/tb.sv
