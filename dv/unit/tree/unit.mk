LINT_BUILDS += rtl/tree.f:rf_tree
TEST_TARGETS += test-tree test-tree-sys-p1 test-tree-sys-p2
ELAB_TOPS += rtl/tree.f:rf_tree

TREE_DV := $(ROOT)/dv/unit/tree
TREE_TB := $(TREE_DV)/tb_tree_fp.sv $(TREE_DV)/tb_tree_fpu_model.sv $(TREE_DV)/tb_tree_fft_model.sv \
  $(TREE_DV)/tb_rf_tree_bench.sv $(TREE_DV)/tb_rf_tree.sv
# unoptimized c++ halves the build of rf_fft and rf_fpu, which costs more than the run
TREE_CFLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-tree test-tree-sys-p1 test-tree-sys-p2

# walker and leaf engine against testbench models of rf_fft and rf_fpu
test-tree:
	mkdir -p $(BUILD)/tree
	$(PYTHON) $(TREE_DV)/tree_cases.py $(BUILD)/tree 1 more
	$(call rf_verilate,tree,-f $(ROOT)/rtl/sampz.f -f $(ROOT)/rtl/tree.f $(TREE_TB),tb_rf_tree,$(TREE_CFLAGS),+cases=$(BUILD)/tree)

# rf_tree, rf_sampz, rf_fft and rf_fpu together at one pipe count and lanes 1, 2 and 4
test-tree-sys-p1 test-tree-sys-p2: test-tree-sys-p%:
	mkdir -p $(BUILD)/tree_sys_p$*
	$(PYTHON) $(TREE_DV)/tree_cases.py $(BUILD)/tree_sys_p$* 2
	$(call rf_verilate,tree_sys_p$*,-f $(ROOT)/rtl/sampz.f -f $(ROOT)/rtl/tree.f -f $(ROOT)/rtl/fft.f -f $(ROOT)/rtl/fpu.f $(TREE_TB),tb_rf_tree,-DRF_TREE_REAL_FFT -GPIPES=$* $(TREE_CFLAGS),+cases=$(BUILD)/tree_sys_p$*)
