# prove: smtbmc bitwuzla, bounded at 24 cycles, cancel at 13. abc pdr did not decide
# every assertion (doc/test_plan.rst). 24 cycles reach 8 read bursts outstanding and a
# write response, but not a command split into more bursts than that or a bus timeout,
# so the depth is not enough to reach every state of the property.
# cover: smtbmc bitwuzla to 24 cycles

[tasks]
prove
cancel
cover

[options]
prove: mode bmc
prove: depth 24
cancel: mode bmc
cancel: depth 13
cover: mode cover
cover: depth 24
# the cover traces of the whole master are slow to write, so only the witness files are written
cover: vcd off
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D RF_FORMAL_NO_CANCEL -f rtl/dma.f formal/dma/rf_formal_dma.sv --top rf_formal_dma
cancel: read_slang -D SYNTHESIS -f rtl/dma.f formal/dma/rf_formal_dma.sv --top rf_formal_dma
cover: read_slang -D SYNTHESIS -f rtl/dma.f formal/dma/rf_formal_dma.sv --top rf_formal_dma
prep -top rf_formal_dma
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/dma.f rtl/dma.f
rtl/common rtl/common
rtl/dma rtl/dma
formal/dma/rf_formal_dma.sv formal/dma/rf_formal_dma.sv
