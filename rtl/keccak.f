-f rtl/common.f
rtl/keccak/rf_keccak_round.sv
rtl/keccak/rf_keccak_reduce.sv
rtl/keccak/rf_keccak_sponge.sv
rtl/keccak/rf_keccak.sv
