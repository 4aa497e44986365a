rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/if/mrn_rd_if.sv
rtl/if/mrn_job_if.sv
rtl/if/mrn_rpt_if.sv
rtl/if/mrn_cpl_if.sv
rtl/if/mrn_qctl_if.sv
rtl/if/mrn_err_if.sv
rtl/if/mrn_eng_if.sv
rtl/if/mrn_ctl_if.sv
rtl/if/mrn_lock_if.sv
-f rtl/common/common.f
-f rtl/common/copy.f
-f rtl/sched/sched.f
-f rtl/sched/sched_chk.f
-f rtl/common/tmr_chk.f
dv/unit/sched/sched_arb_pkg.sv
dv/unit/sched/sched_tb_pkg.sv
dv/unit/sched/tb.sv
