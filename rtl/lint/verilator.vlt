// ============================================================================
// rtl/lint/verilator.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Assertion disable iff clauses sample the asynchronous reset on the clock,
// which Verilator counts as a synchronous use of the reset
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*rst*'"

// Outputs that a parent does not need are left open with an explicit empty
// connection, which states the intent
lint_off -rule PINCONNECTEMPTY
