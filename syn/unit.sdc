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
# A neighbouring unit launches from a flop and may add a little logic before the boundary, so
# 20% of the period is kept for it on either side, and 5% is the earliest arrival.
set core_inputs [without [all_inputs] [concat $clock_ports $rx_side]]
set core_outputs [without [all_outputs] $rx_side]
set_input_delay -clock core_clk -max [expr {0.20 * $core_period}] $core_inputs
set_input_delay -clock core_clk -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock core_clk -max [expr {0.20 * $core_period}] $core_outputs
set_output_delay -clock core_clk -min [expr {0.05 * $core_period}] $core_outputs
if {[llength $rx_side]} {
  set rx_inputs [without $rx_side [all_outputs]]
  set rx_outputs [without $rx_side [all_inputs]]
  set_input_delay -clock rx_clk -max [expr {0.20 * $rx_period}] $rx_inputs
  set_input_delay -clock rx_clk -min [expr {0.05 * $rx_period}] $rx_inputs
  set_output_delay -clock rx_clk -max [expr {0.20 * $rx_period}] $rx_outputs
  set_output_delay -clock rx_clk -min [expr {0.05 * $rx_period}] $rx_outputs
}

# RESETS
# A unit takes its resets already synchronized, and their tree is built in layout, so the
# ports are not timed.
set_false_path -from [get_ports -quiet {rst_n rx_rst_n}]
