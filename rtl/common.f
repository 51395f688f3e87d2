rtl/common/rf_pkg.sv
rtl/common/rf_fifo.sv
rtl/common/rf_skid.sv
rtl/common/rf_rr_arb.sv
rtl/common/rf_reset_sync.sv
rtl/common/rf_ram_sp.sv
rtl/common/rf_ram_1r1w.sv
