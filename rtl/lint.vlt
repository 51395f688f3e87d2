`verilator_config
// the package serves every unit, so a build that leaves some of it unused is expected
lint_off -rule UNUSEDPARAM -file "*/rf_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/rf_pkg.sv"
// assertion disable iff samples the asynchronous reset in the clocked domain, which is intended
lint_off -rule SYNCASYNCNET
