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
# rst_ni asserts asynchronously and is released through lk_sync_reset, so the port has no timed
# relation to clk_i. The synchronizer output is timed as a recovery and removal check.
set_false_path -from [get_ports -quiet rst_ni]
