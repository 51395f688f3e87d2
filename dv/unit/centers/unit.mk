CENTERS_DV := $(ROOT)/dv/unit/centers
CENTERS_VECTORS := $(BUILD)/centers/vectors
CENTERS_VECTORS_FULL := $(BUILD)/centers/vectors_full
# one build per lane and pipe count, named l<lanes>p<pipes>
CENTERS_BUILDS := l1p1 l2p1 l4p1 l1p2 l2p2 l4p2
# light optimization of the evaluation code only, which builds about as fast as none and runs ten times faster
CENTERS_CFLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

TEST_TARGETS += test-centers

.PHONY: test-centers test-centers-full centers-vectors centers-vectors-full
.PHONY: $(addprefix test-centers-,$(CENTERS_BUILDS)) $(addprefix test-centers-full-,$(CENTERS_BUILDS))

centers-vectors:
	mkdir -p $(CENTERS_VECTORS)
	$(PYTHON) $(CENTERS_DV)/gen_centers.py --out $(CENTERS_VECTORS) --logn 2 3 | tee $(CENTERS_VECTORS)/gen.log

centers-vectors-full:
	mkdir -p $(CENTERS_VECTORS_FULL)
	$(PYTHON) $(CENTERS_DV)/gen_centers.py --out $(CENTERS_VECTORS_FULL) --logn 9 | tee $(CENTERS_VECTORS_FULL)/gen.log

test-centers: $(addprefix test-centers-,$(CENTERS_BUILDS))

# logn 2 and 3 on one build
$(addprefix test-centers-,$(CENTERS_BUILDS)): test-centers-%: centers-vectors
	$(call rf_verilate,centers_$*,-f $(CENTERS_DV)/tb.f,tb_rf_centers,$(CENTERS_CFLAGS) \
	  -GLANES=$(word 1,$(subst p, ,$(subst l,,$*))) -GFP_PIPES=$(word 2,$(subst p, ,$(subst l,,$*))),+vectors=$(CENTERS_VECTORS))

# logn 9 on the same builds, after their logn 2 and 3 run; outside the suite because it runs for minutes
test-centers-full: $(addprefix test-centers-full-,$(CENTERS_BUILDS))

$(addprefix test-centers-full-,$(CENTERS_BUILDS)): test-centers-full-%: test-centers-% centers-vectors-full
	cd $(BUILD)/centers_$* && ./Vtb_rf_centers +vectors=$(CENTERS_VECTORS_FULL) +watchdog=10000000 +timeout=1000000 \
	  | tee run_full.log
	grep -q "^TEST PASSED" $(BUILD)/centers_$*/run_full.log
