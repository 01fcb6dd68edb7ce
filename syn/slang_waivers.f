// =============================================================================
// slang_waivers.f : slang lint waivers, each with its reason
// =============================================================================

// Every unit takes the whole shared parameter list and uses part of it
-Wno-unused-parameter
