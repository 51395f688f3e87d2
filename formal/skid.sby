[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -f rtl/common.f formal/common/rf_formal_skid.sv --top rf_formal_skid
prep -top rf_formal_skid

[files]
rtl/common.f rtl/common.f
rtl/common rtl/common
formal/common/rf_formal_skid.sv formal/common/rf_formal_skid.sv
