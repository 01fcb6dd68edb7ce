# =============================================================================
# config.mk : layout of ick_tm at the layout size, ASAP7
# =============================================================================

ICK_ROOT               := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME      = ick_tm
export DESIGN_NICKNAME  = ick_tm

# -----------------------------------------------------------------------------
# Netlist and constraints
# -----------------------------------------------------------------------------
# The flow starts from the synthesized layout-size netlist, which the layout
# script writes beside the flow's work folder.
export SYNTH_NETLIST_FILES = $(WORK_HOME)/../synth/synth.v
export SDC_FILE            = $(ICK_ROOT)/syn/constraints.sdc

# -----------------------------------------------------------------------------
# Flow settings
# -----------------------------------------------------------------------------
# Standard cells take about two thirds of the area and the register-file
# macros the rest.
include $(ICK_ROOT)/syn/layout.mk
