# OpenROAD-flow-scripts configuration of one layout run on ASAP7. The run is
# chosen on the command line by PNR_RUN (its name), PNR_TOP (the module laid
# out), PNR_NETLIST (its synthesized netlist), either PNR_DIE (the side of a
# square die in um, for runs with macros) or PNR_UTILIZATION (core
# utilization in percent), PNR_HALO (the macro halo in um, x and y, where
# a run needs more than 2 um), PNR_MACRO_PLACEMENT (a script in this folder
# that places the run's macros ahead of the macro placer), PNR_PDN (a supply
# grid script in this folder, in place of the platform's), PNR_PLACE_DENSITY
# (the placement density, 0.65 unless given) and PNR_CELL_PAD (the cell
# padding of both placers in sites).

SK_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_RUN)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(abspath $(SK_SYN_DIR)sk_acl_top.sdc)

# slow corner for repair, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# memory tiles of the RAM wrapper at the laid-out configuration
SK_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = $(if $(PNR_HALO),$(PNR_HALO),2 2)
export MACRO_PLACEMENT_TCL = $(if $(PNR_MACRO_PLACEMENT),$(abspath $(SK_SYN_DIR)$(PNR_MACRO_PLACEMENT)))
export POST_MACRO_PLACE_TCL = $(abspath $(SK_SYN_DIR)macro_snap.tcl)
ifneq ($(PNR_PDN),)
export PDN_TCL = $(abspath $(SK_SYN_DIR)$(PNR_PDN))
endif
export GDS_ALLOW_EMPTY = fake.*

# one tie cell for each constant of a macro, in place of one for each pin
export POST_FLOORPLAN_TCL = $(abspath $(SK_SYN_DIR)macro_ties.tcl)

# floorplan
export CORE_MARGIN = 2
ifneq ($(PNR_DIE),)
export DIE_AREA = 0 0 $(PNR_DIE) $(PNR_DIE)
export CORE_AREA = $(CORE_MARGIN) $(CORE_MARGIN) $(shell expr $(PNR_DIE) - $(CORE_MARGIN)) $(shell expr $(PNR_DIE) - $(CORE_MARGIN))
else
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
endif
export PLACE_DENSITY = $(if $(PNR_PLACE_DENSITY),$(PNR_PLACE_DENSITY),0.65)
ifneq ($(PNR_CELL_PAD),)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(PNR_CELL_PAD)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(PNR_CELL_PAD)
endif

# the wider units have thousands of pins on small dies, so pins may take every
# track of two layers in each direction
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# hold is repaired to 20 ps over zero, because routing takes a few ps of
# hold slack at the fast corner after the last repair
export HOLD_SLACK_MARGIN = 20

# slack at both corners after routing
export POST_FINAL_REPORT_TCL = $(abspath $(SK_SYN_DIR)corner_slack.tcl)

# hold repair after the clock tree, without the cap on delay cells
export POST_CTS_TCL = $(abspath $(SK_SYN_DIR)hold_repair.tcl)
