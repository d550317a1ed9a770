# Desert-BPU checks

PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang

BUILD_DIR := build
TOP       := dbp_top
RTL_LIST  := rtl/dbp.f

# Register file macros, modeled for simulation and kept as black boxes elsewhere
MACRO_CELLS  := fakeregfile_128x64 fakeregfile_64x64
MACRO_MODELS := $(foreach cell,$(MACRO_CELLS),dv/macros/$(cell).v)

TEST_JOBS ?= auto

MUTANT_TABLE := dv/mutants/mutants.csv
MUTANT_JOBS  ?= $(shell echo $$(( $$(nproc) / 2 > 0 ? $$(nproc) / 2 : 1 )))

.PHONY: ci lint lint-verilator lint-slang test mutants accuracy accuracy-loop clean

ci: lint test elab mutants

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

mutants:
	@echo "mutants: $(MUTANT_TABLE)"
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --jobs $(MUTANT_JOBS)

# Prediction accuracy of the model on long traces, outside CI
accuracy:
	@echo "accuracy: TAGE path against gshare on the model"
	$(PYTHON) dv/accuracy/run.py

# Loop predictor on the nested-loop workloads of the model, outside CI
accuracy-loop:
	@echo "accuracy-loop: TAGE path with and without the loop predictor on the model"
	$(PYTHON) dv/accuracy/run.py --loop

clean:
	rm -rf $(BUILD_DIR)

include tools/tools.mk
