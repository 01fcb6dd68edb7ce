# =============================================================================
# route_hold.tcl : hold repair on the extracted routed wires
# =============================================================================
# Sourced by the flow after detailed routing. Hold is timed on the extracted
# wires at every corner, the ends below the margin get hold cells, and only
# the nets that changed are routed again.

set margin $::env(ROUTED_HOLD_SLACK_MARGIN)
set spef   $::env(RESULTS_DIR)/5_2_route_hold.spef

# -----------------------------------------------------------------------------
# Timing on extracted wires
# -----------------------------------------------------------------------------
proc ick_routed_hold { label } {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::ick_spef
  read_spef $::ick_spef
  file delete $::ick_spef
  set worst 1e30
  foreach corner $::env(CORNERS) {
    set slack [worst_slack -min -corner $corner]
    puts [format "Routed hold %-6s %-3s worst %8.2f ps  total %10.2f ps" $label $corner \
      $slack [total_negative_slack -min -corner $corner]]
    set worst [expr {min($worst, $slack)}]
  }
  return $worst
}

set ::ick_spef $spef
define_process_corner -ext_model_index 0 X
set_cmd_units -time ps
set_dont_use $::env(DONT_USE_CELLS)

# -----------------------------------------------------------------------------
# Repair and incremental route
# -----------------------------------------------------------------------------
if { [ick_routed_hold before] < $margin } {
  global_route -start_incremental
  repair_timing -hold -hold_margin $margin -verbose
  detailed_placement
  global_route -end_incremental
  detailed_route {*}$::all_args
  ick_routed_hold after
}

# -----------------------------------------------------------------------------
# Setup after the hold cells
# -----------------------------------------------------------------------------
# Input paths whose hold at BC needs long chains of hold cells are left with
# little setup slack at WC, and the hold cells added above can take the rest.
# Setup is then repaired once more on the extracted wires, keeping every hold
# cell, and the changed nets are routed again.
if { [worst_slack -max] < 0 } {
  puts [format "Routed setup before repair worst %8.2f ps" [worst_slack -max]]
  global_route -start_incremental
  repair_timing -setup -setup_margin 0 -skip_buffer_removal -verbose
  detailed_placement
  global_route -end_incremental
  detailed_route {*}$::all_args
  ick_routed_hold setup
  puts [format "Routed setup after repair  worst %8.2f ps" [worst_slack -max]]
}
