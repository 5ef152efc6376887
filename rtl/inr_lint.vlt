`verilator_config
// ==============================================================================
// inr_lint.vlt : Verilator lint waivers, each with its reason
// ==============================================================================

// The package serves every unit, so a build of one unit leaves some of its
// constants unused
lint_off -rule UNUSEDPARAM -file "*inr_pkg.sv"
