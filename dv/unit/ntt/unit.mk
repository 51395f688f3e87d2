LINT_BUILDS += rtl/ntt.f:rf_ntt
ELAB_TOPS += rtl/ntt.f:rf_ntt
TEST_TARGETS += test-ntt

.PHONY: test-ntt
test-ntt:
	$(PYTHON) $(ROOT)/dv/unit/ntt/gen_cases.py --out $(BUILD)/ntt/cases --seed 1
	$(call rf_verilate,ntt,-f $(ROOT)/rtl/ntt.f $(ROOT)/dv/unit/ntt/tb_rf_ntt.sv,tb_rf_ntt,,+cases=cases)
