LINT_BUILDS += rtl/sampz.f:rf_sampz
TEST_TARGETS += test-sampz-fp test-sampz
ELAB_TOPS += rtl/sampz.f:rf_sampz

SAMPZ_DV := $(ROOT)/dv/unit/sampz

.PHONY: test-sampz-fp test-sampz

test-sampz-fp:
	mkdir -p $(BUILD)/sampz_fp
	$(PYTHON) $(SAMPZ_DV)/fp_vectors.py $(BUILD)/sampz_fp/vectors.txt 60000
	$(call rf_verilate,sampz_fp,-f $(ROOT)/rtl/sampz.f $(SAMPZ_DV)/tb_rf_sampz_fp.sv,tb_rf_sampz_fp,,+vectors=$(BUILD)/sampz_fp/vectors.txt)

test-sampz:
	mkdir -p $(BUILD)/sampz
	$(PYTHON) $(SAMPZ_DV)/sampz_cases.py $(BUILD)/sampz
	$(call rf_verilate,sampz,-f $(ROOT)/rtl/sampz.f $(SAMPZ_DV)/tb_rf_sampz_bench.sv $(SAMPZ_DV)/tb_rf_sampz.sv,tb_rf_sampz,,+cases=$(BUILD)/sampz)
