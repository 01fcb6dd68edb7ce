# =============================================================================
# corner_report.tcl : slack per corner and unrouted nets of the layout
# =============================================================================
# Run by the flow's run target after the finish stage. The finish report
# gives the worst slack over all corners only, so each corner is timed here
# on the extracted parasitics.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set_cmd_units -time ps

# -----------------------------------------------------------------------------
# Signal nets without wires
# -----------------------------------------------------------------------------
set block    [ord::get_db_block]
set nets     0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# The report is written under a temporary name and renamed last, so a run
# that stops part way leaves no report behind.
set path $::env(REPORTS_DIR)/6_corners.rpt
set file [open $path.part w]
puts $file [format "%-8s %14s %16s %14s %16s" corner setup_ws_ps setup_tns_ps hold_ws_ps hold_tns_ps]
foreach corner $::env(CORNERS) {
  puts $file [format "%-8s %14.2f %16.2f %14.2f %16.2f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}
puts $file [format "%-16s %d" signal_nets $nets]
puts $file [format "%-16s %d" unrouted_nets $unrouted]
close $file
file rename -force $path.part $path
