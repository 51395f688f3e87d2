LINT_BUILDS += rtl/hostq.f:rf_hostq
ELAB_TOPS += rtl/hostq.f:rf_hostq
TEST_TARGETS += test-hostq

HOSTQ_TB := -f $(ROOT)/rtl/hostq.f -f $(ROOT)/rtl/dma.f $(ROOT)/dv/common_tb/rf_tb_axi_mem.sv \
  $(ROOT)/dv/common_tb/rf_tb_axil_master.sv $(ROOT)/dv/unit/hostq/tb_rf_hostq.sv

# the testbench is mostly timed tasks, so an unoptimized build is far quicker overall
HOSTQ_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-hostq
# once with WREADY after the address, once with AWREADY after the data
test-hostq:
	$(call rf_verilate,hostq,$(HOSTQ_TB),tb_rf_hostq,$(HOSTQ_OPT),+verilator+seed+11 +axi_write_order=aw_first)
	$(call rf_cov_expect,$(BUILD)/hostq/coverage_w_first.dat)
	cd $(BUILD)/hostq && ./Vtb_rf_hostq +verilator+seed+11 +axi_write_order=w_first $(call rf_cov_file,$(BUILD)/hostq/coverage_w_first.dat) \
	  | tee run_w_first.log
	grep -q "^TEST PASSED" $(BUILD)/hostq/run_w_first.log
