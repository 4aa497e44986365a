rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/if/mrn_wr_if.sv
rtl/if/mrn_cpl_if.sv
rtl/if/mrn_qctl_if.sv
rtl/if/mrn_cq_if.sv
rtl/if/mrn_err_if.sv
rtl/if/mrn_stat_if.sv
rtl/if/mrn_comb_if.sv
rtl/common/mrn_tmr_reg.sv
dv/unit/csr/mrn_tmr_copy.sv
-f rtl/csr/csr.f
-f rtl/cpl/cpl.f
-f rtl/csr/csr_chk.f
-f rtl/cpl/cpl_chk.f
-f rtl/common/tmr_chk.f
dv/coverage/mrn_cov_scrub.sv
dv/coverage/mrn_cov_scrub_bind.sv
dv/unit/csr/tb_csrcpl.sv
