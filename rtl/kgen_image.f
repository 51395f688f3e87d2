-f rtl/common.f
rtl/kgen/rf_kgen_pkg.sv
rtl/kgen/rf_kgen_image.sv
