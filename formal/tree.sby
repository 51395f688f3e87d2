# logn2: abc pdr, unbounded
# logn3: smtbmc bitwuzla, k-induction at depth 72, the step closes at 69 cycles
# stack4: smtbmc bitwuzla, bounded at 40 cycles. That reaches the deepest stack of a
# logn 4 walk (cover4), but it is not shown to reach every stack state at logn 4.
# open5: smtbmc bitwuzla, bounded at 64 cycles. A pass first waits at a full rf_fft,
# seven passes open, in cycle 59 of a logn 5 walk (cover5), so the depth holds the
# open limit against the take and answer rules. A whole walk at logn 5 is longer, so
# the walk bound is not checked there.
# covers: smtbmc bitwuzla, one whole walk at logn 2 and 3, the deepest stack at logn 4
# and 5, and seven passes open at logn 5

[tasks]
logn2 prove
logn3 prove
stack4 prove
open5 prove
cover2 cover
cover3 cover
cover4 cover
cover5 cover

[options]
logn2: mode prove
logn3: mode prove
logn3: depth 72
stack4: mode bmc
stack4: depth 40
open5: mode bmc
open5: depth 64
cover: mode cover
cover2: depth 40
cover3: depth 100
cover4: depth 40
cover5: depth 64
timeout 900

[engines]
logn2: abc pdr
logn3: smtbmc bitwuzla
stack4: smtbmc bitwuzla
open5: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
logn2: read_slang -D SYNTHESIS -f rtl/tree.f formal/tree/rf_formal_tree.sv --top rf_formal_tree -G LOGN=2 -G BOUND=24
cover2: read_slang -D SYNTHESIS -f rtl/tree.f formal/tree/rf_formal_tree.sv --top rf_formal_tree -G LOGN=2 -G BOUND=24
logn3: read_slang -D SYNTHESIS -f rtl/tree.f formal/tree/rf_formal_tree.sv --top rf_formal_tree -G LOGN=3 -G BOUND=80
cover3: read_slang -D SYNTHESIS -f rtl/tree.f formal/tree/rf_formal_tree.sv --top rf_formal_tree -G LOGN=3 -G BOUND=80
stack4: read_slang -D SYNTHESIS -f rtl/tree.f formal/tree/rf_formal_tree.sv --top rf_formal_tree -G LOGN=4 -G BOUND=200
cover4: read_slang -D SYNTHESIS -f rtl/tree.f formal/tree/rf_formal_tree.sv --top rf_formal_tree -G LOGN=4 -G BOUND=200
open5: read_slang -D SYNTHESIS -f rtl/tree.f formal/tree/rf_formal_tree.sv --top rf_formal_tree -G LOGN=5 -G BOUND=255
cover5: read_slang -D SYNTHESIS -f rtl/tree.f formal/tree/rf_formal_tree.sv --top rf_formal_tree -G LOGN=5 -G BOUND=255
hierarchy -top rf_formal_tree
proc
# every net of the leaf engine is left free, the harness bounds its handshakes
cutpoint w:u_tree.u_leaf.*
prep -top rf_formal_tree
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/tree.f rtl/tree.f
rtl/common rtl/common
rtl/tree rtl/tree
formal/tree/rf_formal_tree.sv formal/tree/rf_formal_tree.sv
