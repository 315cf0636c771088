# Cetara-NAV timing constraints

# Clock, in picoseconds as the ASAP7 libraries are
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
set input_max 600
set input_min 50
set output_max 600
set output_min 50

# Data inputs only: the reset is unbuffered before placement, and pps_i is
# asynchronous and enters through the synchronizer wrapper
set data_inputs [list]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name ni {clk_i rst_ni pps_i}} {
    lappend data_inputs $port
  }
}
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The synchronizer's first flop samples pps_i at any time. Units built on
# their own have no pps_i, so the exception is set only where the port exists.
if {[llength [get_ports -quiet pps_i]] > 0} {
  set_false_path -from [get_ports pps_i]
}
