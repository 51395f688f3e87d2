-f rtl/common.f
rtl/fpu/rf_fp_pkg.sv
rtl/fpu/rf_fp_add.sv
rtl/fpu/rf_fp_mul.sv
rtl/sampz/rf_sampz_pkg.sv
rtl/sampz/rf_sampz_fadd.sv
rtl/sampz/rf_sampz_fmul.sv
rtl/sampz/rf_sampz_horner.sv
rtl/sampz/rf_sampz_lane.sv
rtl/sampz/rf_sampz.sv
