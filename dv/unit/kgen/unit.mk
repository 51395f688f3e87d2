LINT_BUILDS += rtl/kgen.f:rf_kgen_sample rtl/kgen_check.f:rf_kgen_check rtl/kgen_image.f:rf_kgen_image
ELAB_TOPS += rtl/kgen.f:rf_kgen_sample rtl/kgen_check.f:rf_kgen_check rtl/kgen_image.f:rf_kgen_image
TEST_TARGETS += test-kgen-sample test-kgen-check test-kgen-image
TEST_SLOW_TARGETS += test-kgen-check-slow
FORMAL_TARGETS += formal-kgen formal-kgen-check formal-kgen-image

KGEN_DV := $(ROOT)/dv/unit/kgen
KGEN_SAMPLE_TB := -f $(ROOT)/rtl/kgen.f $(KGEN_DV)/tb_rf_kgen_sample.sv

KGEN_CHECK_TB := -f $(ROOT)/rtl/kgen.f -f $(ROOT)/rtl/kgen_check.f -f $(ROOT)/rtl/fft.f -f $(ROOT)/rtl/ntt.f \
  $(KGEN_DV)/tb_rf_kgen_check.sv

.PHONY: test-kgen-sample test-kgen-check test-kgen-check-slow formal-kgen formal-kgen-check

# the default build, then the runs of logn 2 to 9 on a build of MAX_LOGN 9
test-kgen-sample:
	$(PYTHON) $(KGEN_DV)/gen_cases.py $(BUILD)/kgen_sample/cases.txt --require-all
	$(call rf_verilate,kgen_sample,$(KGEN_SAMPLE_TB),tb_rf_kgen_sample,,+cases=cases.txt)
	$(PYTHON) $(KGEN_DV)/gen_cases.py $(BUILD)/kgen_sample_max9/cases.txt --require-all --logn 2 3 4 5 6 7 8 9
	$(call rf_verilate,kgen_sample_max9,$(KGEN_SAMPLE_TB),tb_rf_kgen_sample,-GMAX_LOGN=9,+cases=cases.txt)

formal-kgen:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,kgen,prove cover)

formal-kgen-check:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,kgen_check,prove cover)

# candidates of logn 2 to 8 through the sampler, rf_fft, rf_fpu and rf_ntt
test-kgen-check:
	$(PYTHON) $(KGEN_DV)/gen_check_cases.py $(BUILD)/kgen_check/cases.txt --require-all
	$(call rf_verilate,kgen_check,$(KGEN_CHECK_TB),tb_rf_kgen_check,,+cases=cases.txt)

# a few candidates of logn 9 and 10, then of logn 9 on a build of MAX_LOGN 9, then of logn 2
# to 10 on a build of FP_PIPES 1
test-kgen-check-slow:
	$(PYTHON) $(KGEN_DV)/gen_check_cases.py $(BUILD)/kgen_check_slow/cases.txt --require-all \
	  --logn 9 10 --invertible-logn 9 10 --edge-logn 10
	$(call rf_verilate,kgen_check_slow,$(KGEN_CHECK_TB),tb_rf_kgen_check,,+cases=cases.txt)
	$(PYTHON) $(KGEN_DV)/gen_check_cases.py $(BUILD)/kgen_check_max9/cases.txt --require-all \
	  --logn 9 --invertible-logn 9 --edge-logn --max-logn 9
	$(call rf_verilate,kgen_check_max9,$(KGEN_CHECK_TB),tb_rf_kgen_check,-GMAX_LOGN=9,+cases=cases.txt)
	$(PYTHON) $(KGEN_DV)/gen_check_cases.py $(BUILD)/kgen_check_p1/cases.txt --require-all \
	  --logn 2 3 4 5 6 7 8 9 10 --count 3 --big-count 2 --invertible-logn 2 6 10
	$(call rf_verilate,kgen_check_p1,$(KGEN_CHECK_TB),tb_rf_kgen_check,-GPIPES=1,+cases=cases.txt)

KGEN_IMAGE_TB := -f $(ROOT)/rtl/kgen.f -f $(ROOT)/rtl/kgen_image.f $(KGEN_DV)/tb_rf_kgen_image.sv

.PHONY: test-kgen-image formal-kgen-image

formal-kgen-image:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,kgen_image,prove cover)

# real keys of logn 2 to 10 through the sampler's store and a model of the solver's read, then
# the keys of logn 2 to 9 on a build of MAX_LOGN 9
test-kgen-image:
	$(PYTHON) $(KGEN_DV)/gen_image_cases.py $(BUILD)/kgen_image/cases.txt --logn 2 3 4 5 6 7 8 9 10
	$(call rf_verilate,kgen_image,$(KGEN_IMAGE_TB),tb_rf_kgen_image,,+cases=cases.txt)
	$(PYTHON) $(KGEN_DV)/gen_image_cases.py $(BUILD)/kgen_image_max9/cases.txt --logn 2 3 4 5 6 7 8 9 \
	  --max-logn 9
	$(call rf_verilate,kgen_image_max9,$(KGEN_IMAGE_TB),tb_rf_kgen_image,-GMAX_LOGN=9,+cases=cases.txt)
