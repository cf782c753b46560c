# Layout of the 256-set build (HS_CFG_PNR) in OpenROAD-flow-scripts on ASAP7.
# The netlist comes from our own synthesis step, with the RAMs already mapped
# to macros, and is passed in as SYNTH_NETLIST_FILES.

HS_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME     = hs_llc
export DESIGN_NICKNAME = hs_llc
export PLATFORM        = asap7

export SYNTH_NETLIST_FILES ?= $(HS_ROOT)/build/pnr/synth/hs_llc.v
export VERILOG_FILES        = $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(HS_ROOT)/syn/hs_llc.sdc

# Slow corner for timing, fast corner for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros that the RAM wrappers pick at 256 sets
HS_MACROS = fakeram7_2048x39 fakeram7_128x64 fakeram7_256x32 fakeram7_64x25 \
            fakeram_32x46 fakeram_256x128 fakeregfile_64x64 \
            fakeregfile_32x46

export ADDITIONAL_LEFS  = $(foreach macro,$(HS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(HS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The fakeram and fakeregfile macros have abstracts only, so the GDS merge
# leaves their cells empty instead of stopping on them
export GDS_ALLOW_EMPTY = fakeram.*|fakeregfile.*

# Floorplan. The macros are about 70% of the cell area, so the core is sized
# for them and the standard cells fill it at low density. At 40% and a
# density of 0.50, global routing overflowed between the tag pipeline's
# macros, so the core is a third larger and the cells are spread further.
export CORE_UTILIZATION  = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.45

# Macro placement. Each macro keeps a 10 um halo free of cells on its pin
# edge, which leaves 20 um channels between facing pin edges for their wires
# on M4. The macro placer keeps only a thin halo on the other three sides.
# With 5 um, global routing overflowed among the tag pipeline's tag and
# state macros, so the standard cells are also padded by two sites in global
# placement.
export MACRO_PLACE_HALO = 10 10
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 2

# From clock tree synthesis on, port delays count from registers beside the
# ports, the reset is timed, and the macros' clock pins take extra hold
# uncertainty until global routing is done (hs_post_grt.tcl)
export PRE_CTS_TCL           = $(HS_ROOT)/syn/hs_pre_cts.tcl

# Slack of each corner and of the port paths, the final clock uncertainty,
# ports timed from the ideal edge and unrouted nets, after the final
# extraction
export POST_FINAL_REPORT_TCL = $(HS_ROOT)/syn/hs_corner_report.tcl

# Hold is repaired to 20 ps of slack over the clock's 50 ps of uncertainty
# after the clock tree and after global routing, and to 60 ps at the
# macros' clock pins (hs_pre_cts.tcl). When hold was still repaired against
# 20 ps of uncertainty, a margin of 40 ps on every endpoint took 81,165 hold
# buffers and still left a data bank macro 3.3 ps short at the fast corner.
export HOLD_SLACK_MARGIN = 20
export POST_GLOBAL_ROUTE_TCL = $(HS_ROOT)/syn/hs_post_grt.tcl

# Timing repair works on the worst tenth of the failing endpoints and skips
# its last gasp, which bounds the run on half a million cells at four cores
export TNS_END_PERCENT = 10
export SKIP_LAST_GASP  = 1
