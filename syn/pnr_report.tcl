source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set results $::env(RESULTS_DIR)
set failures {}

# CELLS
# Standard cells exclude the macros and the physical-only tap, fill and decap cells.
set std_cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    incr std_cells
  }
}
set die [[ord::get_db_block] getDieArea]
set die_width [expr {[ord::dbu_to_microns [$die dx]]}]
set die_height [expr {[ord::dbu_to_microns [$die dy]]}]

# ROUTED NETS
# A signal net with two or more pins must have routed wire.
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

# ROUTER DRC
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  puts "pnr report: $drc_file is missing"
  exit 1
}
set channel [open $drc_file]
set violations [llength [regexp -all -inline -line {^\s*violation type} [read $channel]]]
close $channel
if {$violations > 0} {
  lappend failures "$violations router DRC violations"
}

# TIMING
if {![file exists $results/6_final.spef]} {
  puts "pnr report: $results/6_final.spef is missing"
  exit 1
}
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
set rows {}
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  set row [list $corner]
  foreach delay {max min} {
    set worst [expr {1e12 * [sta::worst_slack_scene $scene $delay]}]
    set total [expr {1e12 * [sta::total_negative_slack_scene_cmd $scene $delay]}]
    lappend row $worst $total
    if {$worst < 0} {
      lappend failures [format "%s %s slack %.1f ps" $corner \
        [expr {$delay eq "max" ? "setup" : "hold"}] $worst]
    }
  }
  lappend rows $row
}

set report [open $::env(HFH_REPORT) w]
puts $report "Design $::env(DESIGN_NAME), $::env(HFH_BUILD) build, routed"
puts $report [format "Standard cells: %d, macros: %d, die: %.1f um by %.1f um" $std_cells $macros \
  $die_width $die_height]
puts $report "Routed nets: [expr {$nets - $unrouted}] of $nets signal nets"
puts $report "Router DRC violations: $violations"
puts $report ""
puts $report [format "%-6s %12s %12s %12s %12s" corner "setup WNS" "setup TNS" "hold WNS" "hold TNS"]
foreach row $rows {
  puts $report [format "%-6s %12.1f %12.1f %12.1f %12.1f" {*}$row]
}
puts $report ""
if {[llength $failures]} {
  puts $report "Sign-off: not met ([join $failures {, }])"
} else {
  puts $report "Sign-off: met"
}
close $report
if {[llength $failures]} {
  exit 2
}
