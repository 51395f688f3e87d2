TOP_TESTS += random_s1 random_s2 random_s3 random_s24

# the seeds of make test-full, with cases of their own because they take minutes to generate; unit.mk,
# included later, defines the build folder and binary
TOP_RANDOM_FULL := $(foreach s,$(shell seq 4 23),random_s$(s))
TOP_RANDOM_CASES = $(TOP_BUILD)/cases-random
TOP_RANDOM_RUN = $(PYTHON) $(ROOT)/dv/top/run_tests.py --binary $(TOP_BINARY) --build-log $(TOP_BUILD)/build.log \
  --cases $(TOP_RANDOM_CASES) --build $(TOP_DEFAULT) --jobs $(TOP_JOBS) --test-args $(ROOT)/dv/top/test_args.txt

.PHONY: test-top-random-cases test-top-random-full $(addprefix test-top-,$(TOP_RANDOM_FULL))

test-full: test-top-random-full

test-top-random-cases:
	$(PYTHON) $(ROOT)/dv/top/gen_cases.py --out $(TOP_RANDOM_CASES) --seed 1 --build $(subst -,$(comma),$(TOP_DEFAULT)) \
	  --only $(TOP_RANDOM_FULL)

# after test-top, which builds the binary
test-top-random-full: test-top test-top-random-cases
	$(TOP_RANDOM_RUN) --known $(TOP_KNOWN) $(TOP_RANDOM_FULL)

$(addprefix test-top-,$(TOP_RANDOM_FULL)): test-top-%: test-top-random-cases test-top-build
	$(TOP_RANDOM_RUN) --strict $*
