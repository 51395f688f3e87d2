LINT_BUILDS += rtl/const.f:rf_const
ELAB_TOPS += rtl/const.f:rf_const
TEST_TARGETS += test-const

CONST_TB := -f $(ROOT)/rtl/const.f $(ROOT)/dv/unit/const/tb_rf_const.sv

.PHONY: test-const

# the default build, then a build of MAX_LOGN 9 with its shorter NTT tables
test-const:
	$(PYTHON) $(ROOT)/dv/unit/const/gen_image.py --out $(BUILD)/const/image.txt --seed 1
	$(call rf_verilate,const,$(CONST_TB),tb_rf_const,,+image=image.txt)
	$(PYTHON) $(ROOT)/dv/unit/const/gen_image.py --out $(BUILD)/const_max9/image.txt --seed 1 --max-logn 9
	$(call rf_verilate,const_max9,$(CONST_TB),tb_rf_const,-GMAX_LOGN=9,+image=image.txt)
