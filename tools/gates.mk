# Gate-level simulation of the synthesized netlist in Poppy

POPPY ?= poppy
COCOTB_CONFIG ?= cocotb-config

GATE_NETLIST := $(SYNTH_DIR)/$(TOP).v
GATE_CELLS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_RTL := $(shell sed -e 's://.*::' -e '/^ *$$/d' $(RTL_LIST))

# Cell models run without their specify blocks, so every cell is zero delay
GATE_SIM := $(POPPY) sim -nospecify --timescale 1ns/1ps --threads 2

GATE_TEST_DIR := $(abspath $(BUILD_DIR)/gate-test)
GATE_RESET_DIR := $(abspath $(BUILD_DIR)/gate-reset)
GATE_TEST_PATH := $(abspath dv/tests/top):$(abspath dv):$(abspath dv/tests)

# Module, test, program, cycles and seed of the netlist run, and the
# counters that its stream must reach
GATE_TEST_CASE ?= top_prefetch,mixed_traffic,random:72,3000,1124
GATE_TEST_COUNTED ?= PF_PROBES,PF_PRESENT,PF_ISSUED,DEMAND_MISSES,DEMAND_LATE,STALE_DROPS

.PHONY: gate-test gate-reset

# Synthesize again when the design, its constraints or the script change
$(GATE_NETLIST): $(GATE_RTL) syn/dbp.sdc tools/synth.tcl
	$(MAKE) synth

# The RTL runs in the same simulation, so the netlist's module is renamed
$(GATE_TEST_DIR)/dbp_top_netlist.v: $(GATE_NETLIST)
	@mkdir -p $(GATE_TEST_DIR)
	sed 's/^module $(TOP)(/module dbp_top_netlist(/' $< > $@

# Poppy exits 0 under cocotb even when a test fails, so the results file and
# the comparison errors in the log decide
gate-test: $(GATE_TEST_DIR)/dbp_top_netlist.v
	@set -- $$(echo $(GATE_TEST_CASE) | tr ',' ' '); \
	  run=$(GATE_TEST_DIR)/$$2-$$(echo $$3 | tr -d ':')-$$5; \
	  rm -rf $$run; mkdir -p $$run; \
	  echo "gate-test: $$1.$$2 on $$3 for $$4 cycles, seed $$5, netlist $(GATE_NETLIST)"; \
	  start=$$(date +%s); \
	  COCOTB_TEST_MODULES=$$1 COCOTB_TOPLEVEL=dbp_tb TOPLEVEL_LANG=verilog \
	  COCOTB_TEST_FILTER="\.$$2\$$" COCOTB_RANDOM_SEED=$$5 COCOTB_RESULTS_FILE=$$run/results.xml \
	  TOP_PROGRAM=$$3 TOP_CYCLES=$$4 TOP_SEED=$$5 TOP_COUNTED=$(GATE_TEST_COUNTED) PYTHONPATH=$(GATE_TEST_PATH) \
	  PYGPI_PYTHON_BIN=$$($(COCOTB_CONFIG) --python-bin) \
	  GPI_USERS="$$($(COCOTB_CONFIG) --libpython);$$($(COCOTB_CONFIG) --pygpi-entry-point)" \
	  $(GATE_SIM) -D DBP_NETLIST -f dv/gates/netlist.f $(GATE_CELLS) $(GATE_TEST_DIR)/dbp_top_netlist.v \
	    --top dbp_tb --seed $$5 -vpi $$($(COCOTB_CONFIG) --lib-name-path vpi icarus) 2>&1 | tee $$run/sim.log; \
	  echo "gate-test: simulation took $$(( $$(date +%s) - start )) s, log in $$run/sim.log"; \
	  grep -o 'Scope: [^ ]*' $$run/sim.log | sed 's/^Scope: //' | sort -u > $$run/failed_checks.txt; \
	  $(PYTHON) dv/formal/sim_check.py $$run

# Reset from unknown values, the sweep and a start, with every input known
gate-reset: $(GATE_NETLIST)
	@echo "gate-reset: $(GATE_NETLIST) from unknown values"
	@mkdir -p $(GATE_RESET_DIR)
	$(GATE_SIM) rtl/dbp_pkg.sv $(MACRO_MODELS) $(GATE_CELLS) $(GATE_NETLIST) dv/gates/dbp_gate_reset_tb.sv \
	  --top dbp_gate_reset_tb --seed 1 > $(GATE_RESET_DIR)/sim.log 2>&1; \
	  status=$$?; cat $(GATE_RESET_DIR)/sim.log; exit $$status
