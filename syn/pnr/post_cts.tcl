# Steps after the clock tree

# Time the reset from here on
# The constraints cut the paths from rst_ni while its net is unbuffered. The
# placement repair has buffered it by now, so the cut is removed here. This
# stage writes the constraints without it, and routing and the final report
# read them, so recovery, removal and the reset's data paths stay timed.
set ::sta_recovery_removal_checks_enabled 1
unset_path_exceptions -from [get_ports rst_ni]
estimate_parasitics -placement
puts "post_cts: reset timed, recovery and removal before repair"
report_checks -path_delay min_max -path_group asynchronous -format slack_only

# Repair setup and recovery of the reset's paths
repair_timing -setup -setup_margin $::env(SETUP_SLACK_MARGIN) -verbose

# Repair hold, removal included, past the buffer limit
source [file join [file dirname [info script]] hold_repair.tcl]
