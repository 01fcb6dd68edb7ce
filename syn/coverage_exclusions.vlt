// =============================================================================
// coverage_exclusions.vlt : coverage exclusions, each with its reason
// =============================================================================
`verilator_config

// No line or branch of rtl/ is excluded. The lines left uncovered are listed
// by the coverage run.
