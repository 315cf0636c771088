# Synthesis and timing report

# Read the options
set options [dict create \
  -top ctr_top -list rtl/ctr.f -sdc syn/ctr.sdc -out build/synth \
  -libs {} -macro_libs {} -lefs {} -dont_use {} -params {} -defines {} \
  -threads 1 -effort medium -paths 5 -memory_limit 4096 -reset rst_ni \
  -figures {} -stages {} -same_polarity 0 -reference {} -fail_on_slack 1 -keep {} -cache {}]
foreach {name value} $argv {
  if {![dict exists $options $name]} {
    puts stderr "synth: unknown option $name"
    exit 2
  }
  dict set options $name $value
}
set top [dict get $options -top]
set out [dict get $options -out]
set path_limit [dict get $options -paths]
file mkdir $out

# Report progress as the run goes
proc progress {text} {
  puts "synth: $text"
  flush stdout
}

# Read the file list
proc read_list {path} {
  set files {}
  set includes {}
  set defines {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {[string match +incdir+* $word]} {
        lappend includes {*}[lrange [split $word +] 2 end]
      } elseif {[string match +define+* $word]} {
        lappend defines {*}[lrange [split $word +] 2 end]
      } elseif {$word eq "-f"} {
        error "nested file lists are not read: $path"
      } else {
        lappend files $word
      }
    }
  }
  close $handle
  return [list $files $includes $defines]
}

lassign [read_list [dict get $options -list]] files includes defines
set read_options [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach define [concat $defines [dict get $options -defines]] {
  lappend read_options -define $define
}
foreach param [dict get $options -params] {
  lappend read_options -parameter $param
}

# Read libraries, cells first so that they set the units
progress "reading [llength [dict get $options -libs]] cell and [llength [dict get $options -macro_libs]] macro libraries"
read_liberty -dont_use [dict get $options -dont_use] [dict get $options -libs]
if {[llength [dict get $options -macro_libs]]} {
  read_liberty [dict get $options -macro_libs]
}
read_lef [dict get $options -lefs]
if {[llength [dict get $options -figures]]} {
  set_layout_estimate -figures [dict get $options -figures]
}

# Read the design and constraints
progress "reading $top from [llength $files] files, parameters [dict get $options -params]"
read_rtl {*}$read_options {*}$files

# Build each kept unit alone with the times at its ports, then time the whole
set kept [dict get $options -keep]
if {[llength $kept]} {
  progress "keeping [llength $kept] units with their ports: $kept"
  set_keep_hierarchy -ports {*}$kept
}

# Reuse the steps of unchanged modules from earlier runs
# The netlist is the same with and without the cache, so it only saves time.
if {[dict get $options -cache] ne {}} {
  file mkdir [dict get $options -cache]
  set_build_cache [dict get $options -cache]
}
if {[dict get $options -same_polarity]} {
  set_design_rules -same_polarity
}
set_memory_limit [dict get $options -memory_limit]
set_reset_inputs [dict get $options -reset]
read_sdc [dict get $options -sdc]
set_thread_count [dict get $options -threads]

# Keep the inner stages and the reference for the equivalence check
set build_options [list -effort [dict get $options -effort]]
if {[dict get $options -stages] ne {}} {
  lappend build_options -stages [dict get $options -stages]
}
if {[dict get $options -reference] ne {}} {
  progress "writing the reference [dict get $options -reference]"
  write_reference -findings [dict get $options -reference].found [dict get $options -reference]
}

# Build
set start [clock seconds]
progress "synthesizing $top at effort [dict get $options -effort]"
synthesize {*}$build_options
set minutes [format %.1f [expr {([clock seconds] - $start) / 60.0}]]
progress "synthesized in $minutes min"

# Write netlist and full reports
write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10000000 -format end > $out/endpoints.txt
if {[llength $kept]} {
  report_borders > $out/borders.txt
}
if {[dict get $options -cache] ne {}} {
  report_cache > $out/cache.txt
}

# Name the unit of an end point by its first instance
proc unit_of {name} {
  if {[regexp {^([^./]+)[./].*/} $name -> unit]} {
    return $unit
  }
  return "(top)"
}

# Group end points by unit, worst first
set groups [dict create]
set endpoints 0
set handle [open $out/endpoints.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Endpoint (\S+), slack ([-+.0-9eE]+)} $line -> end slack]} {
    dict lappend groups [unit_of $end] [list $end $slack]
    incr endpoints
  }
}
close $handle

# Trace the worst paths of each unit in one search
set targets {}
foreach unit [dict keys $groups] {
  foreach item [lrange [dict get $groups $unit] 0 [expr {$path_limit - 1}]] {
    set end [lindex $item 0]
    if {[string first / $end] >= 0} {
      lappend targets {*}[get_pins $end]
    } else {
      lappend targets {*}[get_ports $end]
    }
  }
}
report_checks -path_count [llength $targets] -to $targets > $out/worst_paths.txt

# Read start and logic depth of each traced path
set traced [dict create]
set handle [open $out/worst_paths.txt r]
set end {}
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Endpoint (\S+), slack} $line -> end]} {
    dict set traced $end [dict create start {} depth 0 first {}]
  } elseif {$end eq {}} {
    continue
  } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
    dict set traced $end start $start
  } elseif {[regexp {\s(\S+) -> \S+ \(} $line -> pin]} {
    if {[dict get $traced $end first] eq {}} {
      dict set traced $end first $pin
    }
    dict set traced $end depth [expr {[dict get $traced $end depth] + 1}]
  }
}
close $handle

# Leave the launching register out of the logic depth
dict for {end path} $traced {
  if {[regexp {/(CLK|clk|rclk|wclk)$} [dict get $path first]]} {
    dict set traced $end depth [expr {[dict get $path depth] - 1}]
  }
}

# Collect the totals
set handle [open $out/results.txt r]
set results [read $handle]
close $handle
regexp -line {^cells (\d+)} $results -> cells
regexp -line {^area (\S+)} $results -> area
set area [format %.1f $area]
set macros [llength [get_cells -filter {is_macro==true} *]]
set worst [worst_slack -max]
set total [total_negative_slack -max]

# Find the worst slack under the layout estimate
set estimated {}
set handle [open $out/estimate.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^Path from .* slack (\S+)$} $line -> slack]} {
    if {$estimated eq {} || $slack < $estimated} {
      set estimated $slack
    }
  }
}
close $handle

# List arrays that became flops although they should be macros
set large {}
set handle [open $out/memories.txt r]
foreach line [split [read $handle] "\n"] {
  if {[regexp {^\S+ (\S+): .* = (\d+) bits} $line -> memory bits] && $bits > 4096} {
    lappend large "$memory ($bits bits)"
  }
}
close $handle
if {![llength $large]} {
  set large none
}

# Write the summary
set handle [open $out/report.txt w]
puts $handle "Synthesis of $top"
puts $handle ""
puts $handle [format "%-28s %s" "parameters" [dict get $options -params]]
puts $handle [format "%-28s %s" "constraints" [dict get $options -sdc]]
if {[llength $kept]} {
  puts $handle [format "%-28s %s" "built alone and kept" $kept]
}
puts $handle [format "%-28s %.1f ps" "worst setup slack" $worst]
if {$estimated ne {}} {
  puts $handle [format "%-28s %.1f ps" "  with the layout estimate" $estimated]
}
puts $handle [format "%-28s %.1f ps" "total negative slack" $total]
puts $handle [format "%-28s %d" "cells" $cells]
puts $handle [format "%-28s %s um^2" "cell and macro area" $area]
puts $handle [format "%-28s %d" "macros" $macros]
puts $handle [format "%-28s %s" "flop arrays over 4096 bits" [join $large ", "]]
puts $handle [format "%-28s %s min" "run time" $minutes]
puts $handle ""
puts $handle "Worst paths by unit of the end point, over all $endpoints end points"
puts $handle ""
puts $handle [format "%-16s %9s %8s" unit "worst ps" failing]
foreach unit [lsort [dict keys $groups]] {
  set failing 0
  foreach item [dict get $groups $unit] {
    if {[lindex $item 1] < 0} {
      incr failing
    }
  }
  puts $handle [format "%-16s %9.1f %8d" $unit [lindex [dict get $groups $unit] 0 1] $failing]
}
foreach unit [lsort [dict keys $groups]] {
  puts $handle ""
  puts $handle $unit
  puts $handle [format "  %9s %5s  %s" "slack ps" depth "start -> end"]
  foreach item [lrange [dict get $groups $unit] 0 [expr {$path_limit - 1}]] {
    lassign $item end slack
    set start ?
    set depth ?
    if {[dict exists $traced $end]} {
      set start [dict get $traced $end start]
      set depth [dict get $traced $end depth]
    }
    puts $handle [format "  %9.1f %5s  %s -> %s" $slack $depth $start $end]
  }
}
close $handle

# Fail on negative setup slack, after the reports are written
progress "worst setup slack [format %.1f $worst] ps, $cells cells, $macros macros, area $area um^2"
progress "report in $out/report.txt"
if {$worst < 0 && [dict get $options -fail_on_slack]} {
  progress "FAIL: setup slack is negative"
  exit 1
} elseif {$worst < 0} {
  progress "setup slack is negative before layout, left to the layout's timing"
  exit 0
}
progress "PASS: setup met"
