-f rtl/common.f
rtl/keyx/rf_key_regions.sv
rtl/seq/rf_seq_verify.sv
rtl/seq/rf_seq_vctx.sv
rtl/seq/rf_seq.sv
