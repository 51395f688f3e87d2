-f rtl/fft.f
-f rtl/kgen_flow.f
rtl/sampz/rf_sampz_pkg.sv
rtl/sampz/rf_sampz_fadd.sv
rtl/sampz/rf_sampz_fmul.sv
rtl/sampz/rf_sampz_horner.sv
rtl/sampz/rf_sampz_lane.sv
rtl/sampz/rf_sampz.sv
rtl/tree/rf_tree_pkg.sv
rtl/tree/rf_tree_leaf.sv
rtl/tree/rf_tree.sv
rtl/sign/rf_pass_track.sv
rtl/keyx/rf_keyx_pkg.sv
rtl/keyx/rf_keyx_load.sv
rtl/keyx/rf_keyx_tree.sv
rtl/keyx/rf_keyx.sv
rtl/sign/rf_sign_pkg.sv
rtl/sign/rf_sign_norm.sv
rtl/sign/rf_sign_pack.sv
rtl/sign/rf_sign_front.sv
rtl/sign/rf_sign_verify.sv
rtl/sign/rf_sign_write.sv
rtl/sign/rf_sign.sv
rtl/top/rf_fctx_job.sv
rtl/top/rf_fctx.sv
