# One timing mode for each corner
#
# The port clock follows the clock tree, but with both corners in one mode it
# has one latency for both. We give every corner a mode and a scene of its own
# with the same constraints, so its port clock takes the latency of that
# corner's tree alone. The flow's own scenes cannot be removed, so they are
# left in a mode with no constraints, where nothing is timed. Scenes are
# looked up by name from here on, and the name finds the newer scene.

set mode_constraints [file join $::env(RESULTS_DIR) corner_modes.sdc]
write_sdc -no_timestamp $mode_constraints

set_mode unconstrained

foreach corner $::env(CORNERS) {
  set_mode $corner
  read_sdc -mode $corner $mode_constraints
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

puts "Timing modes: [join [lmap mode [get_modes *] { get_full_name $mode }]]"
