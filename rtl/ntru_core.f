-f rtl/common.f
rtl/ntru/rf_ntru_pkg.sv
rtl/ntru/rf_ntru_mont.sv
rtl/ntru/rf_ntru_lane.sv
rtl/ntru/rf_ntru_mem.sv
rtl/ntru/rf_ntru_ntt.sv
rtl/ntru/rf_ntru_word.sv
rtl/ntru/rf_ntru_conv_round.sv
rtl/ntru/rf_ntru_conv_read.sv
rtl/ntru/rf_ntru_conv_write.sv
rtl/ntru/rf_ntru_conv.sv
rtl/ntru/rf_ntru_approx.sv
rtl/ntru/rf_ntru_clear.sv
rtl/ntru/rf_ntru_msub_mul.sv
rtl/ntru/rf_ntru_msub_digits.sv
rtl/ntru/rf_ntru_msub.sv
rtl/ntru/rf_ntru_core.sv
