TEST_TARGETS += test-ntru-solve
TEST_SLOW_TARGETS += test-ntru-solve-slow

NTRU_SOLVE_DV := $(ROOT)/dv/unit/ntru_solve
NTRU_SOLVE_TB ?= -f $(NTRU_SOLVE_DV)/tb.f
# extra plusargs, for example +timeout=200000 +stall=0 +logn=5 +verbose
NTRU_SOLVE_ARGS ?=

.PHONY: test-ntru-solve test-ntru-solve-slow

# keys of logn 2 to 8 with the rejections inside the solve, then keys of logn 9 and 10
test-ntru-solve:
	$(PYTHON) $(NTRU_SOLVE_DV)/gen_cases.py --out $(BUILD)/ntru_solve/cases --seed 1
	$(call rf_verilate,ntru_solve,$(NTRU_SOLVE_TB),tb_rf_ntru_solve,,+cases=cases $(NTRU_SOLVE_ARGS))

test-ntru-solve-slow:
	$(PYTHON) $(NTRU_SOLVE_DV)/gen_cases.py --out $(BUILD)/ntru_solve_slow/cases --seed 2 --logn 9 10 --large-keys 1
	$(call rf_verilate,ntru_solve_slow,$(NTRU_SOLVE_TB),tb_rf_ntru_solve,,+cases=cases +timeout=40000000 $(NTRU_SOLVE_ARGS))
