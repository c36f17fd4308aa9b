# Tool bindings for the project Makefile

# Simulator
SIM := poppy sim
SIM_VERILATE := poppy verilate
SIM_COCOTB_ARGS = --timescale 1ns/1ps -vpi $(shell cocotb-config --lib-name-path vpi icarus)
SIM_RANDOM_INIT_ARGS = --two-state=random:$(RANDOM_INIT_SEED) --two-state-module atc_top
SIM_SEED_ARG = --seed
SIM_PARAM_ARG = -G

# Synthesis tool's design read: latches, loops, undriven and multiply driven nets refused.
# The SRAM macro models are trusted and their macros stay black boxes, as in synthesis.
ELAB = gatesyn lint --rules chip --no-latches \
  $(addprefix --ours ,$(RAM_MODEL_FILES)) $(addprefix --blackbox ,$(RAM_MACROS))

# Synthesis, layout and equivalence
SYNTH := gatesyn
PNR_EXE := laypnr
EQUIV := eqcheck

# Slow corner libraries: standard cells first, since the first file sets the units
PDK_ROOT ?= /opt/pdk
SG13G2_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_LIBS = $(SG13G2_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(foreach macro,$(RAM_MACROS),$(SG13G2_REF)/sg13g2_sram/lib/$(macro)_slow_1p08V_125C.lib)
SYNTH_LEFS = $(SG13G2_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef \
  $(SG13G2_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef \
  $(foreach macro,$(RAM_MACROS),$(SG13G2_REF)/sg13g2_sram/lef/$(macro).lef)
SYNTH_THREADS ?= 2
SYNTH_PARAMS ?=
SYNTH_STAGES ?=
SYNTH_RUN = $(SYNTH) tools/synth.tcl top=$(TOP) reset=$(RESET) files=$(RTL_FILES) sdc=$(SDC_FILE) \
  out=$(SYNTH_BUILD) threads=$(SYNTH_THREADS) $(addprefix lib=,$(SYNTH_LIBS)) $(addprefix lef=,$(SYNTH_LEFS)) \
  $(addprefix param=,$(SYNTH_PARAMS)) $(if $(SYNTH_STAGES),stages=$(SYNTH_STAGES))
SYNTH_REPORT = $(PYTHON) tools/synth_report.py

# Layout: the stock OpenROAD flow scripts, with the router in place of openroad
FLOW_HOME ?= /opt/orfs/flow
PNR_EXE_PATH := $(shell command -v $(PNR_EXE))
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE_PATH)

# Equivalence of a netlist to the RTL, with the slow corner libraries
EQUIV_RUN = tools/equiv.sh
EQUIV_LIBS = $(SYNTH_LIBS)

TOOL_VERSIONS := poppy gatesyn laypnr eqcheck

# Netlist runs: the kit's cell models without their delays and timing checks
SIM_NETLIST_ARGS = -nospecify
SIM_TIMESCALE_ARGS = --timescale 1ns/1ps
