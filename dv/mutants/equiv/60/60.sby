# ==============================================================================
# 60.sby
# Search for a difference of mutant 60 in mrn_cpl
# ==============================================================================

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DMRN_BUILD_LARGE mrn_cfg_pkg.sv mrn_pkg.sv mrn_cpl_if.sv mrn_cq_if.sv mrn_wr_if.sv mrn_err_if.sv mrn_stat_if.sv mrn_cpl_log.sv mrn_cpl_coal.sv mrn_cpl_stat.sv mrn_cpl.sv mutant.sv miter.sv --top miter
prep -top miter
flatten
memory_map
opt
# Registers without reset start at zero in both copies.
setundef -undriven -zero
setundef -zero
zinit -all

[files]
$MRN_ROOT/rtl/pkg/mrn_cfg_pkg.sv
$MRN_ROOT/rtl/pkg/mrn_pkg.sv
$MRN_ROOT/rtl/if/mrn_cpl_if.sv
$MRN_ROOT/rtl/if/mrn_cq_if.sv
$MRN_ROOT/rtl/if/mrn_wr_if.sv
$MRN_ROOT/rtl/if/mrn_err_if.sv
$MRN_ROOT/rtl/if/mrn_stat_if.sv
$MRN_ROOT/rtl/cpl/mrn_cpl_log.sv
$MRN_ROOT/rtl/cpl/mrn_cpl_coal.sv
$MRN_ROOT/rtl/cpl/mrn_cpl_stat.sv
$MRN_ROOT/rtl/cpl/mrn_cpl.sv
mutant.sv $MRN_MUTANT
$MRN_ROOT/dv/mutants/equiv/60/miter.sv
