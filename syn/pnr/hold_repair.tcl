# Hold repair again after the clock tree, with room for more buffers
#
# The flow's own hold repair stops at 20% new buffers. On the large tad_acc
# it reaches that cap after the clock tree and again after global routing,
# with inputs short at WC, where the port clock's one latency over both
# corners makes them look early, and register file write data and outputs
# short at BC. We repair hold once more here with a cap of 50%, so the repair
# after global routing only has the routes' changes to mend.

set hold_margin 0
if { [info exists ::env(HOLD_SLACK_MARGIN)] } {
  set hold_margin $::env(HOLD_SLACK_MARGIN)
}

estimate_parasitics -placement
repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 50 -verbose
detailed_placement
check_placement -verbose
estimate_parasitics -placement
