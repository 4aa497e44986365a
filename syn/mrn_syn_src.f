// =============================================================================
// mrn_syn_src.f
// Synthesis sources of both builds, without macro models
// =============================================================================

// packages and interfaces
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

// wrappers, the macros come from their Liberty models
rtl/common/mrn_fifo.sv
rtl/common/mrn_fifo_ram.sv
rtl/common/mrn_ram_tile_2p.sv
rtl/common/mrn_ram_tile_1p.sv
rtl/common/mrn_ram_1r1w.sv
rtl/common/mrn_ram_1rw.sv
rtl/common/mrn_tmr_reg.sv
rtl/common/mrn_tmr_ram.sv
rtl/common/mrn_tmr_copy.sv

// units
-f rtl/csr/csr.f
-f rtl/sched/sched.f
-f rtl/dma/dma.f
-f rtl/cons/cons.f
-f rtl/enc/enc.f
-f rtl/rrec/rrec.f
-f rtl/sc/engine.f
-f rtl/cpl/cpl.f
rtl/mrn_top.sv
