# ==============================================================================
# 75.sby
# Equivalence of mutant 75 in the offers of mrn_sched_retire
# ==============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DMRN_BUILD_LARGE mrn_cfg_pkg.sv mrn_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_sched_retire_order.sv mrn_sched_retire_offer.sv mrn_sched_retire.sv mutant.sv miter.sv --top miter_cfg
prep -top miter
flatten
memory_map
opt
# Registers without reset start equal in both copies.
setundef -undriven -zero
setundef -zero
zinit -all

[files]
$MRN_ROOT/rtl/pkg/mrn_cfg_pkg.sv
$MRN_ROOT/rtl/pkg/mrn_pkg.sv
$MRN_ROOT/rtl/common/mrn_tmr_copy.sv
$MRN_ROOT/rtl/common/mrn_tmr_reg.sv
$MRN_ROOT/rtl/sched/mrn_sched_retire_order.sv
$MRN_ROOT/rtl/sched/mrn_sched_retire_offer.sv
$MRN_ROOT/rtl/sched/mrn_sched_retire.sv
mutant.sv $MRN_MUTANT
$MRN_ROOT/dv/mutants/equiv/75/miter.sv
