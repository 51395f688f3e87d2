TEST_TARGETS += test-top

TOP_BUILD := $(BUILD)/top
TOP_BINARY := $(TOP_BUILD)/obj/Vtb_rf_falcon
TOP_TESTS := verify_good_and_tampered zeroize_then_sign_invalid invalid_descriptors load_key_regions \
  sign_det_messages sign_trng bad_key_invalid restart_limit_one two_degrees reset_mid_traffic abort_cases \
  const_write_wipes_keys slave_error_on_signature_write full_completion_ring bus_timeout
# the proof properties run here too, bound into the units as concurrent assertions
TOP_SVA := $(foreach u,common dma hostq seq tree sampz,$(filter-out %/rf_formal_fifo.sv %/rf_formal_skid.sv \
  %/rf_formal_dma.sv %/rf_formal_hostq.sv %/rf_formal_seq.sv %/rf_formal_tree.sv %/rf_formal_sampz.sv,\
  $(wildcard $(ROOT)/formal/$(u)/*.sv)))
TOP_TB := -f $(ROOT)/rtl/rf_falcon.f $(ROOT)/dv/common_tb/rf_tb_axi_mem.sv $(ROOT)/dv/common_tb/rf_tb_axil_master.sv \
  $(TOP_SVA) +incdir+$(ROOT)/dv/top $(ROOT)/dv/top/tb_rf_falcon.sv
TOP_RUN := $(PYTHON) $(ROOT)/dv/top/run_tests.py --binary $(TOP_BINARY) --build-log $(TOP_BUILD)/build.log \
  --cases $(TOP_BUILD)/cases

.PHONY: test-top test-top-cases test-top-build $(addprefix test-top-,$(TOP_TESTS))

# every test, judged against the known-failure list
test-top: test-top-cases
	rm -f $(TOP_BINARY)
	$(MAKE) --no-print-directory test-top-build || true
	$(TOP_RUN) --known $(ROOT)/dv/top/known_failures.txt $(TOP_TESTS)

test-top-cases:
	$(PYTHON) $(ROOT)/dv/top/gen_cases.py --out $(TOP_BUILD)/cases --seed 1

test-top-build:
	mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VFLAGS) --binary -j 2 --quiet -Mdir $(TOP_BUILD)/obj --top-module tb_rf_falcon \
	  $(ROOT)/rtl/lint.vlt $(TOP_TB) >$(TOP_BUILD)/build.log 2>&1 || (tail -40 $(TOP_BUILD)/build.log; echo BUILD FAILED; exit 1)

# one test on its own, where any failure counts
$(addprefix test-top-,$(TOP_TESTS)): test-top-%: test-top-cases test-top-build
	$(TOP_RUN) --strict $*
