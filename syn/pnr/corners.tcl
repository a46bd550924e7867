# Worst setup and hold slack of each corner apart, since the final report
# gives only the worst path over both

set corner_file [open [file join $::env(REPORTS_DIR) 6_corners.rpt] w]

foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set worst [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    set failing [find_timing_paths -path_delay $delay -corner $corner -slack_max 0.0 \
      -group_path_count 1000000 -endpoint_path_count 1]
    if { [llength $worst] == 0 } {
      puts $corner_file "corner $corner $check none"
      continue
    }
    # one path per group, so the worst is the least of them
    set slack [get_property [lindex $worst 0] slack]
    foreach path $worst {
      set slack [expr { min($slack, [get_property $path slack]) }]
    }
    puts $corner_file [format "corner %s %s %.1f failing %d" $corner $check $slack [llength $failing]]
  }
}

close $corner_file
