set core_period 1666.667
set rx_period 2560
set rx_ports 4

# CLOCKS
create_clock -name core_clk -period $core_period [get_ports clk]
set rx_groups {}
for {set port 0} {$port < $rx_ports} {incr port} {
  create_clock -name rx_clk$port -period $rx_period [get_ports "rx_clk\[$port\]"]
  lappend rx_groups -group [get_clocks rx_clk$port]
}

# CLOCK CROSSINGS
# A receive clock meets the core clock only in its receive FIFO, through Gray-coded pointers and
# counts into two-flop synchronizers, level signals, and FIFO words read after their pointer has
# crossed. These paths are bounded to one core period of data path rather than dropped by a clock
# group, because Gray bits that arrive more than a period apart can be captured as a value that
# was never written. Hold is not checked across a crossing, and the receive clocks never meet.
# The flush after a receive reset needs no exception of its own. It is a handshake of two levels
# (rx_live and the core side's read_rst_n), and each side clears or samples the counts only after
# the other side's level has crossed, so no path relies on the skew between two crossings.
set_clock_groups -asynchronous {*}$rx_groups
for {set port 0} {$port < $rx_ports} {incr port} {
  foreach {launch capture} [list rx_clk$port core_clk core_clk rx_clk$port] {
    set_max_delay $core_period -ignore_clock_latency -from [get_clocks $launch] \
      -to [get_clocks $capture]
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# CORE PORTS
# Inputs arrive at most 30% and at least 5% into the period, and outputs are budgeted alike.
set core_inputs [get_ports -filter "direction == input" {ptp_time* replay_t* s_axil_* m_rec_tready m_evt_tready}]
set core_outputs [get_ports -filter "direction == output" {m_rec_t* m_evt_t* s_axil_* replay_tready irq}]
set_input_delay -clock core_clk -max [expr {0.30 * $core_period}] $core_inputs
set_input_delay -clock core_clk -min [expr {0.05 * $core_period}] $core_inputs
set_output_delay -clock core_clk -max [expr {0.30 * $core_period}] $core_outputs
set_output_delay -clock core_clk -min [expr {0.05 * $core_period}] $core_outputs

# RECEIVE PORTS
# The netlist flattens the unpacked port arrays, with port p in the p-th slice of each vector.
for {set port 0} {$port < $rx_ports} {incr port} {
  set inputs [get_ports [list "rx_tlast\[$port\]" "rx_tuser\[$port\]" "rx_tvalid\[$port\]"]]
  for {set bit [expr {64 * $port}]} {$bit < 64 * ($port + 1)} {incr bit} {
    lappend inputs [get_ports "rx_tdata\[$bit\]"]
  }
  for {set bit [expr {8 * $port}]} {$bit < 8 * ($port + 1)} {incr bit} {
    lappend inputs [get_ports "rx_tkeep\[$bit\]"]
  }
  set_input_delay -clock rx_clk$port -max [expr {0.30 * $rx_period}] $inputs
  set_input_delay -clock rx_clk$port -min [expr {0.05 * $rx_period}] $inputs
  set_output_delay -clock rx_clk$port -max [expr {0.30 * $rx_period}] [get_ports "rx_tready\[$port\]"]
  set_output_delay -clock rx_clk$port -min [expr {0.05 * $rx_period}] [get_ports "rx_tready\[$port\]"]
}

# RESETS
# Resets assert asynchronously and are released through the reset synchronizers, so the ports
# are not timed. They still get delays, so that every port carries a minimum and a maximum.
set_input_delay -clock core_clk -max [expr {0.30 * $core_period}] [get_ports rst_n]
set_input_delay -clock core_clk -min [expr {0.05 * $core_period}] [get_ports rst_n]
for {set port 0} {$port < $rx_ports} {incr port} {
  set_input_delay -clock rx_clk$port -max [expr {0.30 * $rx_period}] [get_ports "rx_rst_n\[$port\]"]
  set_input_delay -clock rx_clk$port -min [expr {0.05 * $rx_period}] [get_ports "rx_rst_n\[$port\]"]
}
set_false_path -from [get_ports {rst_n rx_rst_n*}]
