-f rtl/ntru.f
-f rtl/fft.f
dv/unit/ntru_solve/tb_rf_ntru_solve.sv
