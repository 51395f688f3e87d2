MUTANT_JOBS ?= $(shell nproc)
# the copies build MUTANT_JOBS at a time, so each compiles one file at a time when make runs without -j
MUTANT_MAKE_ARGS := --make-arg VBUILD_JOBS=1

# top-level tests for a row on a path between units, cheapest first; make stops at the first failure
MUTANT_TOP_TESTS := degree_2 invalid_descriptors abort_cases load_key_regions zeroize_then_sign_invalid \
  const_write_wipes_keys bus_timeout slave_error_on_signature_write fetch_and_completion_errors strict_dispatch \
  weighted_dispatch sign_det_messages abort_signature_write abort_mid_sampling zeroize_mid_sampling bus_fault_sign \
  full_completion_ring verify_good_and_tampered two_degrees load_key_queued_sign random_s1

.PHONY: mutants mutants-full test-top-mutant

# rows caught by unit tests, part of make ci
mutants:
	$(PYTHON) $(ROOT)/scripts/mutants.py run --scope unit --jobs $(MUTANT_JOBS) $(MUTANT_MAKE_ARGS)

# rows on the paths between units, each with its own top-level build; the builds are
# compiled with less optimization, because compile time dominates the short tests run here
MUTANT_TOP_OPT := --make-arg OPT_FAST=-O1 --make-arg OPT_SLOW=-O0 --make-arg OPT_GLOBAL=-O1
mutants-full:
	$(PYTHON) $(ROOT)/scripts/mutants.py run --scope top --jobs $(MUTANT_JOBS) --timeout 7200 $(MUTANT_TOP_OPT) $(MUTANT_MAKE_ARGS)

test-top-mutant: $(addprefix test-top-,$(MUTANT_TOP_TESTS))
