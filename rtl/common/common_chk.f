rtl/common/mrn_ram_1r1w_chk.sv
rtl/common/mrn_ram_1rw_chk.sv
-f rtl/common/tmr_chk.f
