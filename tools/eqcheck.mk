# Equivalence of the netlists to the RTL

EQCHECK ?= eqcheck

EQ_DIR      := $(abspath $(BUILD_DIR)/equiv)
EQ_NETLIST  ?= $(BUILD_DIR)/pnr/results/asap7/dbp/base/6_final.v
EQ_STAGES   ?= $(SYNTH_DIR)/stages
EQ_CLOCKS   ?= clk_i
EQ_WALL_S   ?= 3600
EQ_THREADS  ?= 4

EQ_RUN = TOP=$(TOP) RTL_LIST=$(RTL_LIST) CLOCKS="$(EQ_CLOCKS)" MACRO_CELLS="$(MACRO_CELLS)" \
  WALL_S=$(EQ_WALL_S) THREADS=$(EQ_THREADS) GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) \
  tools/eqcheck.sh

.PHONY: equiv equiv-synth

# Prove the routed netlist, or any other named by EQ_NETLIST
equiv:
	@echo "equiv: $(EQ_NETLIST) against $(RTL_LIST)"
	$(EQ_RUN) $(EQ_DIR)/routed $(EQ_NETLIST) $(EQ_STAGES) $(SLOW_LIBS) $(MACRO_LIBS)

# Synthesize afresh and prove that netlist
equiv-synth: synth
	@echo "equiv-synth: $(SYNTH_DIR)/$(TOP).v against $(RTL_LIST)"
	$(EQ_RUN) $(EQ_DIR)/synth $(SYNTH_DIR)/$(TOP).v $(SYNTH_DIR)/stages $(SLOW_LIBS) $(MACRO_LIBS)
