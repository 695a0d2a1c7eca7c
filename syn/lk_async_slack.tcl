# Recovery and removal summary

# Write the worst recovery and removal slack of a corner, or none where the unit has no asynchronous clear
proc lk_async_slack {summary corner} {
  foreach {check flag} {recovery max removal min} {
    set paths [find_timing_paths -path_delay $flag -path_group asynchronous -scenes $corner \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $summary "corner $corner $check none"
    } else {
      puts $summary "corner $corner $check wns [get_property [lindex $paths 0] slack]"
    }
  }
}
