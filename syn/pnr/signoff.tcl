# Unit sign-off figures

set report_path $::env(REPORTS_DIR)/signoff.rpt
set block [ord::get_db_block]

# Count cells, macros and hold buffers, leaving out fillers, taps and decaps
set cells 0
set macros 0
set hold_buffers 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[string match hold* [$inst getName]]} {
    incr hold_buffers
  }
  if {[$master isBlock]} {
    incr macros
    incr cells
  } elseif {![string match -nocase {*FILLER*} [$master getName]] &&
            ![string match -nocase {*DECAP*} [$master getName]] &&
            ![string match -nocase {*TAPCELL*} [$master getName]]} {
    incr cells
  }
}

# Count signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Count the router's remaining violations
set drc_path $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_path]} {
  set drc missing
} else {
  set drc 0
  set handle [open $drc_path r]
  foreach line [split [read $handle] "\n"] {
    if {[string match {violation type:*} [string trim $line]]} {
      incr drc
    }
  }
  close $handle
}

# Write the totals
set handle [open $report_path w]
puts $handle "unit $::env(DESIGN_NAME)"
puts $handle "cells $cells"
puts $handle "macros $macros"
puts $handle "hold_buffers $hold_buffers"
puts $handle "nets $nets"
puts $handle "unrouted $unrouted"
puts $handle "drc $drc"
close $handle

# Append area and the worst slack at each corner
report_design_area >> $report_path
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set handle [open $report_path a]
    puts $handle "corner $corner $kind"
    close $handle
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 1 >> $report_path
  }
}

# Keep the worst paths of each corner for the notes
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end \
    > $::env(REPORTS_DIR)/signoff_${corner}_setup.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end \
    > $::env(REPORTS_DIR)/signoff_${corner}_hold.rpt
  report_checks -path_delay max -corner $corner -fields {slew cap fanout} \
    > $::env(REPORTS_DIR)/signoff_${corner}_setup_path.rpt
}
