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

# Top-level tests with every bound checker, in Poppy
POPPY ?= poppy
COCOTB_CONFIG ?= cocotb-config

FORMAL_SIM_DIR := $(abspath $(BUILD_DIR)/formal/sim)
FORMAL_SIM_PATH := $(abspath dv/tests/top):$(abspath dv):$(abspath dv/tests)

# Module, test, program, cycles and seed of each run
FORMAL_SIM_CASES ?= top_cases,queue_full,recursion,12000,307 \
  top_regs,register_decode,tight_loop,0,703 \
  top_reset,reset_first_access,random:36,12000,801 \
  top_prefetch,random_traffic,random:51,12000,1101

.PHONY: formal-sim

# Poppy exits 0 under cocotb even when a test fails, so the results file and
# the assertion failures in its log decide. The scopes of the failed
# assertions go to failed_checks.txt in each run folder.
formal-sim:
	@echo "formal-sim: top-level tests with the bound checkers in Poppy"
	@mkdir -p $(FORMAL_SIM_DIR)
	@status=0; for case in $(FORMAL_SIM_CASES); do \
	  set -- $$(echo $$case | tr ',' ' '); \
	  run=$(FORMAL_SIM_DIR)/$$2-$$(echo $$3 | tr -d ':')-$$5; \
	  rm -rf $$run; mkdir -p $$run; \
	  echo "formal-sim: $$1.$$2 on $$3 for $$4 cycles, seed $$5"; \
	  COCOTB_TEST_MODULES=$$1 COCOTB_TOPLEVEL=dbp_tb TOPLEVEL_LANG=verilog \
	  COCOTB_TEST_FILTER="\.$$2\$$" COCOTB_RANDOM_SEED=$$5 COCOTB_RESULTS_FILE=$$run/results.xml \
	  TOP_PROGRAM=$$3 TOP_CYCLES=$$4 TOP_SEED=$$5 PYTHONPATH=$(FORMAL_SIM_PATH) \
	  PYGPI_PYTHON_BIN=$$($(COCOTB_CONFIG) --python-bin) \
	  GPI_USERS="$$($(COCOTB_CONFIG) --libpython);$$($(COCOTB_CONFIG) --pygpi-entry-point)" \
	  $(POPPY) sim -f dv/sim.f dv/tb/dbp_tb.sv --top dbp_tb --timescale 1ns/1ps --seed $$5 --threads 2 \
	    -vpi $$($(COCOTB_CONFIG) --lib-name-path vpi icarus) > $$run/sim.log 2>&1; \
	  grep -o 'Scope: [^ ]*' $$run/sim.log | sed 's/^Scope: //' | sort -u > $$run/failed_checks.txt; \
	  $(PYTHON) dv/formal/sim_check.py $$run || status=1; \
	done; exit $$status

include tools/eqcheck.mk
