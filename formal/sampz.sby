# prove: smtbmc bitwuzla, bounded at 100 cycles. k-induction did not close (doc/test_plan.rst).
# A check at cycle 100 covers the trials started in the first 22 cycles, so a trial is
# checked beside the later trials of a full lane but beside at most one earlier trial.
# The last of six trials started one interval apart returns at cycle 144, so 100 is not
# enough to reach every state of the property.
# cover: smtbmc bitwuzla to 84 cycles, a trial accepted, one rejected, five in flight

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 100
cover: mode cover
cover: depth 84
# the cover traces are long, so only the witness files are written
cover: vcd off
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/sampz.f formal/sampz/rf_formal_sampz.sv --top rf_formal_sampz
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
