# =============================================================================
# fab_config.mk : layout of ick_fab at the layout size, ASAP7
# =============================================================================

ICK_ROOT               := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM         = asap7
export DESIGN_NAME      = ick_fab
export DESIGN_NICKNAME  = ick_fab

# -----------------------------------------------------------------------------
# Netlist and constraints
# -----------------------------------------------------------------------------
# The flow starts from the synthesized layout-size netlist (8 nodes, 4 links,
# a window of 128 cells), which the layout script writes beside the flow's
# work folder.
export SYNTH_NETLIST_FILES = $(WORK_HOME)/../synth/synth.v
export SDC_FILE            = $(ICK_ROOT)/syn/fab_constraints.sdc

# -----------------------------------------------------------------------------
# Corners and register-file macros
# -----------------------------------------------------------------------------
export CORNER           = WC
export CORNERS          = WC BC
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros have no GDS of their own.
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Floorplan, placement and routing
# -----------------------------------------------------------------------------
# The 16 slot RAM macros take about a third of the cell area. Each has 208
# signal pins along one long edge, so a 30% utilization leaves room for
# their halos and escape routes, as in the traffic manager's layout.
export CORE_UTILIZATION  = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
# The placer spreads cells to the lowest density the core allows plus this
# margin, so congested regions thin out.
export PLACE_DENSITY_LB_ADDON = 0.20
# Wide halos keep a routing channel between the pin edges of facing macros.
export MACRO_PLACE_HALO  = 10 10
# Timing repair works on every violating endpoint, not only the worst ones.
export TNS_END_PERCENT   = 100
# Hold is over-repaired by 30 ps on the estimated wires, because the routed
# wires of the macro pins can be faster than the estimate.
export HOLD_SLACK_MARGIN = 30
# Hold is repaired once more on the extracted wires after detailed routing,
# and the nets it changes are routed again.
export POST_DETAIL_ROUTE_TCL    = $(ICK_ROOT)/syn/route_hold.tcl
export ROUTED_HOLD_SLACK_MARGIN = 5
# The router's stock iteration limit. A run ends when its violations are
# cleared, when their count stops falling, or after 64 iterations.
export DETAILED_ROUTE_END_ITERATION = 64
