# Team tool steps

GATESYN ?= gatesyn

ELAB_DIR := $(BUILD_DIR)/elab

.PHONY: elab

# Refuse latches, combinational loops and undriven or multiply driven nets
elab:
	@echo "elab: design rule check of $(TOP)"
	@mkdir -p $(ELAB_DIR)
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches \
	  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
	  $(foreach cell,$(MACRO_CELLS),--blackbox $(cell)) \
	  --lists $(ELAB_DIR)/ -f $(RTL_LIST)

# Slow-corner synthesis of the whole design
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SLOW_LIBS := $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
MACRO_LIBS := $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(cell).lib)
SYNTH_DIR := $(BUILD_DIR)/synth

.PHONY: synth

synth:
	@echo "synth: $(TOP) at the slow corner into $(SYNTH_DIR)"
	@mkdir -p $(SYNTH_DIR)
	$(GATESYN) tools/synth.tcl $(TOP) $(RTL_LIST) syn/dbp.sdc $(SYNTH_DIR) $(SLOW_LIBS) $(MACRO_LIBS)
