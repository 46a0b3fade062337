# Macro pin vias off the pins

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set microns [$block getDbUnitsPerMicron]
set close_pins [expr {4 * [[$tech findLayer M4] getPitch]}]

# The register files' pins are 144 nm apart, so vias dropped on the pins all
# stand on the M5 track at the pin edge. Where neighbouring pins climb to M6
# towards each other, their M5 line ends fall inside the end-of-line keep-out,
# and the router leaves them there. We obstruct V4 over every macro with pins
# that close, except for the supply, so that each pin leaves on M4 and takes
# its via in the channel, where the router can spread the vias over the M5
# tracks. The macro's M4 is obstructed past the pin strip, so no signal wire
# loses a via there.
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set centers {}
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin [$iterm getBBox]
      lappend centers [expr {([$pin yMin] + [$pin yMax]) / 2}]
    }
  }
  set centers [lsort -integer $centers]
  set gap ""
  foreach lower [lrange $centers 0 end-1] upper [lrange $centers 1 end] {
    if {$gap eq "" || $upper - $lower < $gap} {
      set gap [expr {$upper - $lower}]
    }
  }
  if {$gap eq "" || $gap >= $close_pins} {
    continue
  }

  set box [$inst getBBox]
  set region [lmap value [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] {
    expr {double($value) / $microns}
  }]
  create_obstruction -layer V4 -except_pg -region $region
  puts "macro [$inst getName] has V4 obstructed, pins $gap dbu apart"
}
