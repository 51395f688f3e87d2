LINT_BUILDS += rtl/keccak.f:rf_keccak
ELAB_TOPS += rtl/keccak.f:rf_keccak
TEST_TARGETS += test-keccak

.PHONY: test-keccak
test-keccak:
	$(PYTHON) $(ROOT)/dv/unit/keccak/gen_cases.py --out $(BUILD)/keccak/cases --seed 1
	$(call rf_verilate,keccak,-f $(ROOT)/rtl/keccak.f $(ROOT)/dv/unit/keccak/tb_rf_keccak.sv,tb_rf_keccak,,+cases=cases +seed=1)
