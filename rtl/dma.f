-f rtl/common.f
rtl/dma/rf_dma_split.sv
rtl/dma/rf_dma_timer.sv
rtl/dma/rf_dma_rd_buffer.sv
rtl/dma/rf_dma_rd.sv
rtl/dma/rf_dma_wr.sv
rtl/dma/rf_dma_faults.sv
rtl/dma/rf_dma.sv
