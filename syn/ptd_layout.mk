export PLATFORM = ihp-sg13g2
PTD_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

# netlist of make synth
PTD_SYNTH_DIR ?= $(abspath $(PTD_SYN_DIR)/../build/synth)
export SYNTH_NETLIST_FILES = $(PTD_SYNTH_DIR)/$(PTD_BUILD)/$(DESIGN_NAME).v
export SDC_FILE = $(PTD_SYN_DIR)/ptd_layout.sdc

# SRAM macros, as the netlist instantiates them
PTD_SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
PTD_MACROS := $(sort $(shell sed -nE 's/^ *(RM_IHPSG13_[0-9A-Za-z_]+) .*/\1/p' $(SYNTH_NETLIST_FILES) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach m,$(PTD_MACROS),$(PTD_SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(PTD_MACROS),$(PTD_SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(PTD_MACROS),$(PTD_SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(PTD_MACROS),$(PTD_SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(PTD_MACROS),$(PTD_SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# corners
export CORNERS = slow fast

# floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60

# macros
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(PTD_SYN_DIR)/ptd_pdn.tcl

# timing repair
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05
export TNS_END_PERCENT = 100

# fill cells alone, because decap cells break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# reset timing from the clock tree on, corner report after the last step
export PRE_CTS_TCL = $(PTD_SYN_DIR)/ptd_reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(PTD_SYN_DIR)/ptd_corner_report.tcl

# The corner report extracts the routed design itself, so the flow's own extraction is turned off. That one
# writes and reads a SPEF with every coupling, which ran out of memory twice on S4.
override export RCX_RULES =
export PTD_RCX_RULES = $(PLATFORM_DIR)/rcx_patterns.rules

# names of the buffers that hold repair adds, for the report of where they sit
export PTD_HOLD_BUFFERS ?= hold*

# no IR drop analysis
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
