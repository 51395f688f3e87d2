LINT_BUILDS += rtl/ntru.f:rf_ntru
ELAB_TOPS += rtl/ntru.f:rf_ntru
TEST_TARGETS += test-ntru-ctrl test-ntru-ctrl-max9
TEST_SLOW_TARGETS += test-ntru-ctrl-slow

NTRU_CTRL_DV := $(ROOT)/dv/unit/ntru_ctrl

.PHONY: test-ntru-ctrl test-ntru-ctrl-slow test-ntru-ctrl-max9

test-ntru-ctrl:
	mkdir -p $(BUILD)/ntru_ctrl
	$(PYTHON) $(NTRU_CTRL_DV)/ctrl_check.py gen --out $(BUILD)/ntru_ctrl/cases.txt --logn 2 3 4 5 6 7 --count 2 --flush --cut 2 4 --sched-cut 4 --cut-command 2 3
	$(call rf_verilate,ntru_ctrl,-f $(ROOT)/rtl/ntru.f $(NTRU_CTRL_DV)/tb_rf_ntru_ctrl.sv,tb_rf_ntru_ctrl,,+cases=$(BUILD)/ntru_ctrl/cases.txt +log=$(BUILD)/ntru_ctrl/run.trace)
	$(PYTHON) $(NTRU_CTRL_DV)/ctrl_check.py check --log $(BUILD)/ntru_ctrl/run.trace | tee $(BUILD)/ntru_ctrl/check.log
	grep -q "^TEST PASSED" $(BUILD)/ntru_ctrl/check.log

# logn 8 to 10, for make test-full
test-ntru-ctrl-slow:
	mkdir -p $(BUILD)/ntru_ctrl_slow
	$(PYTHON) $(NTRU_CTRL_DV)/ctrl_check.py gen --out $(BUILD)/ntru_ctrl_slow/cases.txt --logn 8 9 10 --count 1 --seed 2
	$(call rf_verilate,ntru_ctrl_slow,-f $(ROOT)/rtl/ntru.f $(NTRU_CTRL_DV)/tb_rf_ntru_ctrl.sv,tb_rf_ntru_ctrl,,+cases=$(BUILD)/ntru_ctrl_slow/cases.txt +log=$(BUILD)/ntru_ctrl_slow/run.trace)
	$(PYTHON) $(NTRU_CTRL_DV)/ctrl_check.py check --log $(BUILD)/ntru_ctrl_slow/run.trace | tee $(BUILD)/ntru_ctrl_slow/check.log
	grep -q "^TEST PASSED" $(BUILD)/ntru_ctrl_slow/check.log

# the build of MAX_LOGN 9, its wipe and logn 2 to 9
test-ntru-ctrl-max9:
	mkdir -p $(BUILD)/ntru_ctrl_max9
	$(PYTHON) $(NTRU_CTRL_DV)/ctrl_check.py gen --out $(BUILD)/ntru_ctrl_max9/cases.txt --logn 2 5 9 --count 1 --seed 3 --cut 2
	$(call rf_verilate,ntru_ctrl_max9,-f $(ROOT)/rtl/ntru.f $(NTRU_CTRL_DV)/tb_rf_ntru_ctrl.sv,tb_rf_ntru_ctrl,-GMAX_LOGN=9,+cases=$(BUILD)/ntru_ctrl_max9/cases.txt +log=$(BUILD)/ntru_ctrl_max9/run.trace)
	$(PYTHON) $(NTRU_CTRL_DV)/ctrl_check.py check --log $(BUILD)/ntru_ctrl_max9/run.trace | tee $(BUILD)/ntru_ctrl_max9/check.log
	grep -q "^TEST PASSED" $(BUILD)/ntru_ctrl_max9/check.log
