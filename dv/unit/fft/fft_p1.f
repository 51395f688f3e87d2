-f rtl/fft.f
dv/unit/fft/rf_fft_p1.sv
