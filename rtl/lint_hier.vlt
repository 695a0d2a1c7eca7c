// Lint waivers for hierarchical runs
`verilator_config

// Each pseudo-channel is linted on its own, where the constants of the other units' packages go unused.
// The flat lint of the reduced build still reports a package constant that nothing uses.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The stub that stands in for a pseudo-channel in the top-level run ties its outputs to all of its inputs,
// so paths through the PC look circular there. The flat lint of the reduced build checks the real paths.
lint_off -rule UNOPTFLAT -file "*/Vlk_pc/lk_pc.sv"
// The loop can also be reported under the switch's pop, which comes from the grants of the same cycle.
// The PC's rsp_avail_o is a register, so the loop exists only through the stub.
lint_off -rule UNOPTFLAT -file "*rtl/top/lk_hbmc.sv" -match "*'lk_hbmc.pc_rsp_pop'*"
