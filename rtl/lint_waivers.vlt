// ============================================================================
// lint_waivers.vlt
// Lint waivers for Verilator, each with its reason
// ============================================================================

`verilator_config
