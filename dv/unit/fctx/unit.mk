FCTX_VECTORS := $(BUILD)/fctx/vectors

LINT_BUILDS += rtl/keyx.f:rf_keyx rtl/sign.f:rf_sign rtl/fctx.f:rf_fctx
ELAB_TOPS += rtl/fctx.f:rf_fctx
TEST_TARGETS += test-fctx

.PHONY: test-fctx test-fctx-small fctx-vectors

fctx-vectors:
	mkdir -p $(FCTX_VECTORS)
	$(PYTHON) $(ROOT)/dv/unit/fctx/gen_cases.py --out $(FCTX_VECTORS) --seed 7

test-fctx: fctx-vectors
	$(call rf_verilate,fctx,-f $(ROOT)/dv/unit/fctx/tb.f,tb_rf_fctx,,+vectors=$(FCTX_VECTORS))

# the same jobs on the smallest build, outside the default suite to keep CI short
test-fctx-small: fctx-vectors
	$(call rf_verilate,fctx_small,-f $(ROOT)/dv/unit/fctx/tb.f,tb_rf_fctx,-GFP_PIPES=1 -GLANES=1 -GSLOTS=1 -GMAX_LOGN=9,+vectors=$(FCTX_VECTORS))

# the same job script with keys of logn 9 and 10, for the cycle figures in the README; outside the suite because it runs for minutes
.PHONY: perf-fctx
perf-fctx:
	mkdir -p $(BUILD)/fctx_perf/vectors
	$(PYTHON) $(ROOT)/dv/unit/fctx/gen_cases.py --out $(BUILD)/fctx_perf/vectors --seed 7 --logn 9 10 --no-limit-case
	$(call rf_verilate,fctx_perf,-f $(ROOT)/dv/unit/fctx/tb.f,tb_rf_fctx,,+vectors=$(BUILD)/fctx_perf/vectors +watchdog=50000000 +timeout=2000000)

# LOAD_KEY at logn 2 to 10 from random initial states, outside the suite because it runs for
# tens of minutes; SWEEP_JOBS simulator processes share the seeds
SWEEP_FIRST ?= 1
SWEEP_SEEDS ?= 50
SWEEP_KEYS ?= 3
SWEEP_JOBS ?= 2
.PHONY: sweep-loadkey
sweep-loadkey:
	mkdir -p $(BUILD)/sweep
	$(PYTHON) $(ROOT)/dv/unit/fctx/gen_sweep.py --out $(BUILD)/sweep/vectors --keys $(SWEEP_KEYS)
	$(VERILATOR) $(VFLAGS) --binary $(VBUILD) --quiet -Mdir $(BUILD)/sweep/obj --top-module tb_rf_fctx $(ROOT)/rtl/lint.vlt -f $(ROOT)/dv/unit/fctx/tb.f >$(BUILD)/sweep/build.log 2>&1 || (tail -40 $(BUILD)/sweep/build.log; echo BUILD FAILED; exit 1)
	$(PYTHON) $(ROOT)/dv/unit/fctx/run_sweep.py --bin $(BUILD)/sweep/obj/Vtb_rf_fctx --vectors $(BUILD)/sweep/vectors --logs $(BUILD)/sweep/logs --first $(SWEEP_FIRST) --seeds $(SWEEP_SEEDS) --keys $(SWEEP_KEYS) --jobs $(SWEEP_JOBS) | tee $(BUILD)/sweep/summary.log
