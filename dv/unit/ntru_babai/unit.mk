TEST_TARGETS += test-ntru-babai

NTRU_BABAI_TB := -f $(ROOT)/rtl/ntru.f $(ROOT)/rtl/ntru/rf_ntru_babai.sv $(ROOT)/dv/unit/ntru_babai/tb_rf_ntru_babai.sv

.PHONY: test-ntru-babai

test-ntru-babai:
	$(PYTHON) $(ROOT)/dv/unit/ntru_babai/gen_cases.py --out $(BUILD)/ntru_babai/cases --seed 1
	$(call rf_verilate,ntru_babai,$(NTRU_BABAI_TB),tb_rf_ntru_babai,,+cases=cases)
