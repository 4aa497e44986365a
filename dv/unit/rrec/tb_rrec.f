+incdir+dv/model
rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/pkg/mrn_tables_pkg.sv
rtl/if/mrn_rd_if.sv
rtl/if/mrn_wr_if.sv
rtl/if/mrn_code_if.sv
rtl/if/mrn_llr_if.sv
rtl/if/mrn_rpt_if.sv
rtl/if/mrn_ctl_if.sv
rtl/if/mrn_lock_if.sv
rtl/if/mrn_comb_if.sv
-f rtl/common/common.f
-f rtl/common/copy.f
-f rtl/rrec/rrec.f
-f rtl/common/common_chk.f
-f rtl/rrec/rrec_chk.f
dv/unit/rrec/tb_rrec.sv
