-f rtl/ntru_core.f
-f rtl/ntru_gcd.f
rtl/ntru/rf_ntru_babai.sv
rtl/ntru/rf_ntru_map_pkg.sv
rtl/ntru/rf_ntru_solve_pkg.sv
rtl/ntru/rf_ntru_ctrl_rows.sv
rtl/ntru/rf_ntru_ctrl_op.sv
rtl/ntru/rf_ntru_ctrl.sv
rtl/ntru/rf_ntru.sv
