# Keep vias off the register file pins
#
# The fakeregfile pins are 24 nm squares on M4 at the macro edge, 24 nm from
# the macro's own 96 nm M4 power rails, while M4 needs 72 nm next to wide
# metal. A wire that runs onto a pin along its track is legal, but a via from
# M3 or M5 on or beside the pin is not, and the router takes that way in where
# it can. We block M3 and M5 in a strip along each pin edge, so every pin is
# entered along M4 from outside the macro.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set strip_out [ord::microns_to_dbu 0.2]
set strip_in [ord::microns_to_dbu 0.1]
set strips 0

foreach inst [$block getInsts] {
  if { ![string match fakeregfile_* [[$inst getMaster] getName]] } {
    continue
  }

  # The pins lie on the left edge of the master, and on the right once it is
  # mirrored about the vertical axis
  set box [$inst getBBox]
  switch [$inst getOrient] {
    R0 - MX {
      set x0 [expr { [$box xMin] - $strip_out }]
      set x1 [expr { [$box xMin] + $strip_in }]
    }
    MY - R180 {
      set x0 [expr { [$box xMax] - $strip_in }]
      set x1 [expr { [$box xMax] + $strip_out }]
    }
    default {
      error "[$inst getName]: orientation [$inst getOrient] puts the pins on a horizontal edge"
    }
  }

  foreach layer {M3 M5} {
    odb::dbObstruction_create $block [$tech findLayer $layer] $x0 [$box yMin] $x1 [$box yMax]
  }
  incr strips
}

puts "Register file pin edges kept free of M3 and M5: $strips"
