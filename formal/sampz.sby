[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 100
cover: mode cover
cover: depth 100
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
