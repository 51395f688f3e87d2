# bmc: smtbmc bitwuzla to 60 cycles, bounded, for rf_ntru_msub at logn 2 with 1 to 3 words of y
# and of f or b and every legal shift. The memory data, addresses and bounds of the two copies are
# free, and only the kind, logn, word counts, shift and timing of their commands are shared.
# 60 cycles are past the longest operation of the harness (NTRU_MSUB with six word slots, 49
# cycles), so every operation started from reset ends inside the bound. abc pdr did not decide
# this harness within 900 s, so it has no prove task.
# cover: smtbmc bitwuzla to 60 cycles, both operations completed.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 60
timeout 900

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
hierarchy -top rf_formal_ntru_msub
proc
prep -top rf_formal_ntru_msub
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/ntru_core.f rtl/ntru_core.f
rtl/common rtl/common
rtl/ntru rtl/ntru
formal/ntru_msub/rf_formal_ntru_msub.sv formal/ntru_msub/rf_formal_ntru_msub.sv
