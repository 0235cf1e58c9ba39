# =============================================================================
# config.mk : layout settings of the units and top on ASAP7
# =============================================================================

# Design
export PLATFORM         = asap7
export DESIGN_NAME     ?= prt_timing
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PROJECT_DIR     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES    = $(PROJECT_DIR)/rtl/common/prt_pkg.sv
ifeq ($(DESIGN_NAME),prt_top)
export SDC_FILE         = $(PROJECT_DIR)/syn/prt_top.sdc
else
export SDC_FILE         = $(PROJECT_DIR)/syn/prt_unit.sdc
endif

# Corners
export CORNER           = WC
export CORNERS          = WC BC
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2

# Unit ports are wide for their area, so pins take every track on two layer pairs
export IO_PLACER_H       = M4 M6
export IO_PLACER_V       = M5 M7
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks

# Timing repair
# The platform bars every fractional-drive cell, the hold buffers among them.
# Those are let back in, because an HB4xp67 delays some 45 ps at BC against
# 17 ps for a BUFx2, for 40% more area.
override export DONT_USE_CELLS = *x1p*_ASAP7* [A-GI-Z]*xp*_ASAP7* HA*xp*_ASAP7* SDF* ICG*
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT    = 100
export POST_CTS_TCL       = $(PROJECT_DIR)/syn/hold_repair.tcl

# Per-unit settings
ifeq ($(DESIGN_NAME),prt_coarse)
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.45
endif

# In build M the event counts reach the host counters from input ports
# through a chain of some 30 gates, and hold repair pads the same path against
# the clock tree latency at the counter registers. With no setup margin the
# padding and the routed wires left -2.3 ps at WC, so hold repair and setup
# repair keep 20 ps of setup slack here.
ifeq ($(DESIGN_NAME),prt_host)
export SETUP_SLACK_MARGIN = 20
endif

# The shadow of build M has 36,462 ports with the rate moments. At 40% its
# perimeter holds 29,560 pin positions, and at 15% about 47,000.
ifeq ($(DESIGN_NAME),prt_tap_shadow)
export CORE_UTILIZATION = 15
endif

# The adder tree registers each of its 9,216 input bits at the port, and at
# a minimum input delay of 0 every one of them needs some 80 ps of hold
# buffers at BC, several cells a bit. The tree is therefore placed at 25% and
# its second hold repair may add buffers up to as many as its cells.
ifeq ($(DESIGN_NAME),prt_tap_tree)
export CORE_UTILIZATION    = 25
export HOLD_BUFFER_PERCENT = 100
endif

# At one copy the broadcast register reaches the window RAMs over nets long
# enough that their estimated delay counts for hold, and routing took up to
# 26 ps off it. In the coarse delay routing took 26 ps off the hold of the
# output registers against the register that times the ports, and in the
# grouper of build M some 33 ps off the write data of the set queue macros.
# Hold is therefore repaired again after routing, on the extracted wires and
# with the same margin. The flow drops HOLD_SLACK_MARGIN before the routing
# step, so the margin is passed on under a name of its own.
ifneq ($(filter prt_taps_c1 prt_coarse prt_group,$(DESIGN_NAME)),)
export POST_DETAIL_ROUTE_TCL = $(PROJECT_DIR)/tools/route_repair.tcl
export ROUTE_HOLD_MARGIN     = $(HOLD_SLACK_MARGIN)
endif
