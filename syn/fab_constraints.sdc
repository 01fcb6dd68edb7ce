# =============================================================================
# fab_constraints.sdc : clocks and port timing of ick_fab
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
# link_up is a level, but it is sampled on clk like every other core input.
set core_inputs  [get_ports {rst_n s_tx_valid* s_tx_dest* s_tx_eop* s_tx_data* s_backlog_valid s_backlog_dest* s_backlog_cells* m_link_ready* link_up* s_link_valid* s_link_word* s_link_error* m_rx_ready*}]
set core_outputs [get_ports {s_tx_ready* m_credit* m_dest_up* m_link_valid* m_link_word* s_link_ready* m_rx_valid* m_rx_src* m_rx_eop* m_rx_data*}]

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
# rst_n and presetn are registered on entry and take the port delays above,
# so every reset path inside the block is timed and needs no exception.

# -----------------------------------------------------------------------------
# Port loads
# -----------------------------------------------------------------------------
set_load 2 [all_outputs]
