# Cetara-NAV timing constraints

# Clock, in picoseconds as the ASAP7 libraries are
set clock_period 2222
create_clock -name clk -period $clock_period [get_ports clk_i]

# Clock at the neighbouring registers
# Port delays are measured from the clock as it reaches the registers on the
# other side of the port, which sit at the end of the same balanced tree as
# the unit's own registers. The ports therefore refer to clk_ports, the clock
# taken at the clock pin of one of the unit's own registers, whose latency is
# the insertion delay of the unit's tree at every corner. A fixed latency
# holds for one unit at one corner only. The 140 ps taken from the DMA's tree
# lay 200 to 460 ps short of the window memory's tree at the slow corner
# (339.8 to 600.3 ps), and the DMA's own tree is about 40% faster at the fast
# corner, so the inputs of one and the outputs of the other took hold buffers
# that the whole chip does not need. Until the tree is built both clocks
# carry the DMA's insertion delay as ideal latency, so that synthesis and
# placement see ports and registers about as the tree will.
set tree_latency 140
set_clock_latency $tree_latency [get_clocks clk]
if {[catch {all_registers -clock_pins -edge_triggered} reference_pins]} {
  set reference_pins {}
}
if {[llength $reference_pins] > 0} {
  create_generated_clock -name clk_ports -source [get_ports clk_i] -master_clock clk \
    -divide_by 1 -add [lindex $reference_pins 0]
  set_clock_latency $tree_latency [get_clocks clk_ports]
} else {
  # Take a virtual clock with the same latency where a tool finds no register
  # pins
  create_clock -name clk_ports -period $clock_period
  set_clock_latency -source $tree_latency [get_clocks clk_ports]
}
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

# Port budgets, separate for setup and hold
set input_max 600
set input_min 50
set output_max 600
set output_min 50

# Data inputs only: pps_i is asynchronous and enters through the
# synchronizer wrapper, and the reset is set apart below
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

# Reset release
# The integrator releases rst_ni from a register on clk_i, so it takes the
# budget of a data input. Its paths are cut while the reset net is
# unbuffered, before placement. The layout's step after the clock tree
# removes the cut (unset_path_exceptions), so recovery, removal and the
# reset's data paths are timed from there to the final report.
set_input_delay -max $input_max -clock clk_ports [get_ports rst_ni]
set_input_delay -min $input_min -clock clk_ports [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# The synchronizer's first flop samples pps_i at any time. Units built on
# their own have no pps_i, so the exception is set only where the port exists.
if {[llength [get_ports -quiet pps_i]] > 0} {
  set_false_path -from [get_ports pps_i]
}
