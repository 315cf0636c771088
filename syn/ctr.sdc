# Cetara-NAV timing constraints

# Clock, in picoseconds as the ASAP7 libraries are
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk_i]

# Clock at the neighbouring registers
# Port delays are measured from the clock as it reaches the registers on the
# other side of the port, which sit at the end of the same balanced tree, so
# they refer to a virtual clock whose source latency is the tree's insertion
# delay. Timed against the clock at the port instead, every input of a unit
# laid out alone missed hold by the tree's latency and took hold buffers that
# the whole chip does not need. The figure is the insertion delay of the DMA's
# tree at the slow corner (130 to 151 ps). It serves both corners, as the
# constraints hold one latency for all of them. Before the tree exists
# the ideal clock carries the same figure, so that synthesis and placement
# see ports and registers as the tree will.
set tree_latency 140
create_clock -name clk_ports -period $clock_period
set_clock_latency $tree_latency [get_clocks clk]
set_clock_latency -source $tree_latency [get_clocks clk_ports]
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# Port budgets, separate for setup and hold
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
set_input_delay -max $input_max -clock clk_ports $data_inputs
set_input_delay -min $input_min -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]

# The synchronizer's first flop samples pps_i at any time. Units built on
# their own have no pps_i, so the exception is set only where the port exists.
if {[llength [get_ports -quiet pps_i]] > 0} {
  set_false_path -from [get_ports pps_i]
}
