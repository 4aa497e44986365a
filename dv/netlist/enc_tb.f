// =============================================================================
// enc_tb.f
// Encoder testbench around the netlists
// =============================================================================

+incdir+dv/model
rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/pkg/mrn_tables_pkg.sv
rtl/if/mrn_job_if.sv
rtl/if/mrn_code_if.sv
rtl/if/mrn_tbl_if.sv
rtl/if/mrn_rd_if.sv
rtl/if/mrn_wr_if.sv
rtl/if/mrn_rpt_if.sv
rtl/if/mrn_ctl_if.sv
dv/unit/cons/mrn_cons_tb_pkg.sv
dv/unit/cons/tb_enc.sv
