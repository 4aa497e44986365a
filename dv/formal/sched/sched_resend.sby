# ==============================================================================
# sched_resend.sby
# Scheduler resend reachability, within 22 cycles
# ==============================================================================

[options]
mode cover
depth 22
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DMRN_BUILD_FORMAL -DMRN_PROOF -DMRN_COVER_RESEND mrn_cfg_pkg.sv mrn_pkg.sv mrn_qctl_if.sv mrn_rd_if.sv mrn_job_if.sv mrn_eng_if.sv mrn_rpt_if.sv mrn_cpl_if.sv mrn_ctl_if.sv mrn_lock_if.sv mrn_err_if.sv mrn_fifo.sv mrn_ram_1r1w.sv mrn_tmr_copy.sv mrn_tmr_reg.sv mrn_tmr_ram.sv mrn_sched_arb.sv mrn_sched_fetch.sv mrn_sched_table_pkg.sv mrn_sched_table_entry.sv mrn_sched_table_field.sv mrn_sched_table_lock.sv mrn_sched_table_dispatch.sv mrn_sched_table_report.sv mrn_sched_table.sv mrn_sched_tag.sv mrn_sched_retire.sv mrn_sched_tag_share.sv mrn_sched_retire_order.sv mrn_sched_retire_offer.sv mrn_sched_ring.sv mrn_sched_log.sv mrn_sched_queue.sv mrn_sched.sv mrn_sched_prop.sv mrn_sched_prop_bind.sv mrn_sched_fv.sv --top mrn_sched_fv
prep -top mrn_sched_fv
flatten
memory_map
opt

[files]
$MRN_ROOT/rtl/pkg/mrn_cfg_pkg.sv
$MRN_ROOT/rtl/pkg/mrn_pkg.sv
$MRN_ROOT/rtl/if/mrn_qctl_if.sv
$MRN_ROOT/rtl/if/mrn_rd_if.sv
$MRN_ROOT/rtl/if/mrn_job_if.sv
$MRN_ROOT/rtl/if/mrn_eng_if.sv
$MRN_ROOT/rtl/if/mrn_rpt_if.sv
$MRN_ROOT/rtl/if/mrn_cpl_if.sv
$MRN_ROOT/rtl/if/mrn_ctl_if.sv
$MRN_ROOT/rtl/if/mrn_lock_if.sv
$MRN_ROOT/rtl/if/mrn_err_if.sv
$MRN_ROOT/rtl/common/mrn_fifo.sv
$MRN_ROOT/rtl/common/mrn_ram_1r1w.sv
$MRN_ROOT/rtl/common/mrn_tmr_copy.sv
$MRN_ROOT/rtl/common/mrn_tmr_reg.sv
$MRN_ROOT/rtl/common/mrn_tmr_ram.sv
$MRN_ROOT/rtl/sched/mrn_sched_arb.sv
$MRN_ROOT/rtl/sched/mrn_sched_fetch.sv
$MRN_ROOT/rtl/sched/mrn_sched_table_pkg.sv
$MRN_ROOT/rtl/sched/mrn_sched_table_entry.sv
$MRN_ROOT/rtl/sched/mrn_sched_table_field.sv
$MRN_ROOT/rtl/sched/mrn_sched_table_lock.sv
$MRN_ROOT/rtl/sched/mrn_sched_table_dispatch.sv
$MRN_ROOT/rtl/sched/mrn_sched_table_report.sv
$MRN_ROOT/rtl/sched/mrn_sched_table.sv
$MRN_ROOT/rtl/sched/mrn_sched_tag.sv
$MRN_ROOT/rtl/sched/mrn_sched_retire.sv
$MRN_ROOT/rtl/sched/mrn_sched_tag_share.sv
$MRN_ROOT/rtl/sched/mrn_sched_retire_order.sv
$MRN_ROOT/rtl/sched/mrn_sched_retire_offer.sv
$MRN_ROOT/rtl/sched/mrn_sched_ring.sv
$MRN_ROOT/rtl/sched/mrn_sched_log.sv
$MRN_ROOT/rtl/sched/mrn_sched_queue.sv
$MRN_ROOT/rtl/sched/mrn_sched.sv
$MRN_ROOT/rtl/sched/mrn_sched_prop.sv
$MRN_ROOT/rtl/sched/mrn_sched_prop_bind.sv
$MRN_ROOT/dv/formal/sched/mrn_sched_fv.sv
