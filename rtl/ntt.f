-f rtl/common.f
rtl/ntt/rf_ntt_pkg.sv
rtl/ntt/rf_ntt_modmul.sv
rtl/ntt/rf_ntt_lane.sv
rtl/ntt/rf_ntt_mem.sv
rtl/ntt/rf_ntt_port.sv
rtl/ntt/rf_ntt_core.sv
rtl/ntt/rf_ntt.sv
