rtl/common/mrn_fifo.sv
rtl/common/mrn_fifo_ram.sv
rtl/common/mrn_ram_tile_2p.sv
rtl/common/mrn_ram_tile_1p.sv
rtl/common/mrn_ram_1r1w.sv
rtl/common/mrn_ram_1rw.sv
rtl/common/mrn_tmr_reg.sv
rtl/common/mrn_tmr_ram.sv
-f rtl/common/macros/macros.f
