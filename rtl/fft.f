-f rtl/fpu.f
rtl/fft/rf_fft_pkg.sv
rtl/fft/rf_fft_items.sv
rtl/fft/rf_fft_mem.sv
rtl/fft/rf_fft_feed.sv
rtl/fft/rf_fft_ports.sv
rtl/fft/rf_fft.sv
