# Astypalea-TCAM build and test

include tools/tools.mk

TOP := atc_top
RESET := rst_n
BUILD := build
PYTHON ?= python3
SEED ?= 1
RANDOM_INIT_SEED ?= 7

RTL_FILES := rtl/atc_top.f
SDC_FILE := syn/atc_top.sdc
SYNTH_BUILD := $(BUILD)/syn

# Simulation models of the SG13G2 SRAM macros that the RAM wrappers use
RAM_MODELS := rtl/ram/atc_ram_macros.f
RAM_MODEL_FILES := $(shell cat $(RAM_MODELS))
RAM_MACROS := $(patsubst rtl/ram/models/%.sv,%,$(filter rtl/ram/models/RM_%,$(RAM_MODEL_FILES)))

UNIT_TESTS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
TOP_TESTS ?= $(patsubst dv/tests/%.py,%,$(wildcard dv/tests/test_*.py))

export ATC_SIM := $(SIM)
export ATC_SIM_ARGS := $(SIM_COCOTB_ARGS)
export ATC_SIM_SEED_ARG := $(SIM_SEED_ARG)
export ATC_SIM_PARAM_ARG := $(SIM_PARAM_ARG)
export ATC_SIM_RANDOM_INIT_ARGS := $(SIM_RANDOM_INIT_ARGS)

.PHONY: all ci ci-checks coverage-timings model mutants mutants-ci lint lint-verilator lint-slang lint-units test test-units test-model test-top elab synth clean

all: lint test elab

# Checks run on every landing, CI_JOBS jobs at a time, one a core by default. Coverage starts
# first, since it runs longest, with half the jobs as workers of its own, and make gets the other
# half plus the slot that coverage holds. Once the other checks leave make's slots free, coverage
# takes them too, up to CI_JOBS in all. Make starts the mutants only once every other check has
# started, because it comes back to a target whose prerequisites were still running at the end of
# its pass. Little else is left by then, so they run CI_JOBS at a time in the one slot that they
# hold, or one at a time below four jobs.
CORES := $(shell nproc 2>/dev/null || echo 2)
CI_JOBS ?= $(CORES)
COVERAGE_JOBS ?= $(shell echo $$(( $(CI_JOBS) / 2 > 1 ? $(CI_JOBS) / 2 : 1 )))
CI_MAKE_JOBS := $(shell echo $$(( $(CI_JOBS) - $(COVERAGE_JOBS) + 1 > 2 ? $(CI_JOBS) - $(COVERAGE_JOBS) + 1 : 2 )))
CI_MUTANT_JOBS := $(shell echo $$(( $(CI_JOBS) >= 4 ? $(CI_JOBS) : 1 )))

ci:
	@echo "make ci: $(CI_JOBS) jobs, $(COVERAGE_JOBS) of them coverage workers, on $(CORES) cores"
	$(MAKE) -j$(CI_MAKE_JOBS) --output-sync=target ci-checks CI_JOBS=$(CI_JOBS) COVERAGE_JOBS=$(COVERAGE_JOBS) \
	  MUTANT_JOBS=$(CI_MUTANT_JOBS)

ci-checks: coverage mutants-ci test formal lint elab

# Lint the shipped build, and elaborate every unit testbench with its checkers
lint: lint-verilator lint-slang lint-units

lint-verilator:
	verilator --lint-only -Wall rtl/atc_lint.vlt -f $(RTL_FILES) -f $(RAM_MODELS) --top-module $(TOP)

lint-slang:
	slang --top $(TOP) -f $(RTL_FILES) -f $(RAM_MODELS)

lint-units:
	@for unit in $(UNIT_TESTS); do \
	  slang -q -f dv/unit/$$unit/tb.f --top tb_atc_$$unit || { echo "FAIL lint-units: $$unit"; exit 1; }; \
	done
	@echo "lint-units: $(words $(UNIT_TESTS)) unit testbenches elaborated"

# Design read by the synthesis tool
elab:
	$(ELAB) --top $(TOP) -f $(RTL_FILES)

# Whole design at full size, slow corner, with its timing and area summary
synth:
	@mkdir -p $(SYNTH_BUILD)
	@echo "synthesis of $(TOP) into $(SYNTH_BUILD)"
	@$(SYNTH_RUN) > $(SYNTH_BUILD)/synth.log 2>&1 || { tail -40 $(SYNTH_BUILD)/synth.log; echo "FAIL synth"; exit 1; }
	@echo "static timing of the netlist"
	@LIB_FILES="$(SYNTH_LIBS)" NETLIST=$(SYNTH_BUILD)/$(TOP).v TOP=$(TOP) SDC_FILE=$(SDC_FILE) \
	  sta -no_init -exit syn/sta.tcl > $(SYNTH_BUILD)/sta.rpt 2>&1 || { tail -40 $(SYNTH_BUILD)/sta.rpt; echo "FAIL sta"; exit 1; }
	@$(SYNTH_REPORT) $(SYNTH_BUILD)

# Synthesized netlist in the simulator from unknown state, with the kit's cell
# models and the SRAM macro models (outside CI). Bound checkers and the RAM
# backdoor reach into RTL hierarchy, so the netlist runs without them.
GATE_BUILD := $(BUILD)/gate
GATE_NETLIST := $(SYNTH_BUILD)/$(TOP).v
GATE_CELL_MODELS = $(SG13G2_REF)/sg13g2_stdcell/verilog/sg13g2_udp.v \
  $(SG13G2_REF)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
GATE_TEST ?= test_wide_commands
GATE_CASE ?= test_route_and_wide_moves

.PHONY: gate gate-files gate-xreset gate-test
gate: gate-xreset gate-test

gate-files:
	@test -s $(GATE_NETLIST) || { echo "FAIL gate: no netlist in $(GATE_NETLIST), run make synth first"; exit 1; }
	@for model in $(GATE_CELL_MODELS); do test -s $$model || { echo "FAIL gate: no cell models in $$model"; exit 1; }; done
	@mkdir -p $(GATE_BUILD)
	@printf '%s\n' $(abspath $(GATE_NETLIST)) $(GATE_CELL_MODELS) > $(GATE_BUILD)/netlist.f
	@printf '%s\n' "-f dv/gate/atc_gate_tb.f" "-f $(GATE_BUILD)/netlist.f" > $(GATE_BUILD)/gate_tb.f

gate-xreset: gate-files
	@echo "netlist from unknown state through reset, start-up, a FENCE, a wide INSERT and wide lookups"
	@start=$$(date +%s); \
	  $(SIM) $(SIM_TIMESCALE_ARGS) $(SIM_NETLIST_ARGS) -f $(GATE_BUILD)/netlist.f -f dv/gate/atc_gate_xreset.f \
	  --top atc_gate_xreset_tb > $(GATE_BUILD)/xreset.log 2>&1 || \
	  { tail -40 $(GATE_BUILD)/xreset.log; echo "FAIL gate-xreset"; exit 1; }; \
	  grep -q '^PASS: ' $(GATE_BUILD)/xreset.log || { tail -40 $(GATE_BUILD)/xreset.log; echo "FAIL gate-xreset: no PASS line"; exit 1; }; \
	  grep '^PASS: ' $(GATE_BUILD)/xreset.log; \
	  echo "gate-xreset took $$(( $$(date +%s) - start )) s"

gate-test: gate-files
	@start=$$(date +%s); \
	  ATC_SIM_ARGS="$(SIM_COCOTB_ARGS) $(SIM_NETLIST_ARGS)" $(PYTHON) dv/run_cocotb.py --module $(GATE_TEST) \
	  --testcase '$(GATE_CASE)$$' --files $(GATE_BUILD)/gate_tb.f --build $(GATE_BUILD)/$(GATE_TEST) || exit 1; \
	  echo "gate-test took $$(( $$(date +%s) - start )) s"

# RTL from unknown state, without random initial values, with a lookup offered on every cycle
# and the scrub on
XSTART_BUILD := $(BUILD)/xstart

.PHONY: xstart
xstart:
	@mkdir -p $(XSTART_BUILD)
	@echo "RTL from unknown state under full lookup load"
	@$(SIM) $(SIM_TIMESCALE_ARGS) -f dv/gate/atc_xstart.f --top atc_xstart_tb > $(XSTART_BUILD)/sim.log 2>&1 || \
	  { tail -40 $(XSTART_BUILD)/sim.log; echo "FAIL xstart"; exit 1; }
	@grep -q '^PASS: ' $(XSTART_BUILD)/sim.log || { tail -40 $(XSTART_BUILD)/sim.log; echo "FAIL xstart: no PASS line"; exit 1; }
	@grep '^PASS: ' $(XSTART_BUILD)/sim.log

# Self-checking tests
test: test-model test-units test-top xstart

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

# Start the modules that took two minutes or more first, longest first
TOP_LONGEST := test_resets_random test_random_long test_scrub test_swap_faults test_trie_wrap test_moves \
  test_stress
test-top: $(addprefix top-,$(filter $(TOP_TESTS),$(TOP_LONGEST)) $(filter-out $(TOP_LONGEST),$(TOP_TESTS)))

top-%:
	$(PYTHON) dv/run_cocotb.py --module $* --build $(BUILD)/top/$*

# Run every drawn RTL fault against its test
MUTANT_JOBS ?= 2

mutants:
	$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS) --formal-logs $(FORMAL_BUILD)

# Run the faults of every unit whose own testbench passes
mutants-ci: test-units
	$(PYTHON) dv/mutants/run.py --ci --build $(BUILD) --jobs $(MUTANT_JOBS) --unit-logs $(BUILD)/unit \
	  --formal-logs $(FORMAL_BUILD)

# Line and branch coverage of the shipped RTL and the test plan's cover points under Verilator
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_THRESHOLD := 90

.PHONY: coverage
COVERAGE_RUN = $(PYTHON) dv/coverage.py --build $(COVERAGE_BUILD) --seed $(SEED) --jobs $(COVERAGE_JOBS) \
  --max-jobs $(CI_JOBS) --line-threshold $(COVERAGE_THRESHOLD) --branch-threshold $(COVERAGE_THRESHOLD) \
  --units "$(UNIT_TESTS)" --top-tests "$(TOP_TESTS)"

coverage:
	$(COVERAGE_RUN)

# Coverage, then rewrite the committed run times that order the work
coverage-timings:
	$(COVERAGE_RUN) --save-timings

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

# Prove the free map, arbiter and update engine properties, most of them at small sizes
FORMAL_BUILD := $(abspath $(BUILD))/formal
ARB_ORDER_LATENCY_RUNS := $(foreach latency,2 3 4 5 6 7 8 9 10 11 12,atc_arb.order_shipped_latency$(latency))
FORMAL_RUNS := atc_free.quarantine atc_free.quarantine_depth2 atc_free.count atc_free.response \
  atc_free.find atc_free.band_row atc_free.band_query atc_free.find_first atc_free.walk \
  atc_shadow.walk atc_trie.walk \
  atc_arb.order atc_arb.order_period16 $(ARB_ORDER_LATENCY_RUNS) atc_arb.progress atc_arb.progress_period4 \
  atc_arb.progress_period16 atc_arb.progress_cover atc_arb.hold_cover atc_lkp.pairing atc_lkp.pairing_latency3 \
  atc_lkp.pairing_latency12 atc_lkp.pairing_cover atc_lkp.pairing_cover_latency3 \
  atc_shuf.bmc atc_shuf.cover \
  atc_shuf.move_prove atc_shuf.move_prove_latency2 atc_shuf.move_cover atc_shuf.move_cover_long \
  atc_shuf.move_prove_wide_quarantine atc_shuf.move_prove_wide_quarantine_latency2 \
  atc_shuf.move_prove_wide_source atc_shuf.move_prove_wide_writes atc_shuf.move_cover_wide \
  atc_shuf.move_prove_wide_help_latency2 atc_shuf.move_prove_wide_writes_latency2 \
  atc_shuf.move_cover_wide_flush \
  atc_shuf.move_bmc_wide_head_last atc_shuf.move_bmc_wide_rollback atc_shuf.move_cover_wide_close \
  atc_secded.data5 atc_secded.data12 atc_secded.data13 atc_secded.data32 atc_secded.data34 \
  atc_secded.data37 atc_secded.data64 atc_secded.limits

# Start the runs that took a minute or more first, longest first, so that no long run is left
# to finish alone at the end
FORMAL_LONGEST := atc_shuf.bmc atc_shuf.move_prove_wide_source atc_shuf.move_prove_wide_quarantine \
  atc_shuf.move_prove atc_shuf.move_prove_latency2 atc_shuf.move_cover_long \
  atc_shuf.move_prove_wide_writes_latency2 atc_shuf.move_cover \
  atc_shuf.move_prove_wide_quarantine_latency2 atc_shuf.move_prove_wide_writes atc_free.band_row \
  atc_arb.hold_cover atc_shuf.move_bmc_wide_rollback atc_shuf.move_cover_wide atc_shuf.move_cover_wide_close \
  atc_shuf.cover

.PHONY: formal
formal: $(addprefix formal-,$(filter $(FORMAL_RUNS),$(FORMAL_LONGEST)) $(filter-out $(FORMAL_LONGEST),$(FORMAL_RUNS)))

# Prove the arbiter's order at the shipped configuration before the faults whose proofs assume
# it, so that the mutants read these runs' logs instead of proving them a second time
mutants mutants-ci: $(addprefix formal-,$(ARB_ORDER_LATENCY_RUNS))

formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@echo "proof $*"
	@cd dv/formal && timeout 900 sby -f -d $(FORMAL_BUILD)/$* $(basename $*).sby $(patsubst .%,%,$(suffix $*)) \
	  > $(FORMAL_BUILD)/$*.log 2>&1 || { tail -20 $(FORMAL_BUILD)/$*.log; echo "FAIL formal $*"; exit 1; }
	@grep -E 'summary: (Elapsed clock|successful|engine_0)|DONE' $(FORMAL_BUILD)/$*.log

clean:
	rm -rf $(BUILD)

# Layout of the whole top at reduced size, then the routed netlist proved
# against the RTL (outside CI). 2,048 slots is the smallest size at which the
# RAM wrappers still pick every kind of SRAM macro that the full size uses.
PNR_BUILD := $(BUILD)/pnr
PNR_PARAMS := SLOT_COUNT=2048
PNR_CONFIG := syn/pnr/config.mk
PNR_CORES ?= 3
PNR_FLOW_BUILD := $(PNR_BUILD)/flow
PNR_RESULTS := $(PNR_FLOW_BUILD)/results/ihp-sg13g2/$(TOP)/base
EQUIV_WALL_S ?= 3600

.PHONY: pnr pnr-synth pnr-flow pnr-report equiv

pnr:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-flow
	@status=0; \
	  $(MAKE) --no-print-directory pnr-report || status=1; \
	  $(MAKE) --no-print-directory equiv || status=1; \
	  if [ $$status -ne 0 ]; then echo "FAIL pnr"; exit 1; fi; echo "PASS pnr"

pnr-synth: SYNTH_BUILD := $(PNR_BUILD)/syn
pnr-synth: SYNTH_PARAMS := $(PNR_PARAMS)
pnr-synth: SYNTH_STAGES := $(PNR_BUILD)/syn/stages
pnr-synth:
	@rm -rf $(SYNTH_BUILD) && mkdir -p $(SYNTH_BUILD)
	@echo "synthesis of $(TOP) at layout size ($(PNR_PARAMS)) into $(SYNTH_BUILD)"
	@$(SYNTH_RUN) > $(SYNTH_BUILD)/synth.log 2>&1 || { tail -40 $(SYNTH_BUILD)/synth.log; echo "FAIL pnr-synth"; exit 1; }

pnr-flow:
	@test -n "$(PNR_EXE_PATH)" || { echo "FAIL pnr-flow: the router is not installed"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "FAIL pnr-flow: no flow scripts in $(FLOW_HOME)"; exit 1; }
	@rm -rf $(PNR_FLOW_BUILD) && mkdir -p $(PNR_FLOW_BUILD)
	@echo "layout of $(TOP) into $(PNR_FLOW_BUILD), $(PNR_CORES) cores"
	@$(PNR_FLOW) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_FLOW_BUILD)) \
	  NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(abspath $(PNR_BUILD)/syn/$(TOP).v) \
	  > $(PNR_FLOW_BUILD)/flow.log 2>&1 || { tail -40 $(PNR_FLOW_BUILD)/flow.log; echo "FAIL pnr-flow"; exit 1; }

pnr-report:
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_FLOW_BUILD) $(TOP)

equiv:
	@$(EQUIV_RUN) $(PNR_BUILD)/equiv $(TOP) $(RTL_FILES) $(PNR_RESULTS)/6_final.v $(PNR_BUILD)/syn/stages \
	  $(EQUIV_WALL_S) "$(PNR_PARAMS)" $(EQUIV_LIBS)
