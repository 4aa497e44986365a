rtl/dma/mrn_dma_arb.sv
rtl/dma/mrn_dma_split.sv
rtl/dma/mrn_dma_realign.sv
rtl/dma/mrn_dma_rd.sv
rtl/dma/mrn_dma_wr.sv
rtl/dma/mrn_dma.sv
