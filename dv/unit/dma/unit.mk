LINT_BUILDS += rtl/dma.f:rf_dma
ELAB_TOPS += rtl/dma.f:rf_dma
TEST_TARGETS += test-dma

DMA_TB := -f $(ROOT)/rtl/dma.f $(ROOT)/dv/common_tb/rf_tb_axi_mem.sv $(ROOT)/dv/unit/dma/tb_rf_dma.sv

.PHONY: test-dma
test-dma:
	$(call rf_verilate,dma,$(DMA_TB),tb_rf_dma,,+verilator+seed+7)
