# prove: abc pdr, unbounded, rf_ntru_ntt and rf_ntru_mont. The memory data, operands,
# addresses and primes of the two copies are free, and only the kind, logn 2 and timing of
# their commands are shared.
# bmc: smtbmc bitwuzla to 80 cycles, past the longest NTT operation (inverse, 60 cycles).
# cover: smtbmc bitwuzla to 80 cycles, each of the six NTT operations completed.
# bmc_conv: smtbmc bitwuzla to 130 cycles, bounded, for rf_ntru_conv, whose two copies also share
# the word count (1 to 3, or 0 to 3 for the twiddle build and a CRT step) and have free lane
# results and bounds. 130 cycles are past the longest conversion (twiddle build, 122 cycles), so
# every conversion started from reset ends inside the bound. abc pdr does not finish this harness
# reliably within 900 s, so it has no prove task.
# cover_conv: smtbmc bitwuzla to 130 cycles, each of the four conversions completed.
# prove_approx: abc pdr, unbounded, rf_ntru_approx. The two copies share the word count (any
# count of at least 1) and a free stream ready, and read free memory data. They stay in
# lockstep under any stall, give n beats with last on the n-th, and take op_cycles when ready
# stayed high.
# cover_approx: smtbmc bitwuzla to 40 cycles, an approximation of one word and one of more than
# ten words completed without a stall, and one completed after a stall.
# prove1, cover1, prove_approx1: the prove and cover of the NTT operations and the prove of the
# approximation at logn 1 (degree 2). The inverse of degree 1 is run in simulation only.
# bmc_small, cover_small: the same for rf_ntru_conv at one coefficient with up to 12 words, where
# the residue chains split into 2 and 4 segments and the word loops run four words a round. The
# longest command there is a CRT step of 12 words, 123 cycles. The twiddle build needs logn 2
# and is left out.

[tasks]
prove ntt
bmc ntt
cover ntt
bmc_conv conv
cover_conv conv
prove_approx approx
cover_approx approx
prove1 ntt1
cover1 ntt1
prove_approx1 approx1
bmc_small small
cover_small small

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 80
bmc_conv: mode bmc
bmc_conv: depth 130
cover: mode cover
cover: depth 80
cover_conv: mode cover
cover_conv: depth 130
prove_approx: mode prove
prove1: mode prove
cover1: mode cover
cover1: depth 80
prove_approx1: mode prove
cover_approx: mode cover
cover_approx: depth 40
bmc_small: mode bmc
bmc_small: depth 130
cover_small: mode cover
cover_small: depth 130
timeout 3000

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
bmc_conv: smtbmc bitwuzla
cover: smtbmc bitwuzla
cover_conv: smtbmc bitwuzla
prove_approx: abc pdr
prove1: abc pdr
cover1: smtbmc bitwuzla
prove_approx1: abc pdr
cover_approx: smtbmc bitwuzla

bmc_small: smtbmc bitwuzla
cover_small: smtbmc bitwuzla

[script]
ntt: read_slang -D SYNTHESIS -f rtl/ntru_core.f formal/ntru/rf_formal_ntru.sv --top rf_formal_ntru
conv: read_slang -D SYNTHESIS -G CONV=1 -f rtl/ntru_core.f formal/ntru/rf_formal_ntru.sv --top rf_formal_ntru
approx: read_slang -D SYNTHESIS -G APPROX=1 -f rtl/ntru_core.f formal/ntru/rf_formal_ntru.sv --top rf_formal_ntru
ntt1: read_slang -D SYNTHESIS -G LOGN=1 -f rtl/ntru_core.f formal/ntru/rf_formal_ntru.sv --top rf_formal_ntru
approx1: read_slang -D SYNTHESIS -G APPROX=1 -G LOGN=1 -f rtl/ntru_core.f formal/ntru/rf_formal_ntru.sv --top rf_formal_ntru
small: read_slang -D SYNTHESIS -G CONV=1 -G LOGN=0 -G WORDS_LIMIT=12 -f rtl/ntru_core.f formal/ntru/rf_formal_ntru.sv --top rf_formal_ntru
hierarchy -top rf_formal_ntru
proc
prep -top rf_formal_ntru
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/ntru_core.f rtl/ntru_core.f
rtl/common rtl/common
rtl/ntru rtl/ntru
formal/ntru/rf_formal_ntru.sv formal/ntru/rf_formal_ntru.sv
