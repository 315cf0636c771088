# Register file array

# The register files have all their signal pins on one edge. Left to the
# macro placer, they were packed with pin edges facing other macros and with
# edges off the routing grid, and the router could not reach the pins. They
# are placed here instead in columns above and below a band of logic across
# the middle of the core. Every macro faces its pins left into a channel of
# its own, and its pin edge keeps one offset from the M3 and M4 grids.
#
# MACRO_ARRAY gives the macros per column above and below the band and the
# channel width in microns. Macros go in name order, so each column holds the
# banks of one memory, nearest the band first.
lassign $::env(MACRO_ARRAY) half_rows channel

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]

# Collect the macros in name order
set names {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend names [$inst getName]
  }
}
set names [lsort -dictionary $names]
set count [llength $names]
set per_column [expr {2 * $half_rows}]
set columns [expr {($count + $per_column - 1) / $per_column}]

# Step the columns by a multiple of 0.432 um, which the site, M3, M4 and M5
# grids all divide
set master [[$block findInst [lindex $names 0]] getMaster]
set width [$master getWidth]
set height [$master getHeight]
set grid [expr {round(0.432 * $dbu)}]
set pitch_x [expr {(($width + round($channel * $dbu) + $grid - 1) / $grid) * $grid}]

# Put the pins' inner ends 1 nm short of an M3 track, an offset at which the
# macro placer's layout left few violations at a macro, and each row on a
# 2.16 um step of the rows and supply stripes
set track [expr {round(0.036 * $dbu)}]
set offset [expr {round(0.020 * $dbu)}]
set x0 [expr {[$core xMin] + round($channel * $dbu)}]
set x0 [expr {(($x0 - $offset + $track - 1) / $track) * $track + $offset}]
set step [expr {round(2.16 * $dbu)}]
set pitch_y [expr {(($height + $step - 1) / $step) * $step}]
set bottom_top [expr {(([$core yMin] + $step - 1) / $step) * $step + $half_rows * $pitch_y}]
set top_base [expr {(([$core yMax] - $half_rows * $pitch_y) / $step) * $step}]
if {$x0 + ($columns - 1) * $pitch_x + $width > [$core xMax] || $top_base < $bottom_top} {
  error "macro array: $columns columns of $per_column macros do not fit the core"
}

# Fill each column from the band outwards, below it and then above it
set placed 0
foreach name $names {
  set column [expr {$placed / $per_column}]
  set slot [expr {$placed % $per_column}]
  set x [expr {$x0 + $column * $pitch_x}]
  if {$slot < $half_rows} {
    set y [expr {$bottom_top - ($slot + 1) * $pitch_y + ($pitch_y - $height)}]
  } else {
    set y [expr {$top_base + ($slot - $half_rows) * $pitch_y}]
  }
  set inst [$block findInst $name]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
  incr placed
}
puts "macro array: $placed macros in $columns columns, band from\
  [expr {$bottom_top / double($dbu)}] to [expr {$top_base / double($dbu)}] um"
