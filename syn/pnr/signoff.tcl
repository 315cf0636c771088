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

# Record the port delays of one set_input_delay or set_output_delay line
# Each port gets the halves (min or max, rise or fall) that the line sets.
proc record_port_delay {command args} {
  set halves {}
  set values {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set word [lindex $args $index]
    if {$word in {-clock -reference_pin}} {
      incr index
    } elseif {$word in {-min -max -rise -fall}} {
      lappend halves $word
    } elseif {[string is double -strict $word] || ![string match -* $word]} {
      lappend values $word
    }
  }
  set min_max [lsearch -all -inline -regexp $halves {^-(min|max)$}]
  if {$min_max eq {}} {
    set min_max {-min -max}
  }
  set rise_fall [lsearch -all -inline -regexp $halves {^-(rise|fall)$}]
  if {$rise_fall eq {}} {
    set rise_fall {-rise -fall}
  }
  foreach port [lindex $values end] {
    foreach limit $min_max {
      foreach edge $rise_fall {
        dict set ::port_delays $command $port "$limit $edge" 1
      }
    }
  }
}

# Read the port delays back from the constraints in force
# They are written out and run in a safe interpreter, so that a port with
# only one half of its delays is found with any timer, also one whose
# check_setup accepts a single delay as enough.
proc read_port_delays {} {
  set written $::env(REPORTS_DIR)/signoff_constraints.sdc
  write_sdc -no_timestamp $written
  set ::port_delays [dict create set_input_delay {} set_output_delay {}]
  set reader [interp create -safe]
  foreach command {set_input_delay set_output_delay} {
    interp alias $reader $command {} record_port_delay $command
  }
  $reader eval {
    proc get_ports args {
      return [lindex [lsearch -all -inline -not $args -*] end]
    }
    proc unknown args {}
  }
  set handle [open $written r]
  $reader eval [read $handle]
  close $handle
  interp delete $reader
}

# List the data ports of one direction that lack a max or a min delay
proc ports_without_delay {direction} {
  set clock_sources {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_sources [get_full_name $source]
    }
  }
  if {$direction eq "input"} {
    set ports [all_inputs]
    set command set_input_delay
  } else {
    set ports [all_outputs]
    set command set_output_delay
  }
  set missing {}
  foreach port $ports {
    set name [get_full_name $port]
    if {$name in $clock_sources} {
      continue
    }
    foreach half {{-max -rise} {-max -fall} {-min -rise} {-min -fall}} {
      if {![dict exists $::port_delays $command $name $half]} {
        lappend missing $name
        break
      }
    }
  }
  return $missing
}

# List what one check_setup option finds
# A line that is neither the count, a listed name nor a tool message makes
# the result unreadable, and the count is then written as such.
proc setup_check_offenders {option} {
  set listing $::env(REPORTS_DIR)/signoff_check_setup.txt
  check_setup -verbose $option > $listing
  set handle [open $listing r]
  set lines [split [read $handle] "\n"]
  close $handle
  file delete $listing
  set count 0
  set names {}
  foreach line $lines {
    if {[regexp {^Warning: There (?:is|are) ([0-9]+) } $line -> found]} {
      incr count $found
    } elseif {[regexp {^\s+(\S+)$} $line -> name]} {
      lappend names $name
    } elseif {[string trim $line] ne "" && ![regexp {^\[(INFO|WARNING) } $line]} {
      error "check_setup $option: cannot read: $line"
    }
  }
  if {$count != [llength $names]} {
    error "check_setup $option: $count found but [llength $names] listed"
  }
  return $names
}

# Find the ports, end points and registers that are not timed
# The constraints hold for both corners alike, so each count is taken once.
# Ports are taken from the written constraints and from check_setup together.
set untimed [dict create]
set unreadable {}
set delays_read [expr {![catch read_port_delays message]}]
if {!$delays_read} {
  puts "signoff: constraints: $message"
}
foreach {label direction option} {
  inputs_without_delay input -no_input_delay
  outputs_without_delay output -no_output_delay
} {
  if {!$delays_read || [catch {
    set names [lsort -unique [concat [ports_without_delay $direction] \
                                [setup_check_offenders $option]]]
  } message]} {
    puts "signoff: $label: $message"
    lappend unreadable $label
    set names {}
  }
  dict set untimed $label $names
}
foreach {label option} {
  unconstrained_endpoints -unconstrained_endpoints
  unclocked_registers -no_clock
} {
  if {[catch {setup_check_offenders $option} names]} {
    puts "signoff: $label: $names"
    lappend unreadable $label
    set names {}
  }
  dict set untimed $label $names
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
dict for {label names} $untimed {
  if {$label in $unreadable} {
    puts $handle "$label unreadable"
  } else {
    puts $handle "$label [llength $names]"
  }
}
close $handle

# Name the first untimed ports, end points and registers of each kind
set handle [open $::env(REPORTS_DIR)/signoff_untimed.rpt w]
dict for {label names} $untimed {
  if {$label in $unreadable} {
    puts $handle "$label: not read, see the final report log"
    continue
  }
  puts $handle "$label: [llength $names]"
  foreach name [lrange $names 0 19] {
    puts $handle "  $name"
  }
  if {[llength $names] > 20} {
    puts $handle "  and [expr {[llength $names] - 20}] more"
  }
}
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
