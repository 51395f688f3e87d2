SYNTH_BUILD ?= 2-2-2-10
export SYNTH_BUILD
SYNTH_WORK := $(BUILD)/synth$(if $(filter-out 2-2-2-10,$(SYNTH_BUILD)),-$(SYNTH_BUILD))$(if $(BLOCK),-$(BLOCK))
SYNTH_CORES ?= 2
SYNTH_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES)
SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7/$(or $(BLOCK),rf_falcon)/base

.PHONY: synth synth-report

# yosys at full size, then the slow-corner timing and area report of its netlist
synth:
	@test -d "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME does not name the flow directory"; exit 1; }
	mkdir -p $(SYNTH_WORK)
	$(SYNTH_FLOW) $(SYNTH_RESULTS)/1_2_yosys.v 2>&1 | tee $(SYNTH_WORK)/synth.log
	$(MAKE) --no-print-directory synth-report

synth-report:
	@test -d "$${FLOW_HOME:-}" || { echo "synth: FLOW_HOME does not name the flow directory"; exit 1; }
	@test -s $(SYNTH_RESULTS)/1_2_yosys.v || { echo "synth: no netlist in $(SYNTH_RESULTS)"; exit 1; }
	rm -f $(SYNTH_WORK)/timing.txt
	SYNTH_REPORT=$(SYNTH_WORK)/timing.txt $(SYNTH_FLOW) run RUN_SCRIPT=$(ROOT)/scripts/synth_report.tcl \
	  RUN_LOG_NAME_STEM=synth_report >$(SYNTH_WORK)/synth_report.log 2>&1 || \
	  { tail -20 $(SYNTH_WORK)/synth_report.log; exit 1; }
	$(PYTHON) $(ROOT)/scripts/synth_report.py $(SYNTH_WORK)/timing.txt | tee $(SYNTH_WORK)/summary.txt
