-f rtl/common/common.f
-f rtl/common/copy.f
dv/unit/dma/tb_ram.sv
-f rtl/common/common_chk.f
