-f rtl/common.f
rtl/kgen/rf_kgen_pkg.sv
rtl/kgen/rf_kgen_sample_pkg.sv
rtl/kgen/rf_kgen_sample.sv
