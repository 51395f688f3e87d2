# shared rule: build and run one Verilator testbench
# usage: $(call rf_verilate,name,file_list_args,top,extra_flags,plusargs)
define rf_verilate
	mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VFLAGS) --binary -j 2 --quiet -Mdir $(BUILD)/$(1) --top-module $(3) $(ROOT)/rtl/lint.vlt $(2) $(4) >$(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; echo BUILD FAILED; exit 1)
	cd $(BUILD)/$(1) && ./V$(3) $(5) | tee run.log
	grep -q "^TEST PASSED" $(BUILD)/$(1)/run.log
endef
