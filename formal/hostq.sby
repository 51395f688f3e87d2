# prove: smtbmc bitwuzla, bounded at 28 cycles. k-induction did not close
# (doc/test_plan.rst). 28 cycles hold the fetch, dispatch, completion and completion
# write of one descriptor on each of two queues and a second one of a queue, but not
# a ring index past 63 or a full completion FIFO, so the depth is not enough to reach
# every state of the property.
# queues, wrap: smtbmc yices to 40 cycles, the first with all four queues open and with a
# KEYGEN held behind a ZEROIZE, dispatched and written

[tasks]
prove
queues cover
wrap cover

[options]
prove: mode bmc
prove: depth 28
cover: mode cover
cover: depth 40
prove: timeout 900
cover: timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -f rtl/hostq.f formal/hostq/rf_formal_hostq.sv --top rf_formal_hostq
queues: read_slang -D SYNTHESIS -D RF_FORMAL_ALL_QUEUES -f rtl/hostq.f formal/hostq/rf_formal_hostq.sv --top rf_formal_hostq
wrap: read_slang -D SYNTHESIS -D RF_FORMAL_WRAP -f rtl/hostq.f formal/hostq/rf_formal_hostq.sv --top rf_formal_hostq
hierarchy -top rf_formal_hostq
proc
# cycle stamps feed the entry count field only
cutpoint w:u_hostq.now w:u_hostq.head_origin w:u_hostq.job_origin w:u_hostq.u_cpl.cycles
prep -top rf_formal_hostq
memory_map
opt -fast

[files]
rtl/common.f rtl/common.f
rtl/hostq.f rtl/hostq.f
rtl/common rtl/common
rtl/hostq rtl/hostq
formal/hostq/rf_formal_hostq.sv formal/hostq/rf_formal_hostq.sv
