// ============================================================================
// lint.vlt : lint waivers for the unit lint run
// ============================================================================
`verilator_config
// The shared package carries constants for every unit, most of them unused by this one
lint_off -rule UNUSEDPARAM -file "*lnt_prach_pkg.sv"
