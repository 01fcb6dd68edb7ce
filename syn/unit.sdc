# =============================================================================
# unit.sdc : clocks and port timing for one unit built alone
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks (ps)
# -----------------------------------------------------------------------------
create_clock -name clk -period 2500 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period 2500 [get_ports pclk]
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] 2500
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] 2500
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# Unit ports face other units, so a fifth of the period is left on each side
# for the logic beyond them.
set_input_delay  -max 500 -clock clk [all_inputs]
set_input_delay  -min 0   -clock clk [all_inputs]
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 0   -clock clk [all_outputs]

# rst_n comes from a register of the top level, so it is timed like the
# other inputs.
