GLS_WORK = $(BUILD)/gls/$(BLOCK)
GLS_NETLIST ?= $(PNR_WORK)/$(BLOCK).v
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_MACROS = $(wildcard $(ROOT)/dv/unit/ram/models/*.sv)
GLS_CYCLES ?= 10000
GLS_RECORDER = $(ROOT)/dv/gls/rf_gls_recorder.sv $(GLS_WORK)/gls_bind.sv

# the unit test that drives each laid-out unit, and the instance that is recorded
GLS_TARGET_rf_fp_mul = tb_rf_fpu.dut.g_pipe[0].u_pipe.g_mul[0].u_mul
GLS_TARGET_rf_ntt = tb_rf_ntt.dut
GLS_TARGET_rf_keyx = tb_rf_fctx.dut.u_keyx
GLS_TARGET_rf_ntru_gcd = tb_rf_ntru_gcd.dut
GLS_TARGET_rf_ntru_babai = tb_rf_ntru_babai.dut
GLS_TARGET_rf_ntru_ctrl = tb_rf_ntru_ctrl.dut

# the multiplier has no reset, so its outputs are compared once its five stages hold recorded inputs
GLS_SKIP_rf_fp_mul = 5

.PHONY: gls gls-record gls-replay

gls: gls-record gls-replay

gls-record: pnr-check
	@test -s $(GLS_NETLIST) || { echo "gls: no routed netlist $(GLS_NETLIST), run make pnr BLOCK=$(BLOCK)"; exit 1; }
	rm -rf $(GLS_WORK) && mkdir -p $(GLS_WORK)/rtl
	$(PYTHON) $(ROOT)/dv/gls/gls_ports.py --netlist $(GLS_NETLIST) --top $(BLOCK) \
	  --bind $(GLS_WORK)/gls_bind.sv --replay $(GLS_WORK)/gls_ports.svh
	$(MAKE) --no-print-directory gls-record-$(BLOCK)
	@test $$(wc -l <$(GLS_WORK)/record.txt) -gt 1 || { echo "gls: nothing recorded"; exit 1; }

gls-record-rf_fp_mul:
	$(PYTHON) $(ROOT)/dv/unit/fpu/gen_vectors.py --out $(GLS_WORK)/rtl --seed $(FPU_SEED)
	$(call rf_verilate,gls/$(BLOCK)/rtl,-f $(ROOT)/rtl/fpu.f $(ROOT)/dv/unit/fpu/tb_rf_fpu.sv $(GLS_RECORDER),tb_rf_fpu,-GFP_PIPES=2,+gls_target='$(GLS_TARGET_rf_fp_mul)' +gls_record=$(GLS_WORK)/record.txt)

gls-record-rf_ntt:
	$(PYTHON) $(ROOT)/dv/unit/ntt/gen_cases.py --out $(GLS_WORK)/rtl/cases --seed 1
	$(call rf_verilate,gls/$(BLOCK)/rtl,-f $(ROOT)/rtl/ntt.f $(ROOT)/dv/unit/ntt/tb_rf_ntt.sv $(GLS_RECORDER),tb_rf_ntt,,+cases=cases +gls_target='$(GLS_TARGET_rf_ntt)' +gls_record=$(GLS_WORK)/record.txt)

gls-record-rf_keyx:
	$(PYTHON) $(ROOT)/dv/unit/fctx/gen_cases.py --out $(GLS_WORK)/rtl/vectors --seed 7
	$(call rf_verilate,gls/$(BLOCK)/rtl,-f $(ROOT)/dv/unit/fctx/tb.f $(GLS_RECORDER),tb_rf_fctx,,+vectors=$(GLS_WORK)/rtl/vectors +gls_target='$(GLS_TARGET_rf_keyx)' +gls_record=$(GLS_WORK)/record.txt)

gls-record-rf_ntru_gcd:
	$(PYTHON) $(ROOT)/dv/unit/ntru_gcd/gcd_cases.py $(GLS_WORK)/rtl/cases.txt --logn 2 3 4 5 6 7 8 --count 40
	$(call rf_verilate,gls/$(BLOCK)/rtl,-f $(ROOT)/rtl/ntru_gcd.f $(ROOT)/dv/unit/ntru_gcd/tb_rf_ntru_gcd.sv $(GLS_RECORDER),tb_rf_ntru_gcd,,+cases=$(GLS_WORK)/rtl/cases.txt +gls_target='$(GLS_TARGET_rf_ntru_gcd)' +gls_record=$(GLS_WORK)/record.txt)

gls-record-rf_ntru_babai:
	$(PYTHON) $(ROOT)/dv/unit/ntru_babai/gen_cases.py --out $(GLS_WORK)/rtl/cases --seed 1
	$(call rf_verilate,gls/$(BLOCK)/rtl,-f $(ROOT)/rtl/ntru.f $(ROOT)/dv/unit/ntru_babai/tb_rf_ntru_babai.sv $(GLS_RECORDER),tb_rf_ntru_babai,,+cases=cases +stall=25 +gls_target='$(GLS_TARGET_rf_ntru_babai)' +gls_record=$(GLS_WORK)/record.txt)

gls-record-rf_ntru_ctrl:
	$(PYTHON) $(ROOT)/dv/unit/ntru_ctrl/ctrl_check.py gen --out $(GLS_WORK)/rtl/cases.txt --logn 2 3 4 5 6 7 --count 2 --flush
	$(call rf_verilate,gls/$(BLOCK)/rtl,-f $(ROOT)/rtl/ntru.f $(ROOT)/dv/unit/ntru_ctrl/tb_rf_ntru_ctrl.sv $(GLS_RECORDER),tb_rf_ntru_ctrl,,+cases=$(GLS_WORK)/rtl/cases.txt +log=$(GLS_WORK)/rtl/run.trace +gls_target='$(GLS_TARGET_rf_ntru_ctrl)' +gls_record=$(GLS_WORK)/record.txt)

# the routed netlist from unknown state in Icarus, whose UDP cell models Verilator cannot run
gls-replay: pnr-check
	@test -s $(GLS_WORK)/record.txt || { echo "gls: no recording in $(GLS_WORK), run make gls-record BLOCK=$(BLOCK)"; exit 1; }
	iverilog -g2012 -o $(GLS_WORK)/replay.vvp -s tb_rf_gls -I $(GLS_WORK) $(ROOT)/dv/gls/tb_rf_gls.sv \
	  $(GLS_NETLIST) $(GLS_CELLS) $(GLS_MACROS) >$(GLS_WORK)/replay_build.log 2>&1 || \
	  { tail -20 $(GLS_WORK)/replay_build.log; exit 1; }
	cd $(GLS_WORK) && stdbuf -oL vvp -n replay.vvp +record=record.txt +skip=$(or $(GLS_SKIP_$(BLOCK)),0) +cycles=$(GLS_CYCLES) | tee replay.log
	grep -q "^TEST PASSED" $(GLS_WORK)/replay.log
