FORMAL_TARGETS += formal-fifo formal-lite formal-hostq formal-seq formal-tree formal-dma formal-sampz

# each proof runs from the repository root, where the sby files name their sources,
# and sby fails a cover task on any cover statement it does not reach
FORMAL_OUT := $(BUILD)/formal
SBY ?= sby
# one task at a time per proof, so the time-outs hold on a two-core machine where make runs two proofs
FORMAL_JOBS ?= 1
rf_sby = cd $(ROOT) && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(FORMAL_OUT)/$(1) formal/$(1).sby $(2)

.PHONY: formal-fifo formal-lite formal-hostq formal-seq formal-tree formal-dma formal-sampz

formal-fifo:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,fifo,prove_depth4 prove_depth3 cover)
	$(call rf_sby,skid,prove cover)

formal-lite:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,lite,prove cover)

formal-hostq:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,hostq,prove queues wrap)

formal-seq:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,seq,logn2 logn3 cover)

formal-tree:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,tree,logn2 logn3 stack4 open5 cover2 cover3 cover4 cover5)

formal-dma:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,dma,prove cancel cover bus)

formal-sampz:
	mkdir -p $(FORMAL_OUT)
	$(call rf_sby,sampz,prove cover)
