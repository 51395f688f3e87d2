TEST_TARGETS += test-top
TEST_SLOW_TARGETS += test-top-builds

TOP_BUILD := $(BUILD)/top
TOP_BINARY := $(TOP_BUILD)/obj/Vtb_rf_falcon
TOP_TESTS += verify_good_and_tampered zeroize_then_sign_invalid invalid_descriptors load_key_regions \
  sign_det_messages sign_trng bad_key_invalid restart_limit_one two_degrees reset_mid_traffic abort_cases \
  const_write_wipes_keys slave_error_on_signature_write full_completion_ring bus_timeout
TOP_TESTS += build_sign_det degree_2 degree_3 degree_4 degree_5 degree_6 degree_7 degree_8 restart_during_verify \
  leaf_out_of_range fetch_and_completion_errors lite_read_write_together load_key_queued_sign weighted_dispatch \
  strict_dispatch reset_first_cycle message_shapes sign_limit zeroize_every_degree read_slave_errors
TOP_TESTS += keygen_memory_seed keygen_trng_seed keygen_abort keygen_zeroize_during_solve keygen_slave_errors \
  keygen_bus_timeout keygen_limit keygen_invalid_descriptors keygen_slots keygen_beside_verify keygen_expansion_fail \
  keygen_build const_table_bounds keygen_cutoff_points keygen_cutoff_handover
TOP_JOBS ?= 2

# builds as lanes-pipes-slots-max_logn, the default build first
TOP_DEFAULT := 2-2-2-10
TOP_VARIANTS := 1-1-1-9 4-2-3-10 4-1-4-9

# test sets of the corner builds in make test-slow, and of make test-full
TOP_MATRIX_TESTS := build_sign_det degree_2 degree_3 tape_flush_between_jobs keygen_build
TOP_MATRIX_TESTS_9 := max_logn_half_one const_table_bounds
# the cut-off of the lift step is timed on the 4-1-4-9 build, and the fixed cut-off points and the hand-over
# window run on every build
TOP_MATRIX_TESTS_4-1-4-9 := keygen_cutoff_lift
TOP_MATRIX_CUTOFF := keygen_cutoff_points keygen_cutoff_handover
# the wipe lengths differ by build, so these run on every corner build but stay out of the comparison
TOP_MATRIX_OWN := wipe_after_jobs reset_wipe
TOP_FULL_TESTS += degree_9 degree_10 max_logn_half_one verify_during_f_jobs keygen_logn9 keygen_logn10
TOP_FULL_MATRIX_TESTS := degree_4 degree_5 degree_6 degree_7 degree_8 degree_9
TOP_FULL_MATRIX_TESTS_10 := degree_10

# the proof properties run here too, bound into the units as concurrent assertions
TOP_SVA := $(foreach u,common dma hostq seq tree sampz kgen_flow,$(filter-out %/rf_formal_fifo.sv %/rf_formal_skid.sv \
  %/rf_formal_dma.sv %/rf_formal_hostq.sv %/rf_formal_lite.sv %/rf_formal_seq.sv %/rf_formal_tree.sv %/rf_formal_sampz.sv \
  %/rf_formal_kgen_flow.sv,\
  $(wildcard $(ROOT)/formal/$(u)/*.sv)))
TOP_TB := -f $(ROOT)/rtl/rf_falcon.f $(ROOT)/dv/common_tb/rf_tb_axi_mem.sv $(ROOT)/dv/common_tb/rf_tb_axil_master.sv \
  $(TOP_SVA) $(ROOT)/dv/top/rf_wipe_probe.sv $(ROOT)/dv/top/rf_kgen_phases.sv +incdir+$(ROOT)/dv/top $(ROOT)/dv/top/tb_rf_falcon.sv
TOP_KNOWN := $(ROOT)/dv/top/known_failures.txt

top_word = $(word $(2),$(subst -, ,$(1)))
top_dir = $(if $(filter $(TOP_DEFAULT),$(1)),$(TOP_BUILD),$(BUILD)/top-$(1))
top_params = -GSAMPLER_LANES=$(call top_word,$(1),1) -GFP_PIPES=$(call top_word,$(1),2) \
  -GKEY_SLOTS=$(call top_word,$(1),3) -GMAX_LOGN=$(call top_word,$(1),4)
top_matrix = $(TOP_MATRIX_TESTS) $(TOP_MATRIX_OWN) $(TOP_MATRIX_CUTOFF) \
  $(if $(filter 9,$(call top_word,$(1),4)),$(TOP_MATRIX_TESTS_9)) $(TOP_MATRIX_TESTS_$(1))
top_full_matrix = $(TOP_FULL_MATRIX_TESTS) $(if $(filter 10,$(call top_word,$(1),4)),$(TOP_FULL_MATRIX_TESTS_10))
top_cases = $(PYTHON) $(ROOT)/dv/top/gen_cases.py --out $(call top_dir,$(1))/cases --seed 1 \
  --build $(subst -,$(comma),$(1))
top_run = $(PYTHON) $(ROOT)/dv/top/run_tests.py --binary $(call top_dir,$(1))/obj/Vtb_rf_falcon \
  --build-log $(call top_dir,$(1))/build.log --cases $(call top_dir,$(1))/cases --build $(1) --jobs $(TOP_JOBS) \
  $(addprefix --test-args ,$(wildcard $(ROOT)/dv/top/test_args.txt)) $(if $(COVERAGE),--coverage $(COV_RUNS))
top_compare = $(PYTHON) $(ROOT)/dv/top/run_tests.py --compare $(foreach t,$(1),--group $(t) \
  $(foreach v,$(2),$(call top_dir,$(v))/$(t).sig))
comma := ,

TOP_RUN := $(call top_run,$(TOP_DEFAULT))

.PHONY: test-full test-top test-top-cases test-top-build test-top-builds test-top-full test-top-signatures \
  $(addprefix test-top-,$(TOP_TESTS)) $(foreach v,$(TOP_VARIANTS),test-top-matrix-$(v) test-top-full-$(v) \
  test-top-build-$(v) test-top-wipe-$(v) test-top-one-$(v))

test-full: test test-slow test-top-full

# default build: every test, judged against the known-failure list
test-top: test-top-cases
	rm -f $(TOP_BINARY)
	$(MAKE) --no-print-directory test-top-build || true
	$(TOP_RUN) --known $(TOP_KNOWN) $(TOP_TESTS)

test-top-cases:
	$(call top_cases,$(TOP_DEFAULT))

test-top-build:
	mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VFLAGS) --binary $(VBUILD) --quiet -Mdir $(TOP_BUILD)/obj --top-module tb_rf_falcon \
	  $(ROOT)/rtl/lint.vlt $(TOP_TB) >$(TOP_BUILD)/build.log 2>&1 || (tail -40 $(TOP_BUILD)/build.log; echo BUILD FAILED; exit 1)

# one test on its own, where any failure counts
$(addprefix test-top-,$(sort $(TOP_TESTS) $(TOP_FULL_TESTS))): test-top-%: test-top-cases test-top-build
	$(TOP_RUN) --strict $*

# corner builds
test-top-builds: test-top-signatures

test-top-signatures: test-top $(addprefix test-top-matrix-,$(TOP_VARIANTS))
	$(call top_compare,$(TOP_MATRIX_TESTS),$(TOP_DEFAULT) $(TOP_VARIANTS))

$(addprefix test-top-build-,$(TOP_VARIANTS)): test-top-build-%:
	mkdir -p $(BUILD)/top-$*
	$(VERILATOR) $(VFLAGS) --binary $(VBUILD) --quiet -Mdir $(BUILD)/top-$*/obj --top-module tb_rf_falcon \
	  $(call top_params,$*) $(ROOT)/rtl/lint.vlt $(TOP_TB) >$(BUILD)/top-$*/build.log 2>&1 || \
	  (tail -40 $(BUILD)/top-$*/build.log; echo BUILD FAILED; exit 1)

$(addprefix test-top-matrix-,$(TOP_VARIANTS)): test-top-matrix-%:
	$(call top_cases,$*) --only $(call top_matrix,$*) $(call top_full_matrix,$*)
	rm -f $(BUILD)/top-$*/obj/Vtb_rf_falcon
	$(MAKE) --no-print-directory test-top-build-$* || true
	$(call top_run,$*) --known $(TOP_KNOWN) $(call top_matrix,$*)

# the wipe tests alone on a corner build that is already built
$(addprefix test-top-wipe-,$(TOP_VARIANTS)): test-top-wipe-%:
	$(call top_cases,$*) --only $(TOP_MATRIX_OWN)
	$(call top_run,$*) --strict $(TOP_MATRIX_OWN)

# one test on a corner build, built first, where any failure counts (make test-top-one-<build> TEST=<name>)
$(addprefix test-top-one-,$(TOP_VARIANTS)): test-top-one-%: test-top-build-%
	$(if $(TEST),,$(error TEST names no test))
	$(call top_cases,$*) --only $(TEST)
	$(call top_run,$*) --strict $(TEST)

# outside make test
test-top-full: test-top $(addprefix test-top-full-,$(TOP_VARIANTS))
	$(TOP_RUN) --known $(TOP_KNOWN) $(TOP_FULL_TESTS)
	$(call top_compare,$(TOP_FULL_MATRIX_TESTS),$(TOP_DEFAULT) $(TOP_VARIANTS))
	$(call top_compare,$(TOP_FULL_MATRIX_TESTS_10),$(TOP_DEFAULT) $(filter %-10,$(TOP_VARIANTS)))

$(addprefix test-top-full-,$(TOP_VARIANTS)): test-top-full-%: test-top-matrix-%
	$(call top_run,$*) --known $(TOP_KNOWN) $(call top_full_matrix,$*)
