-f rtl/common.f
rtl/keyx/rf_keyx_pkg.sv
rtl/sign/rf_pass_track.sv
rtl/keyx/rf_keyx_load.sv
rtl/keyx/rf_keyx_tree.sv
rtl/keyx/rf_keyx.sv
