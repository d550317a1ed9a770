# Desert-BPU checks

PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang

BUILD_DIR := build
TOP       := dbp_top
RTL_LIST  := rtl/dbp.f

# Register file macros, modeled for simulation and kept as black boxes elsewhere
MACRO_CELLS  := fakeregfile_64x64
MACRO_MODELS := $(foreach cell,$(MACRO_CELLS),dv/macros/$(cell).v)

TEST_JOBS ?= auto

MUTANT_TABLE := dv/mutants/mutants.csv
MUTANT_JOBS  ?= $(shell nproc)

# Compile the simulators through ccache where it is installed. A mutant then
# recompiles only the C++ files that its changed line touches.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR)/ccache)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif

.PHONY: ci lint lint-verilator lint-slang test coverage mutants formal formal-planted accuracy accuracy-loop accuracy-rtl prefetch model clean

# The coverage run holds every test and fails on any failure, so CI leaves
# out the plain run of make test
ci: lint elab coverage formal mutants

lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: Verilator on $(RTL_LIST)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_LIST) $(MACRO_MODELS)

lint-slang:
	@echo "lint: slang on $(RTL_LIST)"
	$(SLANG) --quiet -Wextra -Werror --top $(TOP) -f $(RTL_LIST) $(MACRO_MODELS)

# Pytest exits with 5 when it collects nothing, which fails the target
test:
	@echo "test: pytest on dv/tests"
	$(PYTHON) -m pytest -q -n $(TEST_JOBS) dv/tests || { status=$$?; \
	  if [ $$status -eq 5 ]; then echo "test: no tests were collected"; fi; exit $$status; }

# Line and branch coverage of rtl/ over every test, with the cover points of the plan
COVERAGE_DIR := $(abspath $(BUILD_DIR)/cov)

coverage:
	@echo "coverage: line and branch coverage of rtl/ over dv/tests"
	@mkdir -p $(COVERAGE_DIR)
	find $(COVERAGE_DIR) -name coverage.dat -delete
	rm -f $(COVERAGE_DIR)/results.xml
	DBP_COVERAGE=1 DBP_BUILD_ROOT=$(COVERAGE_DIR) $(PYTHON) -m pytest -q -n $(TEST_JOBS) \
	  -o junit_logging=system-out --junitxml=$(COVERAGE_DIR)/results.xml dv/tests; status=$$?; \
	  if [ $$status -eq 5 ]; then echo "coverage: no tests were collected"; fi; \
	  $(PYTHON) dv/coverage/report.py --build $(COVERAGE_DIR) --junit $(COVERAGE_DIR)/results.xml && exit $$status

mutants:
	@echo "mutants: $(MUTANT_TABLE)"
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --jobs $(MUTANT_JOBS)

# Proofs at small sizes, then the same properties as bound checkers in a
# top-level simulation
FORMAL_JOBS ?= 4

formal:
	@echo "formal: proofs of dv/formal, $(FORMAL_JOBS) at a time"
	$(PYTHON) dv/formal/run.py --jobs $(FORMAL_JOBS) --build $(BUILD_DIR)/formal
	$(MAKE) formal-sim

# Deliberate faults that each assertion must catch, outside CI
formal-planted:
	@echo "formal-planted: faults of dv/formal/planted.csv"
	$(PYTHON) dv/formal/planted.py

# Prediction accuracy of the model on long traces, outside CI
accuracy:
	@echo "accuracy: TAGE path against gshare, and indirect targets with and without the ITP, on the model"
	$(PYTHON) dv/accuracy/run.py

# Loop predictor on the nested-loop workloads of the model, outside CI
accuracy-loop:
	@echo "accuracy-loop: TAGE path with and without the loop predictor on the model"
	$(PYTHON) dv/accuracy/run.py --loop

# Accuracy of the design over short traces against gshare, and its loop predictor and ITP, outside CI
accuracy-rtl:
	@echo "accuracy-rtl: TAGE path on the RTL against gshare, and the loop predictor and ITP on the RTL"
	$(PYTHON) dv/accuracy/rtl.py

# Demand misses and fetch stalls of the design with the prefetcher off and on, outside CI
prefetch:
	@echo "prefetch: demand misses and fetch stall cycles per 1000 instructions, PF_EN clear and set, with the cache and L2 models"
	$(PYTHON) dv/accuracy/prefetch.py

# Protocol models of the miss queue, outside CI
model:
	@echo "model: miss-queue message and pipeline models with rumur"
	$(PYTHON) dv/protocol/run.py --build $(BUILD_DIR)/model

clean:
	rm -rf $(BUILD_DIR)

include tools/tools.mk
include tools/pnr.mk
include tools/gates.mk
