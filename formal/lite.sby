# prove: abc pdr, unbounded
# cover: smtbmc yices to 12 cycles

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
read_slang -D SYNTHESIS -f rtl/hostq.f formal/hostq/rf_formal_lite.sv --top rf_formal_lite
prep -top rf_formal_lite

[files]
rtl/common.f rtl/common.f
rtl/hostq.f rtl/hostq.f
rtl/common rtl/common
rtl/hostq rtl/hostq
formal/hostq/rf_formal_lite.sv formal/hostq/rf_formal_lite.sv
