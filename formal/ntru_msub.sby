# prove: smtbmc bitwuzla, k-induction at depth 3, unbounded, for rf_ntru_msub at logn 2 with every
# word count of y and of f or b (1 to 511) and every shift that the operand rules allow. The
# memory data, addresses and bounds of the two copies are free, and only the kind, logn, word
# counts, shift and timing of their commands are shared. The harness states the control state of
# each copy as a function of the cycles since its command, which makes the properties inductive.
# prove0 to prove10: the same proof at each other logn of the default build, with 1 to 4 words.
# cover: smtbmc bitwuzla to 60 cycles, both operations completed at logn 2.

[tasks]
prove
cover
prove0 small
prove1 small
prove3 small
prove4 small
prove5 small
prove6 small
prove7 small
prove8 small
prove9 small
prove10 small

[options]
prove: mode prove
prove: depth 3
small: mode prove
small: depth 3
cover: mode cover
cover: depth 60
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
cover: read_slang -D SYNTHESIS -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove0: read_slang -D SYNTHESIS -G LOGN=0 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove1: read_slang -D SYNTHESIS -G LOGN=1 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove3: read_slang -D SYNTHESIS -G LOGN=3 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove4: read_slang -D SYNTHESIS -G LOGN=4 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove5: read_slang -D SYNTHESIS -G LOGN=5 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove6: read_slang -D SYNTHESIS -G LOGN=6 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove7: read_slang -D SYNTHESIS -G LOGN=7 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove8: read_slang -D SYNTHESIS -G LOGN=8 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove9: read_slang -D SYNTHESIS -G LOGN=9 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
prove10: read_slang -D SYNTHESIS -G LOGN=10 -G WORDS_LIMIT=4 -f rtl/ntru_core.f formal/ntru_msub/rf_formal_ntru_msub.sv --top rf_formal_ntru_msub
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
