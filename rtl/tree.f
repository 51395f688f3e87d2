-f rtl/common.f
rtl/tree/rf_tree_pkg.sv
rtl/tree/rf_tree_leaf.sv
rtl/tree/rf_tree.sv
