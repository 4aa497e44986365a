# ==============================================================================
# 14.sby
# Equivalence of mutant 14 in mrn_cons
# ==============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DMRN_BUILD_LARGE mrn_cfg_pkg.sv mrn_pkg.sv mrn_tables_pkg.sv mrn_job_if.sv mrn_code_if.sv mrn_tbl_if.sv stubs.sv mrn_cons.sv mutant.sv miter.sv --top miter
prep -top miter
flatten
memory_map
opt
# Registers without reset start equal in both copies, and reads outside an
# array return zero in both.
setundef -undriven -zero
setundef -zero
zinit -all

[files]
$MRN_ROOT/rtl/pkg/mrn_cfg_pkg.sv
$MRN_ROOT/rtl/pkg/mrn_pkg.sv
$MRN_ROOT/rtl/pkg/mrn_tables_pkg.sv
$MRN_ROOT/rtl/if/mrn_job_if.sv
$MRN_ROOT/rtl/if/mrn_code_if.sv
$MRN_ROOT/rtl/if/mrn_tbl_if.sv
$MRN_ROOT/dv/mutants/equiv/14/stubs.sv
$MRN_ROOT/rtl/cons/mrn_cons.sv
mutant.sv $MRN_MUTANT
$MRN_ROOT/dv/mutants/equiv/14/miter.sv
