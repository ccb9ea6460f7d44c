`verilator_config
// ============================================================================
// verilator.vlt : lint waivers, each with its reason
// ============================================================================
