set core_period 1666.667
set rx_period 2560

proc without {objects removed} {
  set kept {}
  foreach object $objects {
    if {[lsearch -exact $removed $object] < 0} {
      lappend kept $object
    }
  }
  return $kept
}

# CLOCKS
create_clock -name core_clk -period $core_period [get_ports clk]
set clock_ports [get_ports clk]
set rx_side {}
if {[llength [get_ports -quiet rx_clk]]} {
  create_clock -name rx_clk -period $rx_period [get_ports rx_clk]
  set clock_ports [get_ports {clk rx_clk}]
  set rx_side [get_ports -quiet {s_axis_* rx_rst_n}]

  # The receive side reaches the core only through Gray pointers, synchronized levels and FIFO
  # words. The crossing is bounded to one core period of data path, as in the top constraints,
  # so that the Gray bits cannot arrive a period apart.
  foreach {launch capture} {rx_clk core_clk core_clk rx_clk} {
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks $launch] \
      -to [get_clocks $capture]
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# PORTS
# A boundary between two units splits the period between them. An input may arrive 40% into the
# period, and an output must arrive by 40%, so that the two layouts of a path across the boundary
# add up to one period. A combinational path from an input to an output therefore has no budget.
# For hold, an input may change 5% into the period, and an output must not change before that. A
# unit port that is a port of the block takes the block's own delays from constraints.sdc.
if {[info exists ::env(DESIGN_NAME)]} {
  set unit $::env(DESIGN_NAME)
} else {
  set unit [current_design]
}
set block_port_names [dict create \
  hfh_rx {time_now*} \
  hfh_gap {ptp_time* replay_t* evt_tdata* evt_tready} \
  hfh_out {m_rec_t*} \
  hfh_csr {s_axil_* ptp_time* irq}]
set block_ports {}
if {[dict exists $block_port_names $unit]} {
  set block_ports [get_ports -quiet [dict get $block_port_names $unit]]
}

set core_inputs [without [all_inputs] [concat $clock_ports $rx_side]]
set core_outputs [without [all_outputs] $rx_side]
set unit_inputs [without $core_inputs $block_ports]
set unit_outputs [without $core_outputs $block_ports]
set block_inputs [without $core_inputs $unit_inputs]
set block_outputs [without $core_outputs $unit_outputs]
foreach {ports max min} [list \
  $unit_inputs 0.40 0.05 \
  $block_inputs 0.30 0.05] {
  if {[llength $ports]} {
    set_input_delay -clock core_clk -max [expr {$max * $core_period}] $ports
    set_input_delay -clock core_clk -min [expr {$min * $core_period}] $ports
  }
}
foreach {ports max min} [list \
  $unit_outputs 0.60 -0.05 \
  $block_outputs 0.30 0.05] {
  if {[llength $ports]} {
    set_output_delay -clock core_clk -max [expr {$max * $core_period}] $ports
    set_output_delay -clock core_clk -min [expr {$min * $core_period}] $ports
  }
}
if {[llength $rx_side]} {
  set rx_inputs [without $rx_side [all_outputs]]
  set rx_outputs [without $rx_side [all_inputs]]
  set_input_delay -clock rx_clk -max [expr {0.30 * $rx_period}] $rx_inputs
  set_input_delay -clock rx_clk -min [expr {0.05 * $rx_period}] $rx_inputs
  set_output_delay -clock rx_clk -max [expr {0.30 * $rx_period}] $rx_outputs
  set_output_delay -clock rx_clk -min [expr {0.05 * $rx_period}] $rx_outputs
}

# RESETS
# A unit takes its resets already synchronized, and their tree is built in layout, so the
# ports are not timed.
set_false_path -from [get_ports -quiet {rst_n rx_rst_n}]
