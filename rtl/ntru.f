-f rtl/ntru_core.f
-f rtl/ntru_gcd.f
rtl/ntru/rf_ntru_map_pkg.sv
rtl/ntru/rf_ntru_solve_pkg.sv
rtl/ntru/rf_ntru_ctrl_rows.sv
rtl/ntru/rf_ntru_ctrl.sv
