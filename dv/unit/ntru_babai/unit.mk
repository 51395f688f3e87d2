TEST_TARGETS += test-ntru-babai test-ntru-babai-units
TEST_SLOW_TARGETS += test-ntru-babai-slow

NTRU_BABAI_TB := -f $(ROOT)/rtl/ntru.f $(ROOT)/dv/unit/ntru_babai/tb_rf_ntru_babai.sv
NTRU_BABAI_UNITS_TB := -f $(ROOT)/rtl/fft.f $(NTRU_BABAI_TB)

.PHONY: test-ntru-babai test-ntru-babai-units test-ntru-babai-slow

# stand-ins of the op engine and rf_fft check every command field of the reduction, and hold back
# a quarter of the passes, rows and factor beats. The case of logn 2 and depth 1 is also flushed in
# every cycle of its run
test-ntru-babai:
	$(PYTHON) $(ROOT)/dv/unit/ntru_babai/gen_cases.py --out $(BUILD)/ntru_babai/cases --seed 1 --sweep logn2_depth1 1 1010
	$(call rf_verilate,ntru_babai,$(NTRU_BABAI_TB),tb_rf_ntru_babai,,+cases=cases +stall=25)

# the same cases on rf_ntru_core, rf_fft and rf_fpu
test-ntru-babai-units:
	$(PYTHON) $(ROOT)/dv/unit/ntru_babai/gen_cases.py --out $(BUILD)/ntru_babai_units/cases --seed 1
	$(call rf_verilate,ntru_babai_units,$(NTRU_BABAI_UNITS_TB),tb_rf_ntru_babai,-DBABAI_UNITS,+cases=cases)

# logn 9 and 10 on the units, for make test-slow
test-ntru-babai-slow:
	$(PYTHON) $(ROOT)/dv/unit/ntru_babai/gen_cases.py --out $(BUILD)/ntru_babai_slow/cases --seed 2 --logn 9 10
	$(call rf_verilate,ntru_babai_slow,$(NTRU_BABAI_UNITS_TB),tb_rf_ntru_babai,-DBABAI_UNITS,+cases=cases)
