PERF_KEYGEN_JOBS ?= 3
PERF_KEYGEN_DEGREES ?= 2 3 9 10
PERF_KEYGEN_OUT ?= $(BUILD)/perf_keygen

PERF_KEYGEN = $(PYTHON) $(ROOT)/dv/top/keygen_phases.py --binary $(TOP_BINARY) --out $(PERF_KEYGEN_OUT) \
  --jobs $(PERF_KEYGEN_JOBS) --degrees $(PERF_KEYGEN_DEGREES)

.PHONY: perf-keygen perf-keygen-measure perf-keygen-mean perf-keygen-candidates

# outside CI: a logn 10 run is most of an hour of simulation
perf-keygen: test-top-build
	$(PERF_KEYGEN) --run --mean

# the phase counts of the table, from runs without the checker's list
perf-keygen-measure: test-top-build
	$(PERF_KEYGEN) --measure

perf-keygen-mean:
	$(PYTHON) $(ROOT)/dv/top/keygen_phases.py --mean

perf-keygen-candidates:
	$(PYTHON) $(ROOT)/dv/top/keygen_phases.py --candidates
