COV_BUILD := $(BUILD)/coverage
COV_REPORT := $(COV_BUILD)/report

# functional cover points, in the top-level testbench of coverage builds only
ifneq ($(COVERAGE),)
TOP_TB += $(ROOT)/dv/top/rf_cover_points.sv
endif

.PHONY: coverage coverage-report coverage-degrees

# make test and make test-slow with instrumented builds, then one job of each opcode at logn 9 and 10 on the
# default build, then the merged report; a failing test or report fails the target, but the report is always
# written
coverage:
	mkdir -p $(COV_BUILD)
	rm -f $(COV_BUILD)/coverage_runs.txt
	status=0; \
	$(MAKE) --no-print-directory -k BUILD=$(COV_BUILD) COVERAGE=1 test test-slow || status=1; \
	$(MAKE) --no-print-directory BUILD=$(COV_BUILD) COVERAGE=1 coverage-degrees || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# jobs at logn 9 and 10 run in no test of make test or make test-slow at the default build; each of these
# runs LOAD_KEY, SIGN_DET, SIGN, VERIFY and ZEROIZE of one key one at a time (dv/top/cases_degree.py)
COV_DEGREE_TESTS := degree_9_each_opcode degree_10_each_opcode

coverage-degrees: test-top-build
	$(call top_cases,$(TOP_DEFAULT)) --only $(COV_DEGREE_TESTS)
	$(TOP_RUN) --strict $(COV_DEGREE_TESTS)

coverage-report:
	$(PYTHON) $(ROOT)/scripts/coverage_report.py --root $(ROOT) --runs $(COV_BUILD)/coverage_runs.txt \
	  --out $(COV_REPORT) --points $(ROOT)/dv/top/rf_cover_points.sv
