# =============================================================================
# layout.mk : layout settings shared by both blocks, ASAP7
# =============================================================================

export PLATFORM         = asap7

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
# Each macro has 208 signal pins along one long edge, so a 30% utilization
# leaves room for their halos and escape routes.
export CORE_UTILIZATION  = 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
# The placer spreads cells to the lowest density the core allows plus this
# margin, rather than to a fixed density, so congested regions thin out.
export PLACE_DENSITY_LB_ADDON = 0.20
# The platform's own halo. With 2 um the pin edges of neighbouring macro
# columns faced each other across a channel too narrow for their wires.
export MACRO_PLACE_HALO  = 10 10
# Timing repair works on every violating endpoint, not only the worst ones.
export TNS_END_PERCENT   = 100
# Hold is over-repaired by 30 ps on the estimated wires, which the setup slack
# of over 200 ps pays for.
export HOLD_SLACK_MARGIN = 30
# The estimate still missed the routed hold slack at BC on the macro write
# enables, so hold is repaired once more on the extracted wires after detailed
# routing, and the nets it changes are routed again.
export POST_DETAIL_ROUTE_TCL    = $(ICK_ROOT)/syn/route_hold.tcl
export ROUTED_HOLD_SLACK_MARGIN = 5
# The router's stock iteration limit. A run ends when its violations are
# cleared, when their count stops falling, or after 64 iterations.
export DETAILED_ROUTE_END_ITERATION = 64
