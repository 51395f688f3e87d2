LINT_BUILDS += rtl/kgen_flow.f:rf_kgen
ELAB_TOPS += rtl/kgen_flow.f:rf_kgen
TEST_TARGETS += test-kgen-flow

# extra plusargs, for example +verbose
KGEN_FLOW_ARGS ?=
KGEN_FLOW_DV := $(ROOT)/dv/unit/kgen_flow
KGEN_FLOW_TB := -f $(ROOT)/rtl/kgen_flow.f -f $(ROOT)/rtl/fft.f -f $(ROOT)/rtl/ntt.f -f $(ROOT)/rtl/keccak.f \
  $(KGEN_FLOW_DV)/tb_rf_kgen_flow.sv

.PHONY: test-kgen-flow

# KEYGEN at logn 2 and 3 through the sampler, the checks, the solver, rf_fft, rf_ntt and sponge 0,
# with stopped, failed and limited runs, against rfmodel.keygen
test-kgen-flow:
	$(PYTHON) $(KGEN_FLOW_DV)/gen_flow_cases.py $(BUILD)/kgen_flow/cases
	$(call rf_verilate,kgen_flow,$(KGEN_FLOW_TB),tb_rf_kgen_flow,,+cases=cases $(KGEN_FLOW_ARGS))
