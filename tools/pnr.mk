# Layout of the synthesized netlist in OpenROAD-flow-scripts

LAYPNR ?= /usr/local/bin/laypnr
PNR_DIR := $(abspath $(BUILD_DIR)/pnr)
PNR_CORES ?= $(shell nproc)
PNR_FLOW := $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_DIR) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR))/$(TOP).v \
  POST_FLOORPLAN_TCL=$(abspath tools/pnr_ports.tcl)

.PHONY: pnr pnr-flow pnr-check

# Synthesize, lay out to GDS, then judge the reports
pnr: synth
	$(MAKE) pnr-flow
	$(MAKE) pnr-check

pnr-flow:
	@echo "pnr: layout of $(SYNTH_DIR)/$(TOP).v into $(PNR_DIR)"
	@mkdir -p $(PNR_DIR)
	$(PNR_FLOW) finish

pnr-check:
	@echo "pnr: reading the reports of $(PNR_DIR)"
	$(PYTHON) syn/pnr_check.py $(PNR_DIR)
