LINT_BUILDS += rtl/common.f:rf_fifo rtl/common.f:rf_skid rtl/common.f:rf_rr_arb rtl/common.f:rf_ram_sp rtl/common.f:rf_ram_1r1w rtl/common.f:rf_reset_sync
ELAB_TOPS += rtl/common.f:rf_fifo
