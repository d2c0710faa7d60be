# One layout of one unit of pcp_top, alone. The unit (LAYOUT_UNIT) and its
# netlist come from the make command line.
LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
SRAM_MACROS := RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
               RM_IHPSG13_1P_2048x64_c2_bm_bist RM_IHPSG13_1P_4096x16_c3_bm_bist

export PLATFORM        = ihp-sg13g2
export DESIGN_NAME     = $(LAYOUT_UNIT)
export DESIGN_NICKNAME = $(LAYOUT_UNIT)
export SDC_FILE        = $(LAYOUT_DIR)pcp_layout.sdc

# slow 1.08 V 125 C, fast 1.32 V -40 C
export CORNERS = slow fast

# macro views
export ADDITIONAL_LEFS      = $(foreach m,$(SRAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(PLATFORM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  = $(foreach m,$(SRAM_MACROS),$(PLATFORM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(PLATFORM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS       = $(foreach m,$(SRAM_MACROS),$(PLATFORM_DIR)/gds/$(m).gds)

# floorplan
# The power ring needs a core of 100 um or more and lies within the 20 um
# between core and die.
export CORE_UTILIZATION  = $(or $(CORE_UTILIZATION_$(LAYOUT_UNIT)),40)
export CORE_ASPECT_RATIO = $(or $(CORE_ASPECT_$(LAYOUT_UNIT)),1)
export CORE_MARGIN       = 20
export PDN_TCL           = $(LAYOUT_DIR)pdn.tcl
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)floorplan_post.tcl

# A macro is 784 um wide, which a square core of the crystal table, nearly
# all macro, would not hold with its halo.
CORE_ASPECT_pcp_crystal_table = 0.45

# pcp_config alone has 8,141 port bits, which need a die perimeter of some
# 7,800 um at the default pin spacing, so its core is sparse. A pin on every
# track instead left the pin shapes of neighbouring tracks touching.
CORE_UTILIZATION_pcp_config = 6

# placement and repair
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = $(or $(HOLD_SLACK_MARGIN_$(LAYOUT_UNIT)),0.2)
export TNS_END_PERCENT   = 100

# The crystal table's write data goes from its ports to the macro, whose hold
# time at the slow corner is about 1 ns. At a margin of 0.2 ns these paths
# ended 0.13 ns short after routing, so they are repaired with more.
HOLD_SLACK_MARGIN_pcp_crystal_table = 0.5

# timing by corner and routing check, after extraction
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)final_checks.tcl
