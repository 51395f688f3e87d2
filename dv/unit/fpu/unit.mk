FPU_PIPE_COUNTS := 1 2
FPU_TESTS := $(addprefix fpu_p,$(FPU_PIPE_COUNTS))
FPU_SEED := 20251

LINT_BUILDS += $(foreach n,$(FPU_PIPE_COUNTS),dv/unit/fpu/lint.f:rf_fpu_build:FP_PIPES=$(n))
LINT_BUILDS += rtl/fpu.f:rf_fp_add rtl/fpu.f:rf_fp_mul
TEST_TARGETS += $(FPU_TESTS)
ELAB_TOPS += rtl/fpu.f:rf_fpu

.PHONY: $(FPU_TESTS)

# vectors are generated into the build folder on every run, from a fixed seed
$(FPU_TESTS): fpu_p%:
	mkdir -p $(BUILD)/fpu_p$*
	$(PYTHON) $(ROOT)/dv/unit/fpu/gen_vectors.py --out $(BUILD)/fpu_p$* --seed $(FPU_SEED)
	$(call rf_verilate,fpu_p$*,-f $(ROOT)/rtl/fpu.f $(ROOT)/dv/unit/fpu/tb_rf_fpu.sv,tb_rf_fpu,-GFP_PIPES=$*,)
