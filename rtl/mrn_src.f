rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/pkg/mrn_tables_pkg.sv
rtl/if/mrn_rd_if.sv
rtl/if/mrn_wr_if.sv
rtl/if/mrn_job_if.sv
rtl/if/mrn_code_if.sv
rtl/if/mrn_tbl_if.sv
rtl/if/mrn_llr_if.sv
rtl/if/mrn_rpt_if.sv
rtl/if/mrn_cpl_if.sv
rtl/if/mrn_qctl_if.sv
rtl/if/mrn_cq_if.sv
rtl/if/mrn_err_if.sv
rtl/if/mrn_stat_if.sv
rtl/if/mrn_eng_if.sv
rtl/if/mrn_ctl_if.sv
rtl/if/mrn_lock_if.sv
rtl/if/mrn_comb_if.sv
-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/sched/sched.f
-f rtl/dma/dma.f
-f rtl/cons/cons.f
-f rtl/enc/enc.f
-f rtl/rrec/rrec.f
-f rtl/sc/engine.f
-f rtl/cpl/cpl.f
rtl/mrn_top.sv
