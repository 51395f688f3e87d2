# prove: smtbmc bitwuzla, k-induction at depth 3, unbounded, for rf_ntru_msub at logn 2 with every
# word count of y and of f or b (1 to 511) and every shift that the operand rules allow. The
# memory data, addresses and bounds of the two copies are free, and only the kind, logn, word
# counts, shift and timing of their commands are shared. The harness states the control state of
# each copy as a function of the cycles since its command, which makes the properties inductive.
# cover: smtbmc bitwuzla to 60 cycles, both operations completed.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 60
timeout 900

[engines]
smtbmc bitwuzla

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
