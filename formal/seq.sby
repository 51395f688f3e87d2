# logn2, logn3: smtbmc bitwuzla, bounded at 32 cycles. k-induction did not close
# (doc/test_plan.rst). 32 cycles hold a LOAD_KEY from dispatch through its pre-wipe and
# expansion, a SIGN on its key and a ZEROIZE that takes the region from the F job, but
# not every order of several jobs per context, so the depth is not shown to reach every
# state of the property. A KEYGEN runs the same region steps as a LOAD_KEY, and its covers
# are reached by cycle 16.
# cover: smtbmc bitwuzla to 32 cycles at logn 2

[tasks]
logn2 prove
logn3 prove
cover

[options]
prove: mode bmc
prove: depth 32
cover: mode cover
cover: depth 32
timeout 900

[engines]
smtbmc bitwuzla

[script]
logn2: read_slang -D SYNTHESIS -f rtl/seq.f formal/seq/rf_formal_seq.sv --top rf_formal_seq -G LOGN=2
logn3: read_slang -D SYNTHESIS -f rtl/seq.f formal/seq/rf_formal_seq.sv --top rf_formal_seq -G LOGN=3
cover: read_slang -D SYNTHESIS -f rtl/seq.f formal/seq/rf_formal_seq.sv --top rf_formal_seq -G LOGN=2
hierarchy -top rf_formal_seq
proc
# a wipe may end after any number of rows, and the VERIFY flow answers freely
cutpoint w:u_regions.g_region[*].wipe_row w:u_seq.u_vctx.u_verify.*
prep -top rf_formal_seq
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/seq.f rtl/seq.f
rtl/common rtl/common
rtl/seq rtl/seq
rtl/keyx rtl/keyx
formal/seq/rf_formal_seq.sv formal/seq/rf_formal_seq.sv
