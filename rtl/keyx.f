-f rtl/common.f
rtl/keyx/rf_keyx_pkg.sv
rtl/keyx/rf_keyx.sv
