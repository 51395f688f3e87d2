-f rtl/fpu.f
dv/unit/fpu/rf_fpu_build.sv
