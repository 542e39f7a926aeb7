// ============================================================================
// verilator_waivers.vlt : reasoned lint waivers for the shipped builds
// ============================================================================

`verilator_config
