# prove: abc pdr, unbounded. Two copies of rf_kgen_sample at MAX_LOGN 2 share the timing of every
# handshake, flush and wipe and the logn of every candidate, while stream words, table, scalars
# and read addresses are free in each copy. Ready, done, read responses, busy and wipe_done stay
# equal, wipe_done comes exactly kgen_wipe_latency after the wipe, and a flush leaves the unit
# idle with no done and no read response in the next cycle.
# cover: smtbmc bitwuzla to 12 cycles, a wipe finished, a read answered, a beat of one and of two
# words taken and a flush during a candidate.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 3000

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/kgen.f formal/kgen/rf_formal_kgen.sv --top rf_formal_kgen
hierarchy -top rf_formal_kgen
proc
prep -top rf_formal_kgen
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/kgen.f rtl/kgen.f
rtl/common rtl/common
rtl/kgen rtl/kgen
formal/kgen/rf_formal_kgen.sv formal/kgen/rf_formal_kgen.sv
