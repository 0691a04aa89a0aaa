// ============================================================================
// lint.vlt : lint waivers of the RTL
// ============================================================================

`verilator_config

// Each waiver names its file and lines and is preceded by its reason.
