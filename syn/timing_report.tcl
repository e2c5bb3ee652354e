proc without {objects removed} {
  set kept {}
  foreach object $objects {
    if {[lsearch -exact $removed $object] < 0} {
      lappend kept $object
    }
  }
  return $kept
}

proc scene_args {corner} {
  if {$corner eq ""} {
    return {}
  }
  return [list -scenes $corner]
}

# Cells between launch and capture, not counting the launching flop or macro
proc path_depth {path_end} {
  set depth 0
  foreach point [lrange [get_property $path_end points] 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output" && ![get_property $pin is_port]} {
      incr depth
    }
  }
  return $depth
}

# Flattened names keep the hierarchy, and the first u_ level names the unit.
proc unit_of {name} {
  foreach level [split $name ./] {
    if {[string match u_* $level]} {
      return $level
    }
  }
  return top
}

proc point_name {pin} {
  return [string map {\\ {}} [get_full_name $pin]]
}

# Bits of one bus and repeated generate blocks collapse to one logical path.
proc path_key {start end} {
  return [regsub -all {\[[0-9]+\]} "$start $end" {[*]}]
}

# WORST SLACK PER CLOCK
# A corner name limits a report to that corner, which matters once CORNERS is set.
proc report_clock_slacks {channel {corner {}}} {
  set status ok
  foreach clock [all_clocks] {
    set name [get_name $clock]
    set ends [find_timing_paths -path_delay max -path_group $name -group_path_count 1 \
      {*}[scene_args $corner]]
    if {[llength $ends] == 0} {
      puts $channel [format "%-10s %10s" $name "no paths"]
      set status missing
    } else {
      set slack [get_property [lindex $ends 0] slack]
      puts $channel [format "%-10s %10.1f" $name $slack]
      if {$slack < 0 && $status eq "ok"} {
        set status negative
      }
    }
  }
  return $status
}

# WORST LOGICAL PATHS
proc report_worst_paths {channel count {corner {}}} {
  set ends [find_timing_paths -path_delay max -group_path_count [expr {$count * 200}] \
    -endpoint_path_count 1 -sort_by_slack {*}[scene_args $corner]]
  set seen {}
  set listed 0
  puts $channel [format "%10s %5s  %s" slack depth "startpoint -> endpoint"]
  foreach path_end $ends {
    if {$listed == $count} {
      break
    }
    set start [point_name [get_property $path_end startpoint]]
    set end [point_name [get_property $path_end endpoint]]
    set key [path_key $start $end]
    if {[dict exists $seen $key]} {
      continue
    }
    dict set seen $key 1
    incr listed
    puts $channel [format "%10.1f %5d  %s -> %s" [get_property $path_end slack] \
      [path_depth $path_end] $start $end]
  }
  return $listed
}

# WORST PATH PER UNIT
# Each unit is named by the first u_ level of the endpoint, as in the synthesis report.
proc report_unit_paths {channel count {corner {}}} {
  set ends [find_timing_paths -path_delay max -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack {*}[scene_args $corner]]
  set seen {}
  puts $channel [format "%-8s %10s %5s  %s" unit slack depth "startpoint -> endpoint"]
  foreach path_end $ends {
    set start [point_name [get_property $path_end startpoint]]
    set end [point_name [get_property $path_end endpoint]]
    set unit [unit_of $end]
    if {[dict exists $seen $unit]} {
      continue
    }
    dict set seen $unit 1
    puts $channel [format "%-8s %10.1f %5d  %s -> %s" $unit [get_property $path_end slack] \
      [path_depth $path_end] $start $end]
  }
  return [dict size $seen]
}
