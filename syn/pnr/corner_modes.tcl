# A timing mode for each corner, with the constraints the step has read

set mode_constraints [file join $::env(RESULTS_DIR) corner_modes.sdc]
write_sdc -no_timestamp $mode_constraints

# No command removes the flow's own scenes, so they stay behind in a mode
# without constraints, where nothing is timed. A scene name finds the newer
# scene, so reports by corner read the modes below.
set_mode unconstrained

foreach corner $::env(CORNERS) {
  set_mode $corner
  read_sdc -mode $corner $mode_constraints
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

puts "Timing modes: [join [lmap mode [get_modes *] { get_full_name $mode }]]"
