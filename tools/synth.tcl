# =============================================================================
# synth.tcl : gatesyn synthesis of one build, ASAP7 RVT slow corner
# =============================================================================
# Settings come from the environment set by tools/synth.

set top     $::env(SYN_TOP)
set out     $::env(SYN_OUT)
set sdc     $::env(SYN_SDC)
set files   $::env(SYN_FILES)
set params  $::env(SYN_PARAMS)
set defines $::env(SYN_DEFINES)
set libs    $::env(SYN_LIBS)
set incdirs $::env(SYN_INCLUDES)

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set read_args [list -top $top]
foreach dir $incdirs { lappend read_args -include $dir }
foreach define $defines { lappend read_args -define $define }
foreach param $params { lappend read_args -parameter $param }
read_rtl {*}$read_args {*}$files

# Registers keep their polarity so the equivalence check can pair them.
set_design_rules -same_polarity
read_sdc $sdc

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
set_thread_count $::env(SYN_THREADS)
if {[info exists ::env(SYN_STAGES)]} {
  synthesize -stages $::env(SYN_STAGES)
} else {
  synthesize
}
write_verilog -noattr $out/synth.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
puts "--- report cells"
stat -flat
puts "--- report memories"
report_memories
puts "--- report endpoints"
report_checks -path_count 20 -format end
foreach unit $::env(SYN_UNITS) {
  puts "--- report unit $unit"
  report_checks -to "$unit.*" -path_count 1 -format end
}
puts "--- report paths"
report_checks -path_count 10
puts "--- report estimate"
report_estimate -path_count 4
puts "--- report worst slack"
report_worst_slack -max
puts "--- report end"
