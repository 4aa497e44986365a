# ==============================================================================
# 143.sby
# Equivalence of mutant 143 in mrn_dma_realign
# ==============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DMRN_BUILD_LARGE mrn_cfg_pkg.sv mrn_pkg.sv mrn_dma_realign.sv mutant.sv miter.sv --top miter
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
$MRN_ROOT/rtl/dma/mrn_dma_realign.sv
mutant.sv $MRN_MUTANT
$MRN_ROOT/dv/mutants/equiv/143/miter.sv
