// =============================================================================
// coverage_exclusions.vlt : coverage exclusions, each with its reason
// =============================================================================
`verilator_config

// No line or branch of rtl/ is excluded. The lines left uncovered are listed
// by the coverage run.

// Testbenches, checkers, reference models and the macro model are not
// instrumented, because only rtl/ is reported.
coverage_off -file "dv/*"
coverage_off -file "syn/*"
