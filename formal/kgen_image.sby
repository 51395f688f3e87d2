# prove: abc pdr, unbounded. Two copies of rf_kgen_image at MAX_LOGN 2 share the timing of every
# handshake, flush and wipe, the logn of every image and the last flag of the solver stream,
# while the coefficients read from the store and from the solver are free in each copy. Every
# request, handshake, beat valid and beat field other than the data, busy and wipe_done stay
# equal, and a flush leaves the unit idle with no request or beat in the next cycle.
# cover: smtbmc bitwuzla to 40 cycles, the last beat of an image whose data differ between the
# copies, a wipe and a flush while the solver stream is taken.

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
read_slang -D SYNTHESIS -f rtl/kgen_image.f formal/kgen_image/rf_formal_kgen_image.sv --top rf_formal_kgen_image
hierarchy -top rf_formal_kgen_image
proc
prep -top rf_formal_kgen_image
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/kgen_image.f rtl/kgen_image.f
rtl/common rtl/common
rtl/kgen rtl/kgen
formal/kgen_image/rf_formal_kgen_image.sv formal/kgen_image/rf_formal_kgen_image.sv
