# prove: abc pdr, unbounded. Two copies of rf_kgen_check at MAX_LOGN 2 share the timing of every
# handshake, flush and wipe, the logn of every check, the scalars and the completions of rf_fft
# with the flag of the comparison, while the coefficients read from the store and returned by
# rf_ntt are free in each copy. Every request, its handshake and its fields other than the
# coefficient values, busy, wipe_done and done_valid stay equal, the results differ at most
# between pass and invertibility failure, and a flush leaves the unit idle with no request in
# the next cycle.
# cover: smtbmc bitwuzla to 40 cycles, a pass in one copy beside an invertibility failure in the
# other, a Gram-Schmidt failure, a wipe and a flush while an NTT command is offered.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 3000

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/kgen_check.f formal/kgen_check/rf_formal_kgen_check.sv --top rf_formal_kgen_check
hierarchy -top rf_formal_kgen_check
proc
prep -top rf_formal_kgen_check
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/kgen_check.f rtl/kgen_check.f
rtl/common rtl/common
rtl/kgen rtl/kgen
formal/kgen_check/rf_formal_kgen_check.sv formal/kgen_check/rf_formal_kgen_check.sv
