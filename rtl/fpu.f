-f rtl/common.f
rtl/fpu/rf_fp_pkg.sv
rtl/fpu/rf_fp_add.sv
rtl/fpu/rf_fp_mul.sv
rtl/fpu/rf_fpu_delay.sv
rtl/fpu/rf_fpu_pipe.sv
rtl/fpu/rf_fpu_divsqrt.sv
rtl/fpu/rf_fpu_cvt.sv
rtl/fpu/rf_fpu_div.sv
rtl/fpu/rf_fpu.sv
