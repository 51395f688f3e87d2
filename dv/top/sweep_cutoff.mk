# a KEYGEN cut off by a ZEROIZE of its region at many points, outside the suite, on the default build and the
# 4-1-4-9 build; each build writes its summary to $(BUILD)/sweep-cutoff/<build>/summary.txt
SWEEP_CUTOFF_JOBS ?= 2
SWEEP_CUTOFF_STEP ?= 50
SWEEP_CUTOFF_DEGREES ?= 2 4
SWEEP_CUTOFF_DENSE ?= --dense SOLVE 2400 2900
SWEEP_CUTOFF_OUT ?= $(BUILD)/sweep-cutoff

sweep_cutoff = $(PYTHON) $(ROOT)/dv/top/sweep_cutoff.py --binary $(call top_dir,$(1))/obj/Vtb_rf_falcon --build $(1) \
  --out $(SWEEP_CUTOFF_OUT)/$(1) --jobs $(SWEEP_CUTOFF_JOBS) --step $(SWEEP_CUTOFF_STEP) \
  --degrees $(SWEEP_CUTOFF_DEGREES) $(SWEEP_CUTOFF_DENSE)

.PHONY: sweep-cutoff sweep-cutoff-default sweep-cutoff-4-1-4-9

sweep-cutoff: sweep-cutoff-default sweep-cutoff-4-1-4-9

sweep-cutoff-default: test-top-build
	$(call sweep_cutoff,$(TOP_DEFAULT))

sweep-cutoff-4-1-4-9: test-top-build-4-1-4-9
	$(call sweep_cutoff,4-1-4-9)
