rtl/pkg/mrn_cfg_pkg.sv
-f rtl/common/copy.f
rtl/common/mrn_tmr_reg.sv
rtl/common/mrn_tmr_ram.sv
-f rtl/common/tmr_chk.f
dv/unit/tmr/tb_tmr_reg_pair.sv
dv/unit/tmr/tb_tmr_ram_pair.sv
dv/unit/tmr/tb_tmr.sv
