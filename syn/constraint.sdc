# Lockhart-HBMC timing constraints

# Clock of 480 MHz in picoseconds
# A unit without a clock port is timed against a virtual clock, so that its ports keep the same budget.
set clk_period 2083
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk_i -period $clk_period [get_ports clk_i]
} else {
  create_clock -name clk_i -period $clk_period
}

# Port budget
# Logic outside the block may use 30% of the period on the long path and none on the short path.
set io_max [expr {round($clk_period * 0.3)}]
set io_min 0
set_input_delay -max $io_max -clock clk_i [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_i [all_outputs]
set_output_delay -min $io_min -clock clk_i [all_outputs]

# Asynchronous reset
# The top's rst_ni asserts asynchronously and reaches only the clear of lk_sync_reset, so it has no timed
# relation to clk_i. Every unit below the top takes the synchronizer's output on its rst_ni, which is
# timed like any other input, with recovery and removal checks on each asynchronous clear.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "lk_hbmc"} {
  set_false_path -from [get_ports -quiet rst_ni]
}
