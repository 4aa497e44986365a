rtl/dma/mrn_dma_chk.sv
rtl/dma/mrn_dma_bind.sv
