# Tool bindings for the project Makefile

# Simulator
SIM := poppy sim
SIM_VERILATE := poppy verilate
SIM_COCOTB_ARGS = --timescale 1ns/1ps -vpi $(shell cocotb-config --lib-name-path vpi icarus)
SIM_RANDOM_INIT_ARGS = --two-state=random:$(RANDOM_INIT_SEED) --two-state-module atc_top
SIM_SEED_ARG = --seed

# Synthesis tool's design read: latches, loops, undriven and multiply driven nets refused
ELAB := gatesyn lint --rules chip --no-latches

# Synthesis, layout and equivalence
SYNTH := gatesyn
PNR_EXE := laypnr
EQUIV := eqcheck

TOOL_VERSIONS := poppy gatesyn laypnr eqcheck
