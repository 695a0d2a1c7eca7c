// Lint waivers
`verilator_config

// The assertion macros use rst_ni in disable iff, which Verilator counts as a synchronous use of the
// asynchronous reset. Assertions are not synthesized, so the mixed use never reaches a flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"
