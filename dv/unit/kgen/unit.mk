LINT_BUILDS += rtl/kgen.f:rf_kgen_sample
ELAB_TOPS += rtl/kgen.f:rf_kgen_sample
TEST_TARGETS += test-kgen-sample

KGEN_DV := $(ROOT)/dv/unit/kgen
KGEN_SAMPLE_TB := -f $(ROOT)/rtl/kgen.f $(KGEN_DV)/tb_rf_kgen_sample.sv

.PHONY: test-kgen-sample

test-kgen-sample:
	$(PYTHON) $(KGEN_DV)/gen_cases.py $(BUILD)/kgen_sample/cases.txt --require-all
	$(call rf_verilate,kgen_sample,$(KGEN_SAMPLE_TB),tb_rf_kgen_sample,,+cases=cases.txt)

