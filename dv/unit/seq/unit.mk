# rf_falcon_builds.sv holds one wrapper per corner build, because the struct
# parameter cannot be set from the command line
LINT_BUILDS += rtl/seq.f:rf_seq rtl/seq.f:rf_key_regions rtl/rf_falcon.f:rf_falcon
LINT_BUILDS += $(foreach b,lanes1 lanes4 pipes1 slots1 slots4 logn9,rtl/rf_falcon.f:rf_falcon_$(b))
TEST_TARGETS += seq_unit top_smoke
ELAB_TOPS += rtl/seq.f:rf_seq rtl/rf_falcon.f:rf_falcon

.PHONY: seq_unit top_smoke

seq_unit:
	$(call rf_verilate,seq_unit,-f $(ROOT)/rtl/seq.f $(ROOT)/dv/unit/seq/tb_rf_seq.sv,tb_rf_seq,,)

top_smoke:
	mkdir -p $(BUILD)/top_smoke
	$(PYTHON) $(ROOT)/dv/unit/seq/gen_smoke.py --out $(BUILD)/top_smoke/smoke.txt
	$(call rf_verilate,top_smoke,-f $(ROOT)/rtl/rf_falcon.f $(ROOT)/dv/common_tb/rf_tb_axi_mem.sv $(ROOT)/dv/common_tb/rf_tb_axil_master.sv $(ROOT)/dv/unit/seq/tb_rf_falcon_smoke.sv,tb_rf_falcon_smoke,-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1",+script=$(BUILD)/top_smoke/smoke.txt)
