-f rtl/fpu.f
rtl/fft/rf_fft_pkg.sv
rtl/fft/rf_fft_items.sv
rtl/fft/rf_fft_mem.sv
rtl/fft/rf_fft_feed.sv
rtl/fft/rf_fft_ports.sv
rtl/fft/rf_fft_front.sv
rtl/fft/rf_fft_seq.sv
rtl/fft/rf_fft_track.sv
rtl/fft/rf_fft_wb.sv
rtl/fft/rf_fft.sv
