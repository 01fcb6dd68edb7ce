# =============================================================================
# fab_config.mk : layout of ick_fab at the layout size, ASAP7
# =============================================================================

ICK_ROOT               := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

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
# Flow settings
# -----------------------------------------------------------------------------
# The 16 slot RAM macros take about a third of the cell area. The settings of
# the traffic manager's layout serve unchanged.
include $(ICK_ROOT)/syn/layout.mk
