# shared rule: build and run one Verilator testbench
# usage: $(call rf_verilate,name,file_list_args,top,extra_flags,plusargs)
define rf_verilate
	mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VFLAGS) --binary $(VBUILD) --quiet -Mdir $(BUILD)/$(1) --top-module $(3) $(ROOT)/rtl/lint.vlt $(2) $(4) >$(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; echo BUILD FAILED; exit 1)
	$(call rf_cov_expect,$(BUILD)/$(1)/coverage.dat)
	cd $(BUILD)/$(1) && ./V$(3) $(5) $(call rf_cov_file,$(BUILD)/$(1)/coverage.dat) | tee run.log
	grep -q "^TEST PASSED" $(BUILD)/$(1)/run.log
endef

# make coverage sets COVERAGE, and every run then writes its own coverage file and names it in the run list
COVERAGE ?=
COV_RUNS = $(BUILD)/coverage_runs.txt
ifneq ($(COVERAGE),)
VFLAGS += --coverage-line --coverage-user
endif
rf_cov_file = $(if $(COVERAGE),+verilator+coverage+file+$(1))
rf_cov_expect = $(if $(COVERAGE),rm -f $(1) && echo $(1) >> $(COV_RUNS),true)
