// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================
`verilator_config

// Every unit takes the whole shared parameter list and uses part of it
lint_off -rule UNUSEDPARAM
