TEST_TARGETS += test-ram

RAM_TB := -f $(ROOT)/rtl/common.f $(ROOT)/rtl/common/rf_ram_sp_asap7.sv $(ROOT)/rtl/common/rf_ram_1r1w_asap7.sv \
  $(wildcard $(ROOT)/dv/unit/ram/models/*.sv) $(ROOT)/dv/unit/ram/ram_check_1r1w.sv \
  $(ROOT)/dv/unit/ram/ram_check_sp.sv $(ROOT)/dv/unit/ram/tb_rf_ram.sv

.PHONY: test-ram
# once on the macro models that synthesis maps to, once on the flops that every other test runs
test-ram:
	$(call rf_verilate,ram_macros,$(RAM_TB),tb_rf_ram,+define+RF_ASAP7_MACROS -Wno-UNUSEDSIGNAL,+verilator+seed+3)
	$(call rf_verilate,ram_flops,$(RAM_TB),tb_rf_ram,-Wno-UNUSEDSIGNAL,+verilator+seed+3)
