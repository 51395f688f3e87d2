-f rtl/common.f
rtl/sign/rf_sign_pkg.sv
rtl/sign/rf_sign_norm.sv
rtl/sign/rf_sign_pack.sv
rtl/sign/rf_sign.sv
