+incdir+dv/unit/common
-f rtl/fctx.f
-f rtl/const.f
-f rtl/keccak.f
-f rtl/dma.f
-f rtl/ntt.f
rtl/keyx/rf_key_regions.sv
dv/common_tb/rf_tb_axi_mem.sv
dv/unit/fctx/tb_rf_fctx.sv
