LINT_BUILDS += rtl/const.f:rf_const
ELAB_TOPS += rtl/const.f:rf_const
TEST_TARGETS += test-const

.PHONY: test-const
test-const:
	$(PYTHON) $(ROOT)/dv/unit/const/gen_image.py --out $(BUILD)/const/image.txt --seed 1
	$(call rf_verilate,const,-f $(ROOT)/rtl/const.f $(ROOT)/dv/unit/const/tb_rf_const.sv,tb_rf_const,,+image=image.txt)
