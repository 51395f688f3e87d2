PERF_JOBS ?= 2
PERF_MESSAGES ?= 1000
PERF_KEYS ?= 4
PERF_CHUNK ?= 50

.PHONY: perf

# outside CI: the full set is hundreds of millions of simulated cycles
perf: test-top-build
	$(PYTHON) $(ROOT)/dv/top/cases_perf.py --binary $(TOP_BINARY) --out $(BUILD)/perf --messages $(PERF_MESSAGES) \
	  --keys $(PERF_KEYS) --jobs $(PERF_JOBS) --chunk $(PERF_CHUNK)
