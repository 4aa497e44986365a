rtl/pkg/mrn_cfg_pkg.sv
rtl/pkg/mrn_pkg.sv
rtl/if/mrn_rd_if.sv
rtl/if/mrn_wr_if.sv
rtl/if/mrn_err_if.sv
-f rtl/common/common.f
-f rtl/common/copy.f
-f rtl/dma/dma.f
-f rtl/common/common_chk.f
-f rtl/dma/dma_chk.f
dv/unit/dma/dma_axi_if.sv
dv/unit/dma/dma_tb_pkg.sv
dv/unit/dma/tb_dma.sv
