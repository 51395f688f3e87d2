`verilator_config
// the package serves every unit, so a build that leaves some of it unused is expected
lint_off -rule UNUSEDPARAM -file "*/rf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rf_pkg.sv"
// assertion disable iff samples the asynchronous reset in the clocked domain, which is intended
lint_off -rule SYNCASYNCNET
// the floating-point helper package serves adders, multipliers and the divider, and helpers read only the fields they need
lint_off -rule UNUSEDPARAM -file "*/rf_fp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rf_fp_pkg.sv"
// unit file lists nest the lists they depend on, so a top-level list names some files more than once
lint_off -rule MODDUP
