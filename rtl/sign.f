-f rtl/common.f
rtl/sign/rf_sign_pkg.sv
rtl/sign/rf_sign_norm.sv
rtl/sign/rf_sign_pack.sv
rtl/sign/rf_pass_track.sv
rtl/sign/rf_sign_front.sv
rtl/sign/rf_sign_verify.sv
rtl/sign/rf_sign_write.sv
rtl/sign/rf_sign.sv
