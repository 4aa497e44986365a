// =============================================================================
// csr_tb.f
// Register and completion testbench around the netlists
// =============================================================================

rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/csr/mrn_csr_pkg.sv
rtl/if/mrn_wr_if.sv
rtl/if/mrn_cpl_if.sv
rtl/if/mrn_qctl_if.sv
rtl/if/mrn_cq_if.sv
rtl/if/mrn_err_if.sv
rtl/if/mrn_stat_if.sv
rtl/if/mrn_comb_if.sv
dv/unit/csr/tb_csrcpl.sv
