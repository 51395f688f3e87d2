# lite_read_write_together over many seeds, outside the suite; seed 1 is the default case and the
# other seeds move its later rounds, with the simulator seed equal to the case seed
LITE_SWEEP_SEEDS ?= 100
LITE_SWEEP_JOBS ?= 2
LITE_SWEEP := $(BUILD)/sweep-lite

.PHONY: sweep-lite-rw
sweep-lite-rw: test-top-build
	rm -rf $(LITE_SWEEP)
	mkdir -p $(LITE_SWEEP)
	seq 1 $(LITE_SWEEP_SEEDS) | xargs -P $(LITE_SWEEP_JOBS) -I{} sh -c 'mkdir -p $(LITE_SWEEP)/s{} && \
	  $(PYTHON) $(ROOT)/dv/top/gen_cases.py --out $(LITE_SWEEP)/s{}/cases --seed {} --only lite_read_write_together \
	  >$(LITE_SWEEP)/s{}/gen.log 2>&1 && cd $(LITE_SWEEP)/s{} && $(TOP_BINARY) +test=lite_read_write_together \
	  +cases=$(LITE_SWEEP)/s{}/cases +verilator+seed+{} >run.log 2>&1 && grep -q "^TEST PASSED" run.log && \
	  echo "PASS seed {}" || echo "FAIL seed {}"' | sort -k3 -n | tee $(LITE_SWEEP)/summary.log
	test "$$(grep -c '^PASS' $(LITE_SWEEP)/summary.log)" -eq $(LITE_SWEEP_SEEDS)
