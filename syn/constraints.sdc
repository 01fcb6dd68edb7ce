# =============================================================================
# constraints.sdc : clocks and port timing of ick_tm
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks (ps)
# -----------------------------------------------------------------------------
set core_period 2500
set apb_period  2500

create_clock -name clk  -period $core_period [get_ports clk]
create_clock -name pclk -period $apb_period  [get_ports pclk]

set_clock_uncertainty 50 [get_clocks clk]
set_clock_uncertainty 50 [get_clocks pclk]

# The clocks are unrelated. Every crossing passes the APB slave's handshake,
# whose payload must arrive within one period of its destination clock, so
# the data path alone is bounded by that period and hold is not timed.
set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk]  $core_period
set_max_delay -ignore_clock_latency -from [get_clocks clk]  -to [get_clocks pclk] $apb_period
set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk]  -to [get_clocks pclk]

# -----------------------------------------------------------------------------
# Core ports
# -----------------------------------------------------------------------------
set core_inputs  [get_ports {rst_n s_enq_valid* s_enq_tag* s_enq_length* s_enq_dest* s_enq_class* s_enq_src_port* s_enq_src_prio* m_grant_ready* s_credit*}]
set core_outputs [get_ports {s_enq_ready* m_dec_* m_grant_valid* m_grant_tag* m_grant_cell* m_grant_first* m_grant_last* m_deq_* m_pause*}]

set_input_delay  -max 500 -clock clk $core_inputs
set_input_delay  -min 50  -clock clk $core_inputs
set_output_delay -max 500 -clock clk $core_outputs
set_output_delay -min 50  -clock clk $core_outputs

# -----------------------------------------------------------------------------
# APB ports
# -----------------------------------------------------------------------------
set apb_inputs  [get_ports {presetn s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr* s_apb_pwdata* s_apb_pstrb* s_apb_pprot*}]
set apb_outputs [get_ports {s_apb_prdata* s_apb_pready s_apb_pslverr}]

set_input_delay  -max 750  -clock pclk $apb_inputs
set_input_delay  -min 50   -clock pclk $apb_inputs
set_output_delay -max 750  -clock pclk $apb_outputs
set_output_delay -min 50   -clock pclk $apb_outputs

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# rst_n and presetn are registered on entry, so they take the port delays
# above and every reset path inside the block is timed. No reset exception is
# needed, because synthesis already counts the buffer trees of the copies.

# -----------------------------------------------------------------------------
# Port loads
# -----------------------------------------------------------------------------
set_load 2 [all_outputs]
