// Lint waivers
`verilator_config

// The assertion macros use rst_ni in disable iff, which Verilator counts as a synchronous use of the
// asynchronous reset. Assertions are not synthesized, so the mixed use never reaches a flop.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The synchronized reset drives the flops' asynchronous resets and the assertions' disable iff
lint_off -rule SYNCASYNCNET -file "*" -match "*u_reset.sync_q*"

// The package holds the block's shared constants, and no single unit uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lk_pkg.sv"
