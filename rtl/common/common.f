rtl/common/mrn_fifo.sv
rtl/common/mrn_ram_1r1w.sv
rtl/common/mrn_ram_1rw.sv
