# ==============================================================================
# 187.sby
# Equivalence of mutant 187 in mrn_csr_scrub
# ==============================================================================

[tasks]
small
large

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
small: read_slang -DMRN_BUILD_SMALL mrn_cfg_pkg.sv mrn_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_csr_secded_enc.sv mrn_csr_secded_dec.sv mrn_csr_scrub.sv mutant.sv miter.sv --top miter
large: read_slang -DMRN_BUILD_LARGE mrn_cfg_pkg.sv mrn_pkg.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_csr_secded_enc.sv mrn_csr_secded_dec.sv mrn_csr_scrub.sv mutant.sv miter.sv --top miter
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
$MRN_ROOT/rtl/csr/mrn_csr_secded_enc.sv
$MRN_ROOT/rtl/csr/mrn_csr_secded_dec.sv
$MRN_ROOT/rtl/csr/mrn_csr_scrub.sv
mutant.sv $MRN_MUTANT
$MRN_ROOT/dv/mutants/equiv/187/miter.sv
