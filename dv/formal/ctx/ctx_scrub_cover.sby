# ==============================================================================
# ctx_scrub_cover.sby
# Scrubber reachability with error injection, within 8 cycles
# ==============================================================================

[options]
mode cover
depth 8
timeout 240

[engines]
smtbmc yices

[script]
read_slang -DMRN_BUILD_FORMAL -DMRN_PROOF -DMRN_PROOF_INJECT mrn_cfg_pkg.sv mrn_pkg.sv mrn_csr_pkg.sv mrn_qctl_if.sv mrn_cq_if.sv mrn_comb_if.sv mrn_err_if.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_csr_secded_enc.sv mrn_csr_secded_dec.sv mrn_csr_scrub.sv mrn_csr_apb.sv mrn_csr_queue.sv mrn_csr_ctx.sv mrn_csr_cap.sv mrn_csr_global.sv mrn_csr.sv mrn_csr_ctx_prop.sv mrn_csr_ctx_bind.sv mrn_ctx_scrub_chk.sv mrn_ctx_fv.sv --top mrn_ctx_fv
prep -top mrn_ctx_fv
flatten
memory_map
opt

[files]
$MRN_ROOT/rtl/pkg/mrn_cfg_pkg.sv
$MRN_ROOT/rtl/pkg/mrn_pkg.sv
$MRN_ROOT/rtl/csr/mrn_csr_pkg.sv
$MRN_ROOT/rtl/if/mrn_qctl_if.sv
$MRN_ROOT/rtl/if/mrn_cq_if.sv
$MRN_ROOT/rtl/if/mrn_comb_if.sv
$MRN_ROOT/rtl/if/mrn_err_if.sv
$MRN_ROOT/rtl/common/mrn_tmr_copy.sv
$MRN_ROOT/rtl/common/mrn_tmr_reg.sv
$MRN_ROOT/rtl/csr/mrn_csr_secded_enc.sv
$MRN_ROOT/rtl/csr/mrn_csr_secded_dec.sv
$MRN_ROOT/rtl/csr/mrn_csr_scrub.sv
$MRN_ROOT/rtl/csr/mrn_csr_apb.sv
$MRN_ROOT/rtl/csr/mrn_csr_queue.sv
$MRN_ROOT/rtl/csr/mrn_csr_ctx.sv
$MRN_ROOT/rtl/csr/mrn_csr_cap.sv
$MRN_ROOT/rtl/csr/mrn_csr_global.sv
$MRN_ROOT/rtl/csr/mrn_csr.sv
$MRN_ROOT/rtl/csr/mrn_csr_ctx_prop.sv
$MRN_ROOT/rtl/csr/mrn_csr_ctx_bind.sv
$MRN_ROOT/dv/formal/ctx/mrn_ctx_scrub_chk.sv
$MRN_ROOT/dv/formal/ctx/mrn_ctx_fv.sv
