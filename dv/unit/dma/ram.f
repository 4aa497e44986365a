-f rtl/common/common.f
dv/unit/dma/tb_ram.sv
