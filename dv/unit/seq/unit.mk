# rf_falcon_build sets the configuration struct from integer parameters, which the command line can reach
LINT_BUILDS += rtl/seq.f:rf_seq rtl/seq.f:rf_key_regions rtl/rf_falcon.f:rf_falcon
LINT_BUILDS += rtl/rf_falcon.f:rf_falcon_build:LANES=1 rtl/rf_falcon.f:rf_falcon_build:LANES=4
LINT_BUILDS += rtl/rf_falcon.f:rf_falcon_build:PIPES=1 rtl/rf_falcon.f:rf_falcon_build:SLOTS=1
LINT_BUILDS += rtl/rf_falcon.f:rf_falcon_build:SLOTS=4 rtl/rf_falcon.f:rf_falcon_build:MAX_LOGN=9
TEST_TARGETS += seq_unit top_smoke
ELAB_TOPS += rtl/seq.f:rf_seq rtl/rf_falcon.f:rf_falcon

.PHONY: seq_unit top_smoke

seq_unit:
	$(call rf_verilate,seq_unit,-f $(ROOT)/rtl/seq.f $(ROOT)/dv/unit/seq/tb_rf_seq.sv,tb_rf_seq,,)

top_smoke:
	mkdir -p $(BUILD)/top_smoke
	$(PYTHON) $(ROOT)/dv/unit/seq/gen_smoke.py --out $(BUILD)/top_smoke/smoke.txt
	$(call rf_verilate,top_smoke,-f $(ROOT)/rtl/rf_falcon.f $(ROOT)/dv/common_tb/rf_tb_axi_mem.sv $(ROOT)/dv/common_tb/rf_tb_axil_master.sv $(ROOT)/dv/unit/seq/tb_rf_falcon_smoke.sv,tb_rf_falcon_smoke,-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1",+script=$(BUILD)/top_smoke/smoke.txt)
