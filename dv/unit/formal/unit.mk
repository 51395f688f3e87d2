FORMAL_TARGETS += formal-fifo formal-lite formal-hostq formal-seq formal-tree formal-dma formal-sampz formal-ntru
FORMAL_TARGETS += formal-ntru-msub formal-kgen-flow

# each proof runs from the repository root, where the sby files name their sources,
# and sby fails a cover task on any cover statement it does not reach
FORMAL_OUT := $(BUILD)/formal
SBY ?= sby
# one task at a time per proof, so the time-outs hold on a two-core machine where make runs two proofs.
# The time-out of sby runs from the start of the call for every task it names, also while a
# task waits for its turn, so the longer targets are split into calls of their own.
FORMAL_JOBS ?= 1
rf_sby = cd $(ROOT) && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_OUT)/$(1) formal/$(1).sby $(2)

.PHONY: formal-fifo formal-lite formal-hostq formal-seq formal-tree formal-dma formal-sampz formal-ntru
.PHONY: formal-ntru-msub formal-kgen-flow formal-kgen-flow-prove

formal-fifo:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,fifo,prove_depth4 prove_depth3 cover)
	$(call rf_sby,skid,prove cover)

formal-lite:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,lite,prove cover)

formal-hostq:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,hostq,prove)
	$(call rf_sby,hostq,queues)
	$(call rf_sby,hostq,wrap)

formal-seq:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,seq,logn2 logn3 cover)

formal-tree:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,tree,logn2 logn3)
	$(call rf_sby,tree,stack4 cover2 cover3 cover4)
	$(call rf_sby,tree,open5 cover5)

formal-dma:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,dma,prove)
	$(call rf_sby,dma,cancel cover bus)

formal-sampz:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,sampz,prove cover)
	$(call rf_sby,sampz,full)

# the calls of formal-ntru are targets of their own, so that make -j runs them side by side
FORMAL_NTRU_CALLS := prove-cover bmc bmc_conv cover_conv prove_approx-cover_approx prove1-cover1-prove_approx1 \
  bmc_small cover_small
formal-ntru: $(addprefix formal-ntru-call-,$(FORMAL_NTRU_CALLS))

formal-ntru-call-%:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,ntru,$(subst -, ,$*))

formal-ntru-msub:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,ntru_msub,prove cover)
	$(call rf_sby,ntru_msub,prove0 prove1 prove3 prove4 prove5 prove6)
	$(call rf_sby,ntru_msub,prove7 prove8 prove9 prove10)

formal-kgen-flow:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,kgen_flow,bmc cover)

# undecided, k-induction fails on an unreachable state (doc/known_issues.rst), so it is not
# part of make formal
formal-kgen-flow-prove:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,kgen_flow,prove)
