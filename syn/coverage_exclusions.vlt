// =============================================================================
// coverage_exclusions.vlt : coverage exclusions, each with its reason
// =============================================================================
`verilator_config

// Same-address read and write poisons the read data in simulation only, and
// every caller forwards around it
coverage_off -file "*rtl/ick_ram_1r1w.v" -lines 93
