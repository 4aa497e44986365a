# ==============================================================================
# lock.sby
# Lock table proof at two buffers, unbounded
# ==============================================================================

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DMRN_BUILD_FORMAL -DMRN_PROOF mrn_cfg_pkg.sv mrn_pkg.sv mrn_lock_if.sv mrn_comb_if.sv mrn_rrec_lock.sv mrn_rrec_lock_prop.sv mrn_rrec_lock_bind.sv mrn_lock_fv.sv --top mrn_lock_fv
prep -top mrn_lock_fv
flatten
memory_map
opt

[files]
$MRN_ROOT/rtl/pkg/mrn_cfg_pkg.sv
$MRN_ROOT/rtl/pkg/mrn_pkg.sv
$MRN_ROOT/rtl/if/mrn_lock_if.sv
$MRN_ROOT/rtl/if/mrn_comb_if.sv
$MRN_ROOT/rtl/rrec/mrn_rrec_lock.sv
$MRN_ROOT/rtl/rrec/mrn_rrec_lock_prop.sv
$MRN_ROOT/rtl/rrec/mrn_rrec_lock_bind.sv
$MRN_ROOT/dv/formal/lock/mrn_lock_fv.sv
