-f rtl/fctx.f
rtl/const/rf_const.sv
rtl/keccak/rf_keccak_round.sv
rtl/keccak/rf_keccak_reduce.sv
rtl/keccak/rf_keccak_sponge.sv
rtl/keccak/rf_keccak.sv
rtl/dma/rf_dma_split.sv
rtl/dma/rf_dma_timer.sv
rtl/dma/rf_dma_rd_buffer.sv
rtl/dma/rf_dma.sv
rtl/keyx/rf_key_regions.sv
rtl/ntt/rf_ntt_pkg.sv
rtl/ntt/rf_ntt_modmul.sv
rtl/ntt/rf_ntt_lane.sv
rtl/ntt/rf_ntt_mem.sv
rtl/ntt/rf_ntt_port.sv
rtl/ntt/rf_ntt_core.sv
rtl/ntt/rf_ntt.sv
dv/common_tb/rf_tb_axi_mem.sv
dv/unit/fctx/tb_rf_fctx.sv
