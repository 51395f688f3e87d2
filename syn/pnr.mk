PNR_WORK = $(BUILD)/pnr/$(BLOCK)
PNR_CORES ?= 2
PNR_FLOW = env TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) BLOCK=$(BLOCK)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(BLOCK)/base
PNR_BLOCKS = rf_fp_mul rf_ntt rf_keyx rf_ntru rf_ntru_core rf_ntru_gcd rf_ntru_babai rf_ntru_ctrl

# units whose port delays make pnr-boundary reads from the whole-engine netlist
BOUNDARY_BLOCKS = rf_fp_mul rf_ntt rf_keyx

.PHONY: pnr-check pnr-report

pnr-check:
	@test -d "$${FLOW_HOME:-}" || { echo "pnr: FLOW_HOME does not name the flow directory"; exit 1; }
	@test -n "$(filter $(BLOCK),$(PNR_BLOCKS))" || { echo "pnr: BLOCK must be one of $(PNR_BLOCKS)"; exit 1; }

# synthesis through detailed routing of one unit, then its report
pnr: pnr-check
	mkdir -p $(PNR_WORK)
	$(PNR_FLOW) route >$(PNR_WORK)/flow.log 2>&1 || { tail -20 $(PNR_WORK)/flow.log; exit 1; }
	$(MAKE) --no-print-directory pnr-report BLOCK=$(BLOCK)

# parasitics from the routed wires, both corners, and the netlist for make gls;
# PNR_RETIME_SDC times the layout against another constraint file, and
# PNR_STAGE=grt or cts reports a unit that has not been routed from an earlier stage
PNR_RETIME_SDC ?=
PNR_STAGE ?= route
PNR_STAGE_ODB = $(if $(filter cts,$(PNR_STAGE)),4_cts.odb,$(if $(filter grt,$(PNR_STAGE)),5_1_grt.odb,5_route.odb))
pnr-report: pnr-check
	@test -s $(PNR_RESULTS)/$(PNR_STAGE_ODB) || { echo "pnr: no $(PNR_STAGE_ODB) in $(PNR_RESULTS)"; exit 1; }
	rm -f $(PNR_WORK)/pnr.txt $(PNR_WORK)/$(BLOCK).v
	PNR_REPORT=$(PNR_WORK)/pnr.txt PNR_NETLIST=$(PNR_WORK)/$(BLOCK).v PNR_RETIME_SDC=$(PNR_RETIME_SDC) PNR_STAGE=$(PNR_STAGE) $(PNR_FLOW) run \
	  RUN_SCRIPT=$(ROOT)/scripts/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report >$(PNR_WORK)/pnr_report.log 2>&1 || \
	  { tail -20 $(PNR_WORK)/pnr_report.log; exit 1; }
	$(PYTHON) $(ROOT)/scripts/pnr_report.py $(PNR_WORK)/pnr.txt $(PNR_WORK)/reports/asap7/$(BLOCK)/base/5_route_drc.rpt | tee $(PNR_WORK)/summary.txt

# port delays of the laid-out units from the whole-engine synthesis, printed as constraint.sdc lines
BOUNDARY_NETLIST ?= $(SYNTH_RESULTS)/1_2_yosys.v
BOUNDARY_TOP ?= rf_falcon_build
BOUNDARY_SDC ?= $(ROOT)/syn/constraint.sdc
BOUNDARY_WORK = $(BUILD)/boundary

.PHONY: pnr-boundary

pnr-boundary:
	@test -d "$${FLOW_HOME:-}" || { echo "pnr-boundary: FLOW_HOME does not name the flow directory"; exit 1; }
	@test -s $(BOUNDARY_NETLIST) || { echo "pnr-boundary: no netlist $(BOUNDARY_NETLIST)"; exit 1; }
	mkdir -p $(BOUNDARY_WORK)
	rm -f $(foreach b,$(BOUNDARY_BLOCKS),$(BOUNDARY_WORK)/$(b).txt)
	BOUNDARY_NETLIST=$(BOUNDARY_NETLIST) BOUNDARY_TOP=$(BOUNDARY_TOP) BOUNDARY_SDC=$(BOUNDARY_SDC) \
	  BOUNDARY_BLOCKS="$(BOUNDARY_BLOCKS)" BOUNDARY_DIR=$(BOUNDARY_WORK) \
	  $(PNR_FLOW) BLOCK= WORK_HOME=$(BOUNDARY_WORK) run RUN_SCRIPT=$(ROOT)/scripts/boundary_delays.tcl \
	  RUN_LOG_NAME_STEM=boundary >$(BOUNDARY_WORK)/boundary.log 2>&1 || { tail -20 $(BOUNDARY_WORK)/boundary.log; exit 1; }
	@set -e; for b in $(BOUNDARY_BLOCKS); do \
	  echo "# $$b"; $(PYTHON) $(ROOT)/scripts/boundary_delays.py $(BOUNDARY_WORK)/$$b.txt; \
	done | tee $(BOUNDARY_WORK)/delays.sdc
