# prove: smtbmc bitwuzla, bounded at 24 cycles, cancel at 13. abc pdr did not decide
# every assertion (doc/test_plan.rst). The harness keeps the bus timeout below 64
# cycles. 24 cycles reach 8 read bursts outstanding, a write response, a write
# command split into a ninth burst (cycle 12) and a timeout fault (cycle 7, on R at
# cycle 8, on B at cycle 9). A read command of more than 8 bursts needs about 100
# beats through the 32-beat read buffer and is not reached, so the depth is not
# enough for every state.
# cover: smtbmc bitwuzla to 24 cycles. bus: the same without cancel, as in prove.

[tasks]
prove
cancel
cover
bus

[options]
prove: mode bmc
prove: depth 24
cancel: mode bmc
cancel: depth 13
cover: mode cover
cover: depth 24
bus: mode cover
bus: depth 24
# the cover traces of the whole master are slow to write, so only the witness files are written
cover: vcd off
bus: vcd off
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D RF_FORMAL_NO_CANCEL -f rtl/dma.f formal/dma/rf_formal_dma.sv --top rf_formal_dma
cancel: read_slang -D SYNTHESIS -f rtl/dma.f formal/dma/rf_formal_dma.sv --top rf_formal_dma
cover: read_slang -D SYNTHESIS -f rtl/dma.f formal/dma/rf_formal_dma.sv --top rf_formal_dma
bus: read_slang -D SYNTHESIS -D RF_FORMAL_NO_CANCEL -f rtl/dma.f formal/dma/rf_formal_dma.sv --top rf_formal_dma
prep -top rf_formal_dma
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/dma.f rtl/dma.f
rtl/common rtl/common
rtl/dma rtl/dma
formal/dma/rf_formal_dma.sv formal/dma/rf_formal_dma.sv
