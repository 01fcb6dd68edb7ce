# =============================================================================
# macro_snap.tcl : macro pins moved onto the routing tracks
# =============================================================================
# The macro placer puts the register-file macros on the row grid, which is
# not the track grid of their M4 pins. An off-track pin row at 0.144 um pitch
# gives spacing faults on every pin that the router cannot repair, so each
# macro is moved by less than one track pitch until its pins sit on the M4
# tracks (y) and the M5 tracks (x).

set block [ord::get_db_block]
set tech  [ord::get_db_tech]

proc track_step {block tech layer axis} {
  set grid [$block findTrackGrid [$tech findLayer $layer]]
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

# Distance from a pin centre up to the next track
proc track_shift {centre origin step} {
  set offset [expr {($centre - $origin) % $step}]
  return [expr {$offset == 0 ? 0 : $step - $offset}]
}

lassign [track_step $block $tech M4 y] y_origin y_step
lassign [track_step $block $tech M5 x] x_origin x_step

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin $iterm
      break
    }
  }
  if {$pin eq ""} {
    continue
  }
  set box [$pin getBBox]
  set dx [track_shift [expr {([$box xMin] + [$box xMax]) / 2}] $x_origin $x_step]
  set dy [track_shift [expr {([$box yMin] + [$box yMax]) / 2}] $y_origin $y_step]
  if {$dx != 0 || $dy != 0} {
    # Placed macros are locked, so the lock is lifted for the move.
    set status [$inst getPlacementStatus]
    lassign [$inst getLocation] x y
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $dx}] [expr {$y + $dy}]
    $inst setPlacementStatus $status
    incr moved
  }
}
puts "macro_snap: $moved macros moved onto the M4 and M5 tracks"
