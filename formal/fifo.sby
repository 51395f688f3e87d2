[tasks]
prove_depth4 prove
prove_depth3 prove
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
~prove_depth3: read_slang -D SYNTHESIS -f rtl/common.f formal/common/rf_formal_fifo.sv --top rf_formal_fifo
prove_depth3: read_slang -D SYNTHESIS -f rtl/common.f formal/common/rf_formal_fifo.sv --top rf_formal_fifo -G DEPTH=3
prep -top rf_formal_fifo

[files]
rtl/common.f rtl/common.f
rtl/common rtl/common
formal/common/rf_formal_fifo.sv formal/common/rf_formal_fifo.sv
