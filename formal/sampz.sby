# prove: smtbmc bitwuzla, k-induction at depth 4, unbounded. The induction rests on the
# pipeline invariants of the harness, which tie every stage to the start history.
# cover: smtbmc bitwuzla to 84 cycles, a trial accepted, one rejected, five in flight
# full: smtbmc bitwuzla to 150 cycles, with a trial started wherever the grid allows.
# The sixth trial of a full lane returns at cycle 145 at the earliest (cover reached there).

[tasks]
prove
cover
full

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 84
full: mode cover
full: depth 150
# the cover traces are long, so only the witness files are written
cover: vcd off
full: vcd off
timeout 900

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -f rtl/sampz.f formal/sampz/rf_formal_sampz.sv --top rf_formal_sampz
cover: read_slang -D SYNTHESIS -f rtl/sampz.f formal/sampz/rf_formal_sampz.sv --top rf_formal_sampz
full: read_slang -D SYNTHESIS -D RF_FORMAL_FULL_LANE -f rtl/sampz.f formal/sampz/rf_formal_sampz.sv --top rf_formal_sampz
hierarchy -top rf_formal_sampz
proc
# the lane datapath is cut, the valid, tag and pass pipelines stay
cutpoint w:u_lane.add_y w:u_lane.mul_y w:u_lane.u_horner.b_high w:u_lane.u_horner.loop_y
prep -top rf_formal_sampz
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/sampz.f rtl/sampz.f
rtl/common rtl/common
rtl/fpu rtl/fpu
rtl/sampz rtl/sampz
formal/sampz/rf_formal_sampz.sv formal/sampz/rf_formal_sampz.sv
