PERF_JOBS ?= 2
PERF_MESSAGES ?= 1000
PERF_KEYS ?= 4
PERF_CHUNK ?= 50
PERF_OUT ?= $(BUILD)/perf

PERF_ARGS = --out $(PERF_OUT) --messages $(PERF_MESSAGES) --keys $(PERF_KEYS) --chunk $(PERF_CHUNK)

.PHONY: perf perf-summary

# outside CI: the full set is hundreds of millions of simulated cycles
perf: test-top-build
	$(PYTHON) $(ROOT)/dv/top/cases_perf.py --binary $(TOP_BINARY) $(PERF_ARGS) --jobs $(PERF_JOBS)

# the summary again from the chunk logs already under PERF_OUT, where every chunk of the set must have run
perf-summary:
	$(PYTHON) $(ROOT)/dv/top/cases_perf.py --summarize $(PERF_ARGS)
