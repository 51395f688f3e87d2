COV_BUILD := $(BUILD)/coverage
COV_REPORT := $(COV_BUILD)/report

# functional cover points, in the top-level testbench of coverage builds only
ifneq ($(COVERAGE),)
TOP_TB += $(ROOT)/dv/top/rf_cover_points.sv
endif

.PHONY: coverage coverage-report

# make test and make test-slow with instrumented builds, then the merged report; a failing test or
# report fails the target, but the report is always written
coverage:
	mkdir -p $(COV_BUILD)
	rm -f $(COV_BUILD)/coverage_runs.txt
	status=0; \
	$(MAKE) --no-print-directory -k BUILD=$(COV_BUILD) COVERAGE=1 test test-slow || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-report:
	$(PYTHON) $(ROOT)/scripts/coverage_report.py --root $(ROOT) --runs $(COV_BUILD)/coverage_runs.txt \
	  --out $(COV_REPORT) --points $(ROOT)/dv/top/rf_cover_points.sv
