LINT_BUILDS += rtl/dma.f:rf_dma
ELAB_TOPS += rtl/dma.f:rf_dma
TEST_TARGETS += test-dma

DMA_TB := -f $(ROOT)/rtl/dma.f $(ROOT)/dv/common_tb/rf_tb_axi_mem.sv $(ROOT)/dv/unit/dma/tb_rf_dma.sv

.PHONY: test-dma
# once with WREADY after the address, once with AWREADY after the data
test-dma:
	$(call rf_verilate,dma,$(DMA_TB),tb_rf_dma,,+verilator+seed+7 +axi_write_order=aw_first)
	$(call rf_cov_expect,$(BUILD)/dma/coverage_w_first.dat)
	cd $(BUILD)/dma && ./Vtb_rf_dma +verilator+seed+7 +axi_write_order=w_first $(call rf_cov_file,$(BUILD)/dma/coverage_w_first.dat) \
	  | tee run_w_first.log
	grep -q "^TEST PASSED" $(BUILD)/dma/run_w_first.log
