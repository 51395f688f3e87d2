-f rtl/kgen.f
-f rtl/ntru.f
rtl/kgen/rf_kgen_check.sv
rtl/kgen/rf_kgen_image.sv
rtl/kgen/rf_kgen_seed.sv
rtl/kgen/rf_kgen_feed.sv
rtl/kgen/rf_kgen_out.sv
rtl/kgen/rf_kgen.sv
