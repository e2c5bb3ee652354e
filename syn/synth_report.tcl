source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] timing_report.tcl]
load_design 1_synth.odb 1_synth.sdc

set cell_limit 120000
set entry_bit_limit 136
set venue_entries $::env(HFH_VENUE_ENTRIES)
set corner WC
set missing {}
set missed {}

proc macro_bits {master} {
  if {![regexp {_([0-9]+)x([0-9]+)$} $master -> depth width]} {
    error "macro $master has no size in its name"
  }
  return [expr {$depth * $width}]
}

# Cell lines of the area plan, all ports of a per-port unit together
set unit_lines {
  u_rx 6000 u_hdr 12000 u_chan 4000 u_arb 24000 u_gap 9000 u_split 12000 u_fld 10000
  u_sym 7000 u_book 20000 u_sweep 1500 u_out 3500 u_csr 6000 top 1000
}

# CELL COUNT
set standard_cells 0
set unit_cells {}
set macro_counts {}
set venue_bits 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  set name [string map {\\ {}} [$inst getName]]
  if {![string match fake* $master]} {
    incr standard_cells
    dict incr unit_cells [unit_of $name]
    continue
  }
  dict incr macro_counts "[unit_of $name] $master"
  # The book's shared bank holds the part of every venue entry past the whole macro columns.
  # Other units have banks named g_bank too, so the name must be under u_book.
  if {[string match {*u_book[./]*} $name] &&
      ([string match {*g_bank\[*} $name] || [string match {*u_shared_ram[./]*} $name])} {
    incr venue_bits [macro_bits $master]
  }
}

set report [open $::env(HFH_REPORT) w]
puts $report "Design $::env(DESIGN_NAME), $::env(HFH_BUILD) build, synthesized netlist at the $corner corner"
puts $report "Timing is taken before placement, after buffering of high-fanout nets."
puts $report ""
puts $report "Standard cells outside the macros"
puts $report [format "  %d (target under %d: %s)" $standard_cells $cell_limit \
  [expr {$standard_cells < $cell_limit ? "met" : "missed"}]]
if {$standard_cells >= $cell_limit} {
  lappend missed cells
}
puts $report ""

# CELLS PER UNIT
puts $report "Standard cells by unit against the area plan"
foreach unit [dict keys $unit_lines] {
  set cells [expr {[dict exists $unit_cells $unit] ? [dict get $unit_cells $unit] : 0}]
  set line [dict get $unit_lines $unit]
  puts $report [format "  %-8s %7d  line %6d  %s" $unit $cells $line \
    [expr {$cells <= $line ? "within" : "over"}]]
}
foreach unit [dict keys $unit_cells] {
  if {![dict exists $unit_lines $unit]} {
    puts $report [format "  %-8s %7d  no line" $unit [dict get $unit_cells $unit]]
  }
}
puts $report ""

# MACROS PER UNIT
puts $report "Macros by unit and kind"
if {[dict size $macro_counts] == 0} {
  puts $report "  none found"
  lappend missing macros
}
foreach key [lsort [dict keys $macro_counts]] {
  lassign $key unit master
  puts $report [format "  %-12s %-20s %4d" $unit $master [dict get $macro_counts $key]]
}
puts $report ""

# VENUE BANK BITS
puts $report "Stored macro bits per venue entry"
if {$venue_bits == 0} {
  puts $report "  no venue bank macros found"
  lappend missing venue_bits
} else {
  set per_entry [expr {double($venue_bits) / $venue_entries}]
  puts $report [format "  %.1f over %d entries (target at most %d: %s)" $per_entry $venue_entries \
    $entry_bit_limit [expr {$per_entry <= $entry_bit_limit ? "met" : "missed"}]]
  if {$per_entry > $entry_bit_limit} {
    lappend missed venue_bits
  }
}
puts $report ""

# TIMING
# The reset tree is not built before placement, so only data pins are timed. High-fanout nets
# are buffered as placement would buffer them, because unbuffered they hide the logic depth.
sta::set_recovery_removal_checks_enabled 0
repair_design -pre_placement
puts $report "Worst setup slack per clock (ps)"
switch [report_clock_slacks $report $corner] {
  ok {}
  negative {
    lappend missed clock_slack
  }
  default {
    lappend missing clock_slack
  }
}
puts $report ""
puts $report "Worst paths, bus bits merged (ps)"
if {[report_worst_paths $report 10 $corner] == 0} {
  lappend missing paths
}
puts $report ""
puts $report "Worst path ending in each unit (ps)"
if {[report_unit_paths $report 100000 $corner] == 0} {
  lappend missing unit_paths
}
close $report

if {[llength $missing]} {
  puts "synth report: missing sections: $missing"
  exit 1
}
if {[llength $missed]} {
  puts "synth report: targets missed: $missed"
  exit 2
}
