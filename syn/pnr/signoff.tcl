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
# Setup and hold are taken over the clocks' path groups, recovery and removal
# over the group of asynchronous checks. A section without a slack line
# means no such check was timed, which the layout check fails.
set ::sta_recovery_removal_checks_enabled 1
set clock_groups {}
foreach clock [all_clocks] {
  lappend clock_groups [get_name $clock]
}
report_design_area >> $report_path
foreach corner $::env(CORNERS) {
  foreach {kind delay groups} [list setup max $clock_groups hold min $clock_groups \
                                 recovery max asynchronous removal min asynchronous] {
    set handle [open $report_path a]
    puts $handle "corner $corner $kind"
    close $handle
    report_checks -path_delay $delay -corner $corner -path_group $groups -format slack_only \
      -digits 1 >> $report_path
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

  # Show the reset's timed paths: recovery, removal and any data path
  report_checks -from [get_ports rst_ni] -path_delay min_max -corner $corner \
    -group_path_count 3 -format end > $::env(REPORTS_DIR)/signoff_${corner}_reset.rpt
  report_checks -from [get_ports rst_ni] -path_delay min_max -corner $corner \
    -fields {slew cap fanout} >> $::env(REPORTS_DIR)/signoff_${corner}_reset.rpt
}
