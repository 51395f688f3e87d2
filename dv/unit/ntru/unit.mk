LINT_BUILDS += rtl/ntru_core.f:rf_ntru_core
ELAB_TOPS += rtl/ntru_core.f:rf_ntru_core
TEST_TARGETS += test-ntru
TEST_SLOW_TARGETS += test-ntru-slow

NTRU_TB := -f $(ROOT)/rtl/ntru_core.f $(ROOT)/dv/unit/ntru/tb_rf_ntru_core.sv

.PHONY: test-ntru test-ntru-slow

# logn 2 to 8 here, logn 9 and 10 in the slow target, whose expected values take minutes
test-ntru:
	$(PYTHON) $(ROOT)/dv/unit/ntru/gen_cases.py --out $(BUILD)/ntru/cases --seed 1
	$(call rf_verilate,ntru,$(NTRU_TB),tb_rf_ntru_core,,+cases=cases)

test-ntru-slow:
	$(PYTHON) $(ROOT)/dv/unit/ntru/gen_cases.py --out $(BUILD)/ntru_slow/cases --seed 2 --logn 9 10
	$(call rf_verilate,ntru_slow,$(NTRU_TB),tb_rf_ntru_core,,+cases=cases)
