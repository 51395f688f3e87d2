LINT_BUILDS += rtl/kgen.f:rf_kgen_sample
ELAB_TOPS += rtl/kgen.f:rf_kgen_sample
TEST_TARGETS += test-kgen-sample
FORMAL_TARGETS += formal-kgen

KGEN_DV := $(ROOT)/dv/unit/kgen
KGEN_SAMPLE_TB := -f $(ROOT)/rtl/kgen.f $(KGEN_DV)/tb_rf_kgen_sample.sv

.PHONY: test-kgen-sample formal-kgen

# the default build, then the runs of logn 2 to 9 on a build of MAX_LOGN 9
test-kgen-sample:
	$(PYTHON) $(KGEN_DV)/gen_cases.py $(BUILD)/kgen_sample/cases.txt --require-all
	$(call rf_verilate,kgen_sample,$(KGEN_SAMPLE_TB),tb_rf_kgen_sample,,+cases=cases.txt)
	$(PYTHON) $(KGEN_DV)/gen_cases.py $(BUILD)/kgen_sample_max9/cases.txt --require-all --logn 2 3 4 5 6 7 8 9
	$(call rf_verilate,kgen_sample_max9,$(KGEN_SAMPLE_TB),tb_rf_kgen_sample,-GMAX_LOGN=9,+cases=cases.txt)

formal-kgen:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,kgen,prove cover)
