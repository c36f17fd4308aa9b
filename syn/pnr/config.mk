# Layout of atc_top at reduced size

export DESIGN_NAME = atc_top
export DESIGN_NICKNAME = atc_top
export PLATFORM = ihp-sg13g2

LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
PROJECT_DIR := $(abspath $(LAYOUT_DIR)/../..)

# Netlist from synthesis at the layout size, and the project constraints
export SYNTH_NETLIST_FILES ?= $(PROJECT_DIR)/build/pnr/syn/atc_top.v
export SDC_FILE = $(PROJECT_DIR)/syn/atc_top.sdc

# SRAM macros that the RAM wrappers can pick
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_1P_4096x16_c3_bm_bist \
  RM_IHPSG13_1P_4096x8_c3_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)

# Slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners
export CORNERS = slow fast

# Floorplan, with macros kept apart by a halo for the pins and power straps
export CORE_UTILIZATION = 60
export PLACE_DENSITY = 0.65
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(LAYOUT_DIR)/pdn.tcl

# Timing repair
# Hold margin, kept above the small hold slack into the SRAM macros' data pins
export HOLD_SLACK_MARGIN = 0.3
export TNS_END_PERCENT = 100

# Fill cells alone, since the decap cells break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Figures of the routed layout for the report reader
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff.tcl
