rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/if/mrn_tbl_if.sv
rtl/if/mrn_llr_if.sv
rtl/if/mrn_eng_if.sv
rtl/if/mrn_ctl_if.sv
rtl/if/mrn_wr_if.sv
rtl/if/mrn_rpt_if.sv
rtl/common/mrn_ram_1r1w.sv
rtl/common/mrn_ram_tile_2p.sv
-f rtl/common/macros/macros.f
-f rtl/sc/engine.f
-f rtl/sc/engine_chk.f
+incdir+dv/model
dv/unit/engine/eng_tb_if.sv
dv/unit/engine/eng_tb_pkg.sv
dv/unit/engine/tb.sv
