# Astypalea-TCAM build and test

include tools/tools.mk

TOP := atc_top
BUILD := build
PYTHON ?= python3
SEED ?= 1
RANDOM_INIT_SEED ?= 7

RTL_FILES := rtl/atc_top.f
UNIT_TESTS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
TOP_TESTS ?= $(patsubst dv/tests/%.py,%,$(wildcard dv/tests/test_*.py))

export ATC_SIM := $(SIM)
export ATC_SIM_ARGS := $(SIM_COCOTB_ARGS)
export ATC_SIM_SEED_ARG := $(SIM_SEED_ARG)
export ATC_SIM_RANDOM_INIT_ARGS := $(SIM_RANDOM_INIT_ARGS)

.PHONY: all ci model mutants lint lint-verilator lint-slang test test-units test-model test-top elab clean

all: lint test elab

# Checks run on every landing
ci: lint test elab

# Lint the shipped build
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall rtl/atc_lint.vlt -f $(RTL_FILES) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -f $(RTL_FILES)

# Design read by the synthesis tool
elab:
	$(ELAB) --top $(TOP) -f $(RTL_FILES)

# Self-checking tests
test: test-model test-units test-top

test-model:
	cd dv/model && $(PYTHON) -m pytest -q -p no:cacheprovider

test-units: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	@mkdir -p $(BUILD)/unit
	@echo "unit test $*"
	@$(SIM) -f dv/unit/$*/tb.f --top tb_atc_$* $(SIM_SEED_ARG) $(SEED) > $(BUILD)/unit/$*.log 2>&1 || \
	  { tail -40 $(BUILD)/unit/$*.log; echo "FAIL unit $*"; exit 1; }
	@grep -q '^PASS: ' $(BUILD)/unit/$*.log || { tail -40 $(BUILD)/unit/$*.log; echo "FAIL unit $*: no PASS line"; exit 1; }
	@grep '^PASS: ' $(BUILD)/unit/$*.log

test-top: $(addprefix top-,$(TOP_TESTS))

top-%:
	$(PYTHON) dv/run_cocotb.py --module $* --build $(BUILD)/top/$*

# Run the drawn RTL faults against their tests (outside CI until every unit runs at the top)
mutants:
	$(PYTHON) dv/mutants/run.py

# Line and branch coverage of the RTL under Verilator
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_JOBS ?= 4

.PHONY: coverage
coverage:
	$(PYTHON) dv/coverage.py --build $(COVERAGE_BUILD) --seed $(SEED) --jobs $(COVERAGE_JOBS) \
	  --units "$(UNIT_TESTS)" --top-tests "$(TOP_TESTS)"

# Model-check the ordering protocol (outside CI)
MURPHI_MODELS := $(patsubst dv/murphi/%.m,%,$(wildcard dv/murphi/*.m))

model: $(addprefix model-,$(MURPHI_MODELS))

model-%:
	@mkdir -p $(BUILD)/model
	rumur --deadlock-detection stuck dv/murphi/$*.m --output $(BUILD)/model/$*.c
	$(CC) -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout 300 $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 || { tail -40 $(BUILD)/model/$*.log; exit 1; }
	@grep -q 'No error found' $(BUILD)/model/$*.log || { tail -40 $(BUILD)/model/$*.log; exit 1; }
	@grep -E 'states' $(BUILD)/model/$*.log

clean:
	rm -rf $(BUILD)
