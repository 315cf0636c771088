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
set clock_uncertainty 50
set_clock_uncertainty $clock_uncertainty [get_clocks {clk clk_ports}]

# Port budgets between units
# A path between two units leaves one through an output port and enters the
# other through an input port, so the budgets of every boundary are set from
# one hand-over time. The driving unit must deliver by the hand-over time
# (output_max = period - uncertainty - time), and the receiving units assume
# arrival at the hand-over time plus the boundary wire (input_max = time +
# wire). The two sides therefore add up to one period less the uncertainty
# plus the wire. The wire allows for the route between the units' pins. The
# default time splits what it leaves of the period in halves.
set boundary_wire 150
set default_handover [expr {($clock_period - $clock_uncertainty - $boundary_wire) / 2}]

# Boundaries that the default does not fit, each with its hand-over time in
# ps, the driving unit's output and the receiving units' inputs. Where a
# unit passes a boundary on to another through logic alone (a ready that
# follows a valid, for example), the later boundary's time lies past the
# earlier one's by the wire and that logic. Each time splits in halves the
# slack that the port paths of the units on both sides leave, taken from
# the units' layouts where they exist or else from their synthesized
# netlists, with a tenth and 15 ps added to every synthesized figure and
# 15 ps to every laid-out one. The abort merge (ctr_abort_merge) passes its
# inputs to abort_valid and abort_slot through logic alone. Those two times
# date from when the merge lay in no unit and had 150 ps after the wire from
# its latest input, acq_open_ready, and they are kept. The merge therefore
# has 151 ps from acq_open_ready_i to abort_slot_o and 367 ps to
# abort_valid_o. A boundary that is not listed, such as the buffer pool's
# reservation, grant, free and in-use ports, takes the default time on both
# sides.
set handover_times {
  abort_slot 1589 {{ctr_abort_merge abort_slot_o} {ctr_wcapture abort_slot_i}}
  abort_valid 1805 {{ctr_abort_merge abort_valid_o} {ctr_wcapture abort_valid_i}}
  acq_open 902 {{ctr_scheduler open_o} {ctr_wcapture acq_open_i} {ctr_abort_merge acq_open_slot_i}}
  acq_open_ready 1288 {{ctr_wcapture acq_open_ready_o} {ctr_scheduler open_ready_i} {ctr_abort_merge acq_open_ready_i}}
  acq_update_valid 1536 {{ctr_scheduler update_valid_o} {ctr_channelizer acq_update_valid_i}}
  buf_quota 625 {{ctr_regs buf_quota_o} {ctr_bufpool quota_i}}
  carrier_freq 502 {{ctr_regs carrier_freq_o} {ctr_track carrier_freq_i} {ctr_acq_engine carrier_freq_i}}
  chan_cfg 394 {{ctr_regs chan_cfg_o} {ctr_track chan_cfg_i} {ctr_scheduler chan_cfg_i}}
  chan_generation 627 {{ctr_track chan_generation_o} {ctr_scheduler chan_generation_i} {ctr_regs chan_generation_i}}
  corr_rd_ready 1325 {{ctr_wmem corr_rd_ready_o} {ctr_correlator rd_ready_i}}
  corr_rd_valid 786 {{ctr_correlator rd_valid_o} {ctr_wmem corr_rd_valid_i}}
  eng_rd_ready 1297 {{ctr_wmem eng_rd_ready_o} {ctr_acq_engine rd_ready_i}}
  eng_result 551 {{ctr_acq_engine result_o} {ctr_scheduler eng_result_i}}
  eng_result_ready 655 {{ctr_scheduler eng_result_ready_o} {ctr_acq_engine result_ready_i}}
  frame_time 781 {{ctr_ingest frame_time_o} {ctr_channelizer frame_time_i} {ctr_track now_i} {ctr_scheduler now_i}}
  free_buffer 745 {{ctr_scheduler free_buffer_o} {ctr_bufpool free_buffer_i}}
  handoff 662 {{ctr_scheduler handoff_o} {ctr_track handoff_i}}
  handoff_ready 1622 {{ctr_track handoff_ready_o} {ctr_scheduler handoff_ready_i}}
  quota_hold 947 {{ctr_scheduler quota_hold_o} {ctr_regs quota_hold_i}}
  reserve_count 1421 {{ctr_scheduler reserve_count_o} {ctr_bufpool reserve_count_i}}
  reserve_done 399 {{ctr_bufpool reserve_done_o} {ctr_scheduler reserve_done_i}}
  ring_cfg 616 {{ctr_regs ring_cfg_o} {ctr_dma ring_cfg_i}}
  ring_status 1121 {{ctr_dma ring_status_o} {ctr_regs ring_status_i}}
  snap_close 1457 {{ctr_wcapture snap_close_o} {ctr_scheduler snap_close_i}}
  trk_close 1507 {{ctr_wcapture trk_close_o} {ctr_correlator trk_job_i}}
  trk_open 1041 {{ctr_track open_o} {ctr_wcapture trk_open_i}}
  trk_open_ready 1622 {{ctr_wcapture trk_open_ready_o} {ctr_track open_ready_i}}
  trk_result 497 {{ctr_correlator trk_result_o} {ctr_track result_i}}
  trk_result_ready 1420 {{ctr_track result_ready_o} {ctr_correlator trk_result_ready_i}}
  ver_job_ready 1685 {{ctr_correlator ver_job_ready_o} {ctr_scheduler ver_job_ready_i}}
  wr_addr 1178 {{ctr_wcapture wr_addr_o} {ctr_wmem wr_addr_i}}
  wr_data 1254 {{ctr_wcapture wr_data_o} {ctr_wmem wr_data_i}}
  wr_valid 778 {{ctr_wcapture wr_valid_o} {ctr_wmem wr_valid_i}}
}

# For hold, a receiving unit assumes its input changes no earlier than
# input_min, and the driving unit guarantees no change before uncertainty -
# output_min, so input_min + output_min must not exceed the uncertainty
set unit_output_min 25
set unit_input_min [expr {$clock_uncertainty - $unit_output_min}]

# The block's own ports face the integrator's logic and keep the block's
# interface budget
set block_input_max 600
set block_input_min 50
set block_output_max 600
set block_output_min 50
set block_port_names {
  s_axis_tvalid_i s_axis_tready_o s_axis_tdata_i pps_i
  psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i prdata_o pready_o pslverr_o
  m_axi_* irq_client_o irq_mgmt_o
}

# Find this unit's hand-over times
# Some tools return the design as an object rather than by name.
set design [current_design]
if {![string is wordchar -strict $design]} {
  set design [get_name $design]
}
set port_handover [dict create]
foreach {boundary time ends} $handover_times {
  foreach end $ends {
    lassign $end unit port
    if {$unit eq $design} {
      dict set port_handover $port $time
    }
  }
}

# Sort the data ports by budget
# The reset is set apart below.
set input_groups [dict create]
set output_groups [dict create]
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name in {clk_i rst_ni}} {
    continue
  }
  regsub {\[[0-9]+\]$} $name {} name
  set budget {}
  foreach pattern $block_port_names {
    if {[string match $pattern $name]} {
      set budget [list $block_input_max $block_input_min]
    }
  }
  if {$budget eq {}} {
    set time $default_handover
    if {[dict exists $port_handover $name]} {
      set time [dict get $port_handover $name]
    }
    set budget [list [expr {$time + $boundary_wire}] $unit_input_min]
  }
  dict lappend input_groups $budget $port
}
foreach port [all_outputs] {
  set name [get_name $port]
  regsub {\[[0-9]+\]$} $name {} name
  set budget {}
  foreach pattern $block_port_names {
    if {[string match $pattern $name]} {
      set budget [list $block_output_max $block_output_min]
    }
  }
  if {$budget eq {}} {
    set time $default_handover
    if {[dict exists $port_handover $name]} {
      set time [dict get $port_handover $name]
    }
    set budget [list [expr {$clock_period - $clock_uncertainty - $time}] $unit_output_min]
  }
  dict lappend output_groups $budget $port
}

# Apply the budgets
dict for {budget ports} $input_groups {
  lassign $budget maximum minimum
  set_input_delay -max $maximum -clock clk_ports $ports
  set_input_delay -min $minimum -clock clk_ports $ports
}
dict for {budget ports} $output_groups {
  lassign $budget maximum minimum
  set_output_delay -max $maximum -clock clk_ports $ports
  set_output_delay -min $minimum -clock clk_ports $ports
}

# Reset release
# The integrator releases rst_ni from a register on clk_i, so it takes the
# budget of a block input. Its paths are cut while the reset net is
# unbuffered, before placement. The layout's step after the clock tree
# removes the cut (unset_path_exceptions), so recovery, removal and the
# reset's data paths are timed from there to the final report.
set_input_delay -max $block_input_max -clock clk_ports [get_ports rst_ni]
set_input_delay -min $block_input_min -clock clk_ports [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]

# pps_i is asynchronous to clk_i and enters through a two-register
# synchronizer. It takes the budget of a block input with no exception, which
# bounds the wire to the synchronizer's first register as a data port's.
