# Register file pin access

# The register files have signal pins 24 nm long on M4 at one edge, with
# their M4 supply stripes starting 48 nm inside. A wire that runs on past a
# pin, or drops to M5 on the edge, breaks the wide-metal spacing to those
# stripes or shorts to the next pin. Block M4 between the pins and the
# stripes, and M5 along that edge, so that the router reaches each pin by M4
# from outside the macro.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$tech getDbUnitsPerMicron]
set m4 [$tech findLayer M4]
set m5 [$tech findLayer M5]
set depth [expr {round(0.1 * $dbu)}]
set reach [expr {round(0.06 * $dbu)}]
set blocked 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile* [$master getName]]} {
    continue
  }
  set box [$inst getBBox]
  set left [$box xMin]
  set right [$box xMax]

  # Find the edge that carries the signal pins
  set pin_left 0
  set pin_right 0
  foreach iterm [$inst getITerms] {
    if {[$iterm getNet] eq "NULL" || [$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == $left} {
      incr pin_left
    } elseif {[$pin xMax] == $right} {
      incr pin_right
    }
  }
  if {$pin_left == 0 && $pin_right == 0} {
    continue
  }

  # Block the strip inside the pins and the M5 track over the edge. The M4
  # block starts 8 nm past the pin ends, because the router ends a wire on a
  # pin up to a grid step beyond it.
  set pin_length [expr {round(0.032 * $dbu)}]
  if {$pin_left >= $pin_right} {
    odb::dbObstruction_create $block $m4 [expr {$left + $pin_length}] [$box yMin] \
      [expr {$left + $depth}] [$box yMax]
    odb::dbObstruction_create $block $m5 [expr {$left - $reach}] [$box yMin] \
      [expr {$left + $depth}] [$box yMax]
  } else {
    odb::dbObstruction_create $block $m4 [expr {$right - $depth}] [$box yMin] \
      [expr {$right - $pin_length}] [$box yMax]
    odb::dbObstruction_create $block $m5 [expr {$right - $depth}] [$box yMin] \
      [expr {$right + $reach}] [$box yMax]
  }
  incr blocked
}
puts "macro access: blocked the pin edge of $blocked register files"
