# Clock tree hold repair

# Raise the hold repair's buffer limit from the resizer's 20% of the instances
rename repair_timing_helper lk_stock_repair_timing_helper
proc repair_timing_helper { args } {
  lk_stock_repair_timing_helper {*}$args -max_buffer_percent 100
}
