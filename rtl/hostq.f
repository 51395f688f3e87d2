-f rtl/common.f
rtl/hostq/rf_hostq_arb.sv
rtl/hostq/rf_hostq_cpl.sv
rtl/hostq/rf_hostq_lite.sv
rtl/hostq/rf_hostq_regs.sv
rtl/hostq/rf_hostq.sv
