# Worst slack of each check at each corner apart, since the final report
# gives only the worst path over both. Recovery and removal are the setup and
# hold checks at the asynchronous clears, which the timer keeps in a path
# group of their own, so they are reported apart from the data paths.

set corner_file [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]
puts $corner_file "recovery and removal checks $::sta_recovery_removal_checks_enabled"

set async_groups {asynchronous}
set data_groups {}
foreach group [sta::path_group_names] {
  if { $group ni {asynchronous unconstrained} } {
    lappend data_groups $group
  }
}

foreach corner $::env(CORNERS) {
  foreach {delay check groups} [list max setup $data_groups min hold $data_groups \
                                  max recovery $async_groups min removal $async_groups] {
    set worst [find_timing_paths -path_delay $delay -corner $corner -path_group $groups \
      -group_path_count 1]
    if { [llength $worst] == 0 } {
      puts $corner_file "corner $corner $check none"
      continue
    }
    set failing [find_timing_paths -path_delay $delay -corner $corner -path_group $groups \
      -slack_max 0.0 -group_path_count 1000000 -endpoint_path_count 1]
    # one path per group, so the worst is the least of them
    set slack [get_property [lindex $worst 0] slack]
    foreach path $worst {
      set slack [expr { min($slack, [get_property $path slack]) }]
    }
    puts $corner_file [format "corner %s %s %.1f failing %d" $corner $check $slack [llength $failing]]
  }
}

close $corner_file

# Hold paths and failing hold ends of each corner
set hold_file [file join $::env(REPORTS_DIR) 6_hold_paths.rpt]
set hold_channel [open $hold_file w]

proc end_kind { pin } {
  if { [get_property $pin is_port] } {
    return port
  }
  set master [get_property [get_cells -of_objects $pin] ref_name]
  if { [string match fake* $master] } {
    return "macro [get_property $pin lib_pin_name]"
  }
  return "register [get_property $pin lib_pin_name]"
}

foreach corner $::env(CORNERS) {
  set failing [find_timing_paths -path_delay min -corner $corner -slack_max 0.0 \
    -group_path_count 1000000 -endpoint_path_count 1]
  set kinds [dict create]
  foreach path $failing {
    set kind "[end_kind [get_property $path endpoint]] from [end_kind [get_property $path startpoint]]"
    dict incr kinds $kind
  }
  puts $hold_channel "corner $corner hold failing [llength $failing]"
  dict for {kind count} $kinds {
    puts $hold_channel "  $count to $kind"
  }
}
close $hold_channel

foreach corner $::env(CORNERS) {
  report_checks -path_delay min -corner $corner -group_path_count 3 -endpoint_path_count 1 \
    -format full_clock_expanded -fields {slew cap fanout} -digits 1 >> $hold_file
}

# Paths from an input straight to an output see both latencies of the port
# clock, so the worst of them at each corner is written out as well
foreach corner $::env(CORNERS) {
  report_checks -path_delay min -corner $corner -from [all_inputs -no_clocks] -to [all_outputs] \
    -group_path_count 1 -endpoint_path_count 1 -format full_clock_expanded -fields {slew cap fanout} \
    -digits 1 >> $hold_file
}

# Worst recovery and removal path of each corner
set reset_file [file join $::env(REPORTS_DIR) 6_reset_paths.rpt]
close [open $reset_file w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -path_group asynchronous \
      -group_path_count 1 -endpoint_path_count 1 -format full_clock_expanded \
      -fields {slew cap fanout} -digits 1 >> $reset_file
  }
}
